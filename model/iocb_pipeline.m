const
  SnoopDepth: 2;
  SnoopBound: 6;              -- 24 cycles at depth 8, scaled by depth
  DataCredits: 1;             -- unreserved write-back credits

type
  TrackerId: scalarset(3);
  LineId: scalarset(3);
  StreamId: scalarset(2);
  Age: 0..SnoopBound;
  QueueIndex: 0..SnoopDepth - 1;

  TrackerState: enum { TrackerFree, TrackerWaiting, TrackerRequested, TrackerGranted };
  Answer: enum { AnswerInvalid, AnswerReleased };
  HomePhase: enum { HomeIdle, HomeSnooping, HomeWaitWriteback };

  Pointer: record
    valid: boolean;
    index: TrackerId;
  end;

  Tracker: record
    state: TrackerState;
    line: LineId;
    stream: StreamId;
    relaxed: boolean;
    previous: Pointer;                  -- next older write on the stream list
    older: array[TrackerId] of boolean;
    parked: boolean;
    parked_age: Age;
  end;

  Snoop: record
    valid: boolean;
    line: LineId;
    age: Age;
  end;

  HomeLine: record
    phase: HomePhase;
    owner: boolean;
    request: Pointer;
    writeback: boolean;
  end;

var
  tracker: array[TrackerId] of Tracker;
  queue: array[QueueIndex] of Snoop;
  stage_two: Snoop;
  stage_two_hit: array[TrackerId] of boolean;
  continuation: Pointer;
  pick: Pointer;

  free_credits: 0..DataCredits;
  reserved_credits: 0..SnoopDepth;
  credits_in_flight: 0..DataCredits + SnoopDepth;
  withheld_snoop_credits: 0..SnoopDepth;

  home: array[LineId] of HomeLine;
  snoop_credits: 0..SnoopDepth;

  -- one stream over three lines, or two streams over two lines
  single_stream: boolean;
  line_used: array[LineId] of boolean;

-- HELPERS

procedure ClearPointer(var p: Pointer);
begin
  p.valid := false;
  undefine p.index;
end;

procedure SetPointer(var p: Pointer; i: TrackerId);
begin
  p.valid := true;
  p.index := i;
end;

function IsLive(t: Tracker): boolean;
begin
  return t.state != TrackerFree;
end;

-- Strict writes wait for the head of their list. Relaxed writes asked only
-- after every older write to their line committed, so they are free.
function MayCommit(t: Tracker): boolean;
begin
  return t.relaxed | !t.previous.valid;
end;

function SnoopPending(l: LineId): boolean;
begin
  return (stage_two.valid & stage_two.line = l) |
         (exists q: QueueIndex do queue[q].valid & queue[q].line = l end) |
         (exists i: TrackerId do tracker[i].parked & tracker[i].line = l end);
end;

function SnoopsInBridge(): 0..SnoopDepth * 3;
var
  count: 0..SnoopDepth * 3;
begin
  count := 0;
  for q: QueueIndex do
    if queue[q].valid then
      count := count + 1;
    end;
  end;
  if stage_two.valid then
    count := count + 1;
  end;
  for i: TrackerId do
    if tracker[i].parked then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Answers reach the home at once. The home is blocked on the line until
-- then, so a slower answer adds no behaviour.
procedure SendAnswer(l: LineId; answer: Answer);
begin
  assert home[l].phase = HomeSnooping "snoop answer without a snoop";
  if answer = AnswerReleased then
    assert home[l].owner "release of a line the bridge does not own";
    home[l].owner := false;
    home[l].phase := HomeIdle;
  elsif home[l].owner then
    home[l].phase := HomeWaitWriteback;
  else
    home[l].phase := HomeIdle;
  end;
end;

-- FABRIC AND HOME

-- The grant and its acknowledgement are taken as one step. The home never
-- snoops a line between the two, and the snoop may come at any later time.
ruleset l: LineId do
  rule "home grants"
    home[l].phase = HomeIdle &
    home[l].request.valid &
    !home[l].owner
  ==>
  begin
    alias granted: tracker[home[l].request.index] do
      assert granted.state = TrackerRequested & granted.line = l
        "grant to a tracker that did not ask";
      assert !SnoopPending(l) "grant meets a snoop of its line";
      granted.state := TrackerGranted;
    end;
    ClearPointer(home[l].request);
    home[l].owner := true;
  end;

  rule "home snoops"
    home[l].phase = HomeIdle &
    home[l].owner &
    snoop_credits > 0
  ==>
  var
    placed: boolean;
  begin
    snoop_credits := snoop_credits - 1;
    home[l].phase := HomeSnooping;
    placed := false;
    for q: QueueIndex do
      if !placed & !queue[q].valid then
        queue[q].valid := true;
        queue[q].line := l;
        queue[q].age := 0;
        placed := true;
      end;
    end;
    assert placed "snoop queue overflow";
  end;

  rule "home takes write-back"
    home[l].writeback
  ==>
  begin
    assert home[l].owner "write-back of a line the bridge does not own";
    home[l].owner := false;
    home[l].writeback := false;
    if home[l].phase = HomeWaitWriteback then
      home[l].phase := HomeIdle;
    end;
  end;
end;

-- Returned data credits refill the reserved pool first, and each refill
-- frees one snoop credit that a held snoop kept back.
rule "data credit returns"
  credits_in_flight > 0
==>
begin
  credits_in_flight := credits_in_flight - 1;
  if reserved_credits < SnoopDepth then
    reserved_credits := reserved_credits + 1;
    if withheld_snoop_credits > 0 then
      withheld_snoop_credits := withheld_snoop_credits - 1;
      snoop_credits := snoop_credits + 1;
    end;
  else
    free_credits := free_credits + 1;
  end;
end;

-- ALLOCATION

function AllocationAllowed(s: StreamId; l: LineId): boolean;
var
  used: 0..3;
begin
  if single_stream then
    return !exists i: TrackerId do IsLive(tracker[i]) & tracker[i].stream != s end;
  end;
  used := 0;
  for m: LineId do
    if line_used[m] then
      used := used + 1;
    end;
  end;
  return line_used[l] | used < 2;
end;

ruleset t: TrackerId; s: StreamId; l: LineId; relaxed: boolean do
  rule "write allocated"
    tracker[t].state = TrackerFree &
    AllocationAllowed(s, l)
  ==>
  var
    tail: Pointer;
  begin
    ClearPointer(tail);
    for i: TrackerId do
      if IsLive(tracker[i]) & tracker[i].stream = s then
        if !tail.valid then
          SetPointer(tail, i);
        elsif tracker[i].older[tail.index] then
          SetPointer(tail, i);
        end;
      end;
    end;

    if !single_stream then
      line_used[l] := true;
    end;
    alias entry: tracker[t] do
      entry.state := TrackerWaiting;
      entry.line := l;
      entry.stream := s;
      entry.relaxed := relaxed;
      entry.previous := tail;
      for i: TrackerId do
        entry.older[i] := IsLive(tracker[i]) & i != t;
      end;
      entry.parked := false;
      undefine entry.parked_age;
    end;
  end;
end;

-- PIPELINE

rule "clock"
  true
==>
var
  before: array[TrackerId] of Tracker;
  commit: Pointer;
  held: boolean;
  hit: Pointer;
  release: Pointer;
  request: Pointer;
  chain: Pointer;
  successor: Pointer;
  next_pick: Pointer;
  blocked: boolean;
begin
  -- snoop ages
  for q: QueueIndex do
    if queue[q].valid then
      assert queue[q].age < SnoopBound "snoop not answered within the bound";
      queue[q].age := queue[q].age + 1;
    end;
  end;
  if stage_two.valid then
    assert stage_two.age < SnoopBound "snoop not answered within the bound";
    stage_two.age := stage_two.age + 1;
  end;
  for i: TrackerId do
    if tracker[i].parked then
      assert tracker[i].parked_age < SnoopBound "snoop not answered within the bound";
      tracker[i].parked_age := tracker[i].parked_age + 1;
    end;
  end;

  before := tracker;

  -- Commit select. A held write goes first on a reserved credit, then the
  -- continuation, then the pick registered in the previous cycle. Every path
  -- checks that its write is still granted, and a held write uses no other.
  ClearPointer(commit);
  held := false;
  if reserved_credits > 0 then
    for i: TrackerId do
      if before[i].parked then
        assert before[i].state = TrackerGranted "parked snoop on a write that is not granted";
        if !commit.valid then
          SetPointer(commit, i);
        elsif before[commit.index].older[i] then
          SetPointer(commit, i);
        end;
      end;
    end;
    held := commit.valid;
  end;
  if !commit.valid & free_credits > 0 then
    if continuation.valid & before[continuation.index].state = TrackerGranted &
       !before[continuation.index].parked then
      commit := continuation;
    elsif pick.valid & before[pick.index].state = TrackerGranted & !before[pick.index].parked then
      commit := pick;
    end;
  end;

  -- snoop stage two
  ClearPointer(release);
  if stage_two.valid then
    ClearPointer(hit);
    for i: TrackerId do
      if stage_two_hit[i] & before[i].state = TrackerGranted then
        assert before[i].line = stage_two.line "stage two hit on another line";
        assert !hit.valid "two granted writes on one line";
        SetPointer(hit, i);
      end;
    end;

    -- A hit that commits in this cycle is answered invalid at once, because
    -- parking it would park the snoop on a freed tracker.
    if hit.valid & commit.valid & commit.index = hit.index then
      cover "snoop meets the commit of its write" true;
      SendAnswer(stage_two.line, AnswerInvalid);
      snoop_credits := snoop_credits + 1;
    elsif hit.valid & MayCommit(before[hit.index]) then
      assert !before[hit.index].parked "second parked snoop";
      cover "snoop held" true;
      tracker[hit.index].parked := true;
      tracker[hit.index].parked_age := stage_two.age;
    elsif hit.valid then
      assert !before[hit.index].parked "release of a write with a parked snoop";
      cover "snoop releases a write" true;
      release := hit;
      SendAnswer(stage_two.line, AnswerReleased);
      snoop_credits := snoop_credits + 1;
    else
      cover "snoop misses" true;
      SendAnswer(stage_two.line, AnswerInvalid);
      snoop_credits := snoop_credits + 1;
    end;
    stage_two.valid := false;
    undefine stage_two.line;
    undefine stage_two.age;
    for i: TrackerId do
      stage_two_hit[i] := false;
    end;
  end;

  -- snoop stage one
  if queue[0].valid then
    stage_two := queue[0];
    for i: TrackerId do
      stage_two_hit[i] := IsLive(before[i]) & before[i].line = queue[0].line;
    end;
    for q: QueueIndex do
      if q < SnoopDepth - 1 then
        queue[q] := queue[q + 1];
      end;
    end;
    queue[SnoopDepth - 1].valid := false;
    undefine queue[SnoopDepth - 1].line;
    undefine queue[SnoopDepth - 1].age;
  end;

  -- write request lane
  ClearPointer(request);
  for i: TrackerId do
    if before[i].state = TrackerWaiting then
      blocked := false;
      for j: TrackerId do
        if IsLive(before[j]) & before[i].older[j] & before[j].line = before[i].line then
          blocked := true;
        end;
      end;
      if !blocked then
        if !request.valid then
          SetPointer(request, i);
        elsif before[request.index].older[i] then
          SetPointer(request, i);
        end;
      end;
    end;
  end;
  if request.valid then
    alias l: before[request.index].line do
      assert !home[l].request.valid "second ownership request for one line";
      SetPointer(home[l].request, request.index);
    end;
    tracker[request.index].state := TrackerRequested;
  end;

  -- release
  if release.valid then
    assert !(commit.valid & commit.index = release.index) "write both releases and commits";
    cover "release of a write whose predecessor commits in that cycle"
      commit.valid & before[release.index].previous.valid &
      before[release.index].previous.index = commit.index;
    tracker[release.index].state := TrackerWaiting;
  end;

  -- commit
  ClearPointer(chain);
  if commit.valid then
    alias c: commit.index do
      alias l: before[c].line do
        for j: TrackerId do
          if IsLive(before[j]) & before[c].older[j] then
            assert !(before[j].stream = before[c].stream & !before[c].relaxed)
              "strict write commits ahead of an older write of its stream";
            assert before[j].line != l "write commits ahead of an older write to its line";
          end;
        end;

        cover "relaxed write commits ahead of an older strict write"
          before[c].relaxed &
          exists j: TrackerId do
            IsLive(before[j]) & before[c].older[j] &
            before[j].stream = before[c].stream & !before[j].relaxed
          end;
        cover "held write commits" held;
        cover "continuation commits" !held & continuation.valid & continuation.index = c;
        cover "picker commits" !held & !(continuation.valid & continuation.index = c);

        assert !home[l].writeback "second write-back of one line";
        home[l].writeback := true;
        credits_in_flight := credits_in_flight + 1;
        if held then
          reserved_credits := reserved_credits - 1;
          withheld_snoop_credits := withheld_snoop_credits + 1;
          SendAnswer(l, AnswerInvalid);
        else
          free_credits := free_credits - 1;
        end;
      end;

      -- unlink
      ClearPointer(successor);
      for j: TrackerId do
        if IsLive(before[j]) & before[j].previous.valid & before[j].previous.index = c then
          SetPointer(successor, j);
        end;
      end;
      if successor.valid then
        tracker[successor.index].previous := before[c].previous;
        if !before[c].previous.valid then
          chain := successor;
        end;
      end;

      alias entry: tracker[c] do
        entry.state := TrackerFree;
        undefine entry.line;
        undefine entry.stream;
        undefine entry.relaxed;
        ClearPointer(entry.previous);
        entry.parked := false;
        undefine entry.parked_age;
        for i: TrackerId do
          undefine entry.older[i];
        end;
      end;
      for j: TrackerId do
        if j != c & IsLive(tracker[j]) then
          tracker[j].older[c] := false;
        end;
      end;
    end;
  end;

  -- continuation register
  if chain.valid then
    continuation := chain;
  elsif continuation.valid &
        !(commit.valid & commit.index = continuation.index) &
        tracker[continuation.index].state = TrackerGranted then
    -- kept while a held commit or a missing credit stalls it
  else
    ClearPointer(continuation);
  end;

  -- full picker
  ClearPointer(next_pick);
  for i: TrackerId do
    if before[i].state = TrackerGranted & MayCommit(before[i]) & !before[i].parked &
       !(commit.valid & commit.index = i) &
       !(release.valid & release.index = i) &
       !(continuation.valid & continuation.index = i) then
      if !next_pick.valid then
        SetPointer(next_pick, i);
      elsif before[next_pick.index].older[i] then
        SetPointer(next_pick, i);
      end;
    end;
  end;
  pick := next_pick;
end;

-- START

ruleset one_stream: boolean do
  startstate
  begin
    single_stream := one_stream;
    for i: TrackerId do
      alias entry: tracker[i] do
        entry.state := TrackerFree;
        undefine entry.line;
        undefine entry.stream;
        undefine entry.relaxed;
        ClearPointer(entry.previous);
        for j: TrackerId do
          undefine entry.older[j];
        end;
        entry.parked := false;
        undefine entry.parked_age;
      end;
      stage_two_hit[i] := false;
    end;
    for q: QueueIndex do
      queue[q].valid := false;
      undefine queue[q].line;
      undefine queue[q].age;
    end;
    stage_two.valid := false;
    undefine stage_two.line;
    undefine stage_two.age;
    ClearPointer(continuation);
    ClearPointer(pick);

    free_credits := DataCredits;
    reserved_credits := SnoopDepth;
    credits_in_flight := 0;
    withheld_snoop_credits := 0;
    snoop_credits := SnoopDepth;

    for l: LineId do
      home[l].phase := HomeIdle;
      home[l].owner := false;
      ClearPointer(home[l].request);
      home[l].writeback := false;
      line_used[l] := false;
    end;
  end;
end;

-- PROPERTIES

invariant "bridge owns a line only while a tracker holds it"
  forall l: LineId do
    home[l].owner =
      ((exists i: TrackerId do tracker[i].state = TrackerGranted & tracker[i].line = l end) |
       home[l].writeback)
  end;

invariant "one granted write per line"
  forall i: TrackerId do forall j: TrackerId do
    (i != j & tracker[i].state = TrackerGranted & tracker[j].state = TrackerGranted)
      -> tracker[i].line != tracker[j].line
  end end;

invariant "held snoops sit on granted writes"
  forall i: TrackerId do
    tracker[i].parked -> tracker[i].state = TrackerGranted & MayCommit(tracker[i])
  end;

invariant "snoop credits are conserved"
  snoop_credits + withheld_snoop_credits + SnoopsInBridge() = SnoopDepth;

-- Every snoop the home may have sent must find a reserved credit, so a
-- held write never waits for the fabric to return one.
invariant "every pending snoop has a reserved data credit"
  SnoopsInBridge() <= reserved_credits;

liveness "every write commits"
  forall i: TrackerId do tracker[i].state = TrackerFree end;
