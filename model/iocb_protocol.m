const
  CoreWriteLimit: 1;
  CoreRequestLimit: 1;
  RetryLimit: 1;
  VersionLimit: 5;
  CreditLimit: 1;
  ReadTracker: 2;

type
  BridgeId: scalarset(2);
  LineId: scalarset(2);
  WriteIndex: 0..1;
  TrackerIndex: 0..2;
  Version: 0..VersionLimit;
  CreditCount: 0..CreditLimit;

  AgentKind: enum { AgentNone, AgentCore, AgentBridge };
  Agent: record
    kind: AgentKind;
    bridge: BridgeId;
  end;

  RequestKind: enum {
    OwnWithoutData,
    OwnWithData,
    SnapshotWatched,
    SnapshotUnwatched,
    CoreReadShared,
    CoreReadUnique
  };
  RequestClass: enum { WriteClass, ReadClass };
  ResponseKind: enum { Grant, GrantWithData, ReadData, Retry };
  SnoopKind: enum { SnoopInvalidate, SnoopShare };
  SnoopAnswer: enum { AnswerInvalid, AnswerReleased };

  WriteState: enum { WriteWaiting, WriteRequested, WriteRetried, WriteGranted, WriteCommitted };
  ReadState: enum { ReadWaiting, ReadRequested, ReadRetried, ReadReturned, ReadDone };
  CacheState: enum { CacheInvalid, CacheShared, CacheModified };
  HomePhase: enum { HomeIdle, HomeSnooping, HomeWaitAck };
  StartKind: enum { StrictStreams, RelaxedStreams, ReadFirst };

  WriteTracker: record
    line: LineId;
    full: boolean;
    relaxed: boolean;
    state: WriteState;
    grant_data: Version;
    parked: boolean;
    version: Version;         -- ghost, set at commit
  end;

  ReadTrackerState: record
    line: LineId;
    state: ReadState;
    watched: boolean;
    marked: boolean;
    data: Version;
    floor: Version;           -- ghost, line version when W0 became visible
  end;

  BridgeState: record
    write: array[WriteIndex] of WriteTracker;
    read: ReadTrackerState;
    read_first: boolean;      -- read accepted before W0
    credit_bank: array[RequestClass] of CreditCount;
  end;

  CoreLine: record
    state: CacheState;
    data: Version;
  end;

  HomeLine: record
    phase: HomePhase;
    requester: Agent;
    tracker: TrackerIndex;
    kind: RequestKind;
    bridge_wait: array[BridgeId] of boolean;
    owner: Agent;
    owner_write: WriteIndex;  -- ghost, write whose grant made a bridge owner
    bridge_sharer: array[BridgeId] of boolean;
    core_sharer: boolean;
    memory: Version;
  end;

  RequestMessage: record
    valid: boolean;
    kind: RequestKind;
    line: LineId;
    credited: boolean;
  end;

  ResponseMessage: record
    valid: boolean;
    kind: ResponseKind;
    data: Version;
  end;

  SnoopMessage: record
    valid: boolean;
    kind: SnoopKind;
  end;

  AnswerMessage: record
    valid: boolean;
    kind: SnoopAnswer;
  end;

  DataMessage: record
    valid: boolean;
    data: Version;
  end;

var
  bridge: array[BridgeId] of BridgeState;
  core: array[LineId] of CoreLine;
  home: array[LineId] of HomeLine;

  -- CHANNELS
  request: array[BridgeId] of array[TrackerIndex] of RequestMessage;
  response: array[BridgeId] of array[TrackerIndex] of ResponseMessage;
  credit_grant: array[BridgeId] of array[RequestClass] of CreditCount;
  snoop: array[BridgeId] of array[LineId] of SnoopMessage;
  answer: array[BridgeId] of array[LineId] of AnswerMessage;
  writeback: array[BridgeId] of array[LineId] of DataMessage;
  grant_ack: array[BridgeId] of array[LineId] of boolean;

  -- BUDGETS
  core_writes_left: 0..CoreWriteLimit;
  core_requests_left: 0..CoreRequestLimit;
  retries_left: 0..RetryLimit;

  -- OBSERVERS
  latest: array[LineId] of Version;
  seen_w1: array[BridgeId] of boolean;

-- AGENTS

function IsBridge(a: Agent; b: BridgeId): boolean;
begin
  return a.kind = AgentBridge & a.bridge = b;
end;

procedure ClearAgent(var a: Agent);
begin
  a.kind := AgentNone;
  undefine a.bridge;
end;

function ClassOf(kind: RequestKind): RequestClass;
begin
  if kind = OwnWithoutData | kind = OwnWithData then
    return WriteClass;
  end;
  return ReadClass;
end;

function IsUnique(kind: RequestKind): boolean;
begin
  return kind = OwnWithoutData | kind = OwnWithData | kind = CoreReadUnique;
end;

-- SENDING

procedure SendSnoop(b: BridgeId; l: LineId; kind: SnoopKind);
begin
  assert !snoop[b][l].valid "second snoop to one bridge line";
  snoop[b][l].valid := true;
  snoop[b][l].kind := kind;
  home[l].bridge_wait[b] := true;
end;

procedure SendAnswer(b: BridgeId; l: LineId; kind: SnoopAnswer);
begin
  assert !answer[b][l].valid "second snoop answer from one bridge line";
  answer[b][l].valid := true;
  answer[b][l].kind := kind;
end;

procedure SendResponse(b: BridgeId; t: TrackerIndex; kind: ResponseKind; data: Version);
begin
  assert !response[b][t].valid "second response to one tracker";
  response[b][t].valid := true;
  response[b][t].kind := kind;
  if kind = GrantWithData | kind = ReadData then
    response[b][t].data := data;
  end;
end;

procedure SendRequest(b: BridgeId; t: TrackerIndex; kind: RequestKind; l: LineId;
                      credited: boolean);
begin
  assert !request[b][t].valid "second request from one tracker";
  request[b][t].valid := true;
  request[b][t].kind := kind;
  request[b][t].line := l;
  request[b][t].credited := credited;
end;

procedure ClearRequest(b: BridgeId; t: TrackerIndex);
begin
  request[b][t].valid := false;
  undefine request[b][t].kind;
  undefine request[b][t].line;
  undefine request[b][t].credited;
end;

-- CORE

procedure Observe(l: LineId);
begin
  for b: BridgeId do
    alias w1: bridge[b].write[1] do
      if !w1.relaxed & w1.state = WriteCommitted & w1.line = l &
         core[l].data >= w1.version then
        seen_w1[b] := true;
      end;
    end;
  end;
end;

procedure DropCoreLine(l: LineId);
begin
  core[l].state := CacheInvalid;
  undefine core[l].data;
end;

-- HOME

procedure ClearOwner(l: LineId);
begin
  ClearAgent(home[l].owner);
  undefine home[l].owner_write;
end;

procedure CloseTransaction(l: LineId);
begin
  home[l].phase := HomeIdle;
  undefine home[l].requester;
  undefine home[l].tracker;
  undefine home[l].kind;
end;

-- A grant waits for every snoop answer and for the recorded owner to be
-- gone, so memory is current even when own-without-data sends no data.
procedure TryGrant(l: LineId);
var
  requester: Agent;
  t: TrackerIndex;
begin
  if home[l].phase != HomeSnooping then
    return;
  end;
  if exists b: BridgeId do home[l].bridge_wait[b] end then
    return;
  end;
  if home[l].owner.kind != AgentNone then
    return;
  end;

  requester := home[l].requester;
  if requester.kind = AgentBridge then
    t := home[l].tracker;
  end;
  switch home[l].kind
    case OwnWithoutData:
      SendResponse(requester.bridge, t, Grant, 0);
    case OwnWithData:
      SendResponse(requester.bridge, t, GrantWithData, home[l].memory);
    case SnapshotWatched:
      SendResponse(requester.bridge, t, ReadData, home[l].memory);
      home[l].bridge_sharer[requester.bridge] := true;
    case SnapshotUnwatched:
      SendResponse(requester.bridge, t, ReadData, home[l].memory);
    case CoreReadShared:
      core[l].state := CacheShared;
      core[l].data := home[l].memory;
      home[l].core_sharer := true;
      Observe(l);
    case CoreReadUnique:
      core[l].state := CacheModified;
      core[l].data := home[l].memory;
      Observe(l);
  end;

  if IsUnique(home[l].kind) then
    home[l].owner := requester;
    if requester.kind = AgentBridge then
      home[l].owner_write := t;
    end;
    for b: BridgeId do
      home[l].bridge_sharer[b] := false;
    end;
    home[l].core_sharer := false;
  end;

  if requester.kind = AgentBridge & IsUnique(home[l].kind) then
    home[l].phase := HomeWaitAck;
  else
    CloseTransaction(l);
  end;
end;

-- The core sits beside the home, so its snoops and grants are immediate.
procedure StartTransaction(l: LineId; requester: Agent; t: TrackerIndex; kind: RequestKind);
var
  owner: Agent;
begin
  home[l].phase := HomeSnooping;
  home[l].requester := requester;
  if requester.kind = AgentBridge then
    home[l].tracker := t;
  end;
  home[l].kind := kind;

  -- owner
  owner := home[l].owner;
  if owner.kind = AgentBridge then
    assert !IsBridge(requester, owner.bridge) "home snoops the requester";
    if IsUnique(kind) then
      SendSnoop(owner.bridge, l, SnoopInvalidate);
    else
      SendSnoop(owner.bridge, l, SnoopShare);
    end;
  elsif owner.kind = AgentCore then
    assert requester.kind != AgentCore "home snoops the requester";
    cover "dirty core copy collected for own-without-data"
      kind = OwnWithoutData & core[l].data != home[l].memory;
    home[l].memory := core[l].data;
    ClearOwner(l);
    if IsUnique(kind) then
      DropCoreLine(l);
    else
      core[l].state := CacheShared;
      home[l].core_sharer := true;
    end;
  end;

  -- sharers
  if IsUnique(kind) then
    for b: BridgeId do
      if home[l].bridge_sharer[b] then
        if IsBridge(requester, b) then
          home[l].bridge_sharer[b] := false;
        else
          SendSnoop(b, l, SnoopInvalidate);
        end;
      end;
    end;
    if home[l].core_sharer then
      home[l].core_sharer := false;
      if requester.kind != AgentCore then
        DropCoreLine(l);
      end;
    end;
  end;

  TryGrant(l);
end;

-- Requests from the recorded owner wait until its write-back or release.
-- Only W0 and the read are retried, which keeps the run short and covers a
-- retry that lands on the oldest write and one that a younger write waits on.
ruleset b: BridgeId; t: TrackerIndex do
  rule "home accepts bridge request"
    request[b][t].valid &
    home[request[b][t].line].phase = HomeIdle &
    !IsBridge(home[request[b][t].line].owner, b)
  ==>
  var
    requester: Agent;
    message: RequestMessage;
  begin
    message := request[b][t];
    ClearRequest(b, t);
    requester.kind := AgentBridge;
    requester.bridge := b;
    StartTransaction(message.line, requester, t, message.kind);
  end;

  rule "home retries bridge request"
    request[b][t].valid &
    !request[b][t].credited &
    (t = 0 | t = ReadTracker) &
    retries_left > 0
  ==>
  var
    class: RequestClass;
  begin
    retries_left := retries_left - 1;
    class := ClassOf(request[b][t].kind);
    ClearRequest(b, t);
    SendResponse(b, t, Retry, 0);
    assert credit_grant[b][class] < CreditLimit "credit grant overflow";
    credit_grant[b][class] := credit_grant[b][class] + 1;
  end;
end;

ruleset b: BridgeId; l: LineId do
  rule "home takes write-back"
    writeback[b][l].valid
  ==>
  begin
    assert IsBridge(home[l].owner, b) "write-back from a bridge that does not own the line";
    cover "write-back arrives before its acknowledgement"
      home[l].phase = HomeWaitAck & IsBridge(home[l].requester, b);
    assert writeback[b][l].data >= home[l].memory "stale write-back";
    home[l].memory := writeback[b][l].data;
    ClearOwner(l);
    writeback[b][l].valid := false;
    undefine writeback[b][l].data;
    TryGrant(l);
  end;

  rule "home takes snoop answer"
    answer[b][l].valid
  ==>
  begin
    assert home[l].phase = HomeSnooping & home[l].bridge_wait[b] "unexpected snoop answer";
    home[l].bridge_wait[b] := false;
    home[l].bridge_sharer[b] := false;
    if answer[b][l].kind = AnswerReleased then
      assert IsBridge(home[l].owner, b) "release from a bridge that does not own the line";
      assert home[l].memory = latest[l] "release leaves memory stale";
      ClearOwner(l);
    end;
    answer[b][l].valid := false;
    undefine answer[b][l].kind;
    TryGrant(l);
  end;

  rule "home takes acknowledgement"
    grant_ack[b][l]
  ==>
  begin
    assert home[l].phase = HomeWaitAck & IsBridge(home[l].requester, b)
      "acknowledgement without a grant";
    grant_ack[b][l] := false;
    CloseTransaction(l);
  end;
end;

ruleset l: LineId do
  rule "core reads shared"
    core[l].state = CacheInvalid &
    home[l].phase = HomeIdle &
    core_requests_left > 0
  ==>
  var
    requester: Agent;
  begin
    core_requests_left := core_requests_left - 1;
    requester.kind := AgentCore;
    undefine requester.bridge;
    StartTransaction(l, requester, 0, CoreReadShared);
  end;

  rule "core reads unique"
    core[l].state != CacheModified &
    home[l].phase = HomeIdle &
    core_requests_left > 0
  ==>
  var
    requester: Agent;
  begin
    core_requests_left := core_requests_left - 1;
    requester.kind := AgentCore;
    undefine requester.bridge;
    StartTransaction(l, requester, 0, CoreReadUnique);
  end;

  rule "core writes"
    core[l].state = CacheModified &
    core_writes_left > 0
  ==>
  begin
    core_writes_left := core_writes_left - 1;
    assert latest[l] < VersionLimit "version limit";
    latest[l] := latest[l] + 1;
    core[l].data := latest[l];
  end;
end;

-- BRIDGE

function OrderingPoint(b: BridgeId): boolean;
begin
  return bridge[b].read_first | bridge[b].write[0].state = WriteCommitted;
end;

function YoungerThanRead(b: BridgeId; w: WriteIndex): boolean;
begin
  return w = 1 | bridge[b].read_first;
end;

function MayCommit(b: BridgeId; w: WriteIndex): boolean;
begin
  return w = 0 | bridge[b].write[w].relaxed | bridge[b].write[0].state = WriteCommitted;
end;

-- A write must not ask for ownership while an older read of its line is
-- still waiting for data, because the home would hold that read until the
-- write-back, which may wait in stream order behind other writes. A write
-- that may not commit yet also waits while the answered read is watched,
-- because a mark would send a replay that the home holds in the same way.
function OlderReadSettled(b: BridgeId; w: WriteIndex): boolean;
begin
  alias read: bridge[b].read do
    return !YoungerThanRead(b, w) |
           read.line != bridge[b].write[w].line |
           read.state = ReadDone |
           (read.state = ReadReturned & (!read.watched | MayCommit(b, w)));
  end;
end;

function RequestOf(full: boolean): RequestKind;
begin
  if full then
    return OwnWithoutData;
  end;
  return OwnWithData;
end;

-- Every loss of ownership and every snoop-invalidate marks watched reads
-- of the line, because the home then no longer lists the bridge at all.
procedure MarkReads(b: BridgeId; l: LineId);
begin
  alias read: bridge[b].read do
    if (read.state = ReadRequested | read.state = ReadRetried | read.state = ReadReturned) &
       read.line = l & read.watched & !OrderingPoint(b) then
      read.marked := true;
    end;
  end;
end;

procedure SendWrite(b: BridgeId; w: WriteIndex; credited: boolean);
begin
  alias write: bridge[b].write[w] do
    SendRequest(b, w, RequestOf(write.full), write.line, credited);
    write.state := WriteRequested;
  end;
end;

procedure SendRead(b: BridgeId; credited: boolean);
begin
  alias read: bridge[b].read do
    read.watched := !OrderingPoint(b);
    if read.watched then
      SendRequest(b, ReadTracker, SnapshotWatched, read.line, credited);
    else
      SendRequest(b, ReadTracker, SnapshotUnwatched, read.line, credited);
    end;
    read.state := ReadRequested;
  end;
end;

-- Local steps that only send are taken at once, because a later send
-- looks the same to the home as a slower channel.
procedure Advance(b: BridgeId);
begin
  -- The read goes first, because a write may wait for it to settle, and
  -- nothing the read does here waits for a write sent here.
  alias read: bridge[b].read do
    if read.state = ReadWaiting &
       (read.line != bridge[b].write[0].line | OrderingPoint(b)) then
      SendRead(b, false);
    end;
    if read.state = ReadReturned & OrderingPoint(b) then
      if read.marked then
        cover "read replayed" true;
        read.marked := false;
        undefine read.data;
        SendRead(b, false);
      else
        assert read.data >= read.floor "read older than its ordering point";
        read.state := ReadDone;
        undefine read.data;
        undefine read.watched;
        undefine read.floor;
      end;
    end;
  end;
  for w: WriteIndex do
    alias write: bridge[b].write[w] do
      if write.state = WriteWaiting &
         (w = 0 | write.line != bridge[b].write[0].line |
          bridge[b].write[0].state = WriteCommitted) then
        if OlderReadSettled(b, w) then
          SendWrite(b, w, false);
        else
          cover "write behind another write waits for an older read"
            bridge[b].read_first & bridge[b].write[0].state != WriteCommitted;
          cover "write that may not commit waits for a watched read"
            bridge[b].read.state = ReadReturned;
        end;
      end;
    end;
  end;
end;

ruleset b: BridgeId; w: WriteIndex do
  rule "bridge commits"
    bridge[b].write[w].state = WriteGranted &
    MayCommit(b, w)
  ==>
  begin
    alias write: bridge[b].write[w] do
      alias l: write.line do
        if !write.full then
          assert write.grant_data = latest[l] "merged grant data is stale";
        end;
        assert latest[l] < VersionLimit "version limit";
        latest[l] := latest[l] + 1;
        write.version := latest[l];
        assert !writeback[b][l].valid "second write-back of one line";
        writeback[b][l].valid := true;
        writeback[b][l].data := latest[l];
        if write.parked then
          SendAnswer(b, l, AnswerInvalid);
        end;
        write.parked := false;
        write.state := WriteCommitted;
        undefine write.grant_data;
        MarkReads(b, l);
      end;
    end;
    if w = 0 & !bridge[b].read_first then
      bridge[b].read.floor := latest[bridge[b].read.line];
    end;
    Advance(b);
  end;
end;

ruleset b: BridgeId; t: TrackerIndex do
  rule "bridge takes response"
    response[b][t].valid
  ==>
  var
    message: ResponseMessage;
  begin
    message := response[b][t];
    response[b][t].valid := false;
    undefine response[b][t].kind;
    undefine response[b][t].data;

    if t = ReadTracker then
      alias read: bridge[b].read do
        assert read.state = ReadRequested "read response without a request";
        switch message.kind
          case ReadData:
            read.state := ReadReturned;
            read.data := message.data;
          case Retry:
            read.state := ReadRetried;
            if bridge[b].credit_bank[ReadClass] > 0 then
              bridge[b].credit_bank[ReadClass] := bridge[b].credit_bank[ReadClass] - 1;
              SendRead(b, true);
            end;
          else
            error "grant to a read tracker";
        end;
      end;
    else
      alias write: bridge[b].write[t] do
        assert write.state = WriteRequested "write response without a request";
        switch message.kind
          case Grant:
            assert write.full "grant without data for a partial line";
            write.state := WriteGranted;
            grant_ack[b][write.line] := true;
          case GrantWithData:
            assert !write.full "grant with data for a full line";
            write.state := WriteGranted;
            write.grant_data := message.data;
            grant_ack[b][write.line] := true;
          case Retry:
            write.state := WriteRetried;
            if bridge[b].credit_bank[WriteClass] > 0 then
              bridge[b].credit_bank[WriteClass] := bridge[b].credit_bank[WriteClass] - 1;
              SendWrite(b, t, true);
            end;
          else
            error "read data to a write tracker";
        end;
      end;
    end;
    Advance(b);
  end;
end;

-- A credit grant may overtake the retry it answers on the response
-- channel, so a credit with no retried request is banked for it.
ruleset b: BridgeId; class: RequestClass do
  rule "bridge takes credit grant"
    credit_grant[b][class] > 0
  ==>
  begin
    credit_grant[b][class] := credit_grant[b][class] - 1;
    if class = WriteClass & bridge[b].write[0].state = WriteRetried then
      SendWrite(b, 0, true);
    elsif class = WriteClass & bridge[b].write[1].state = WriteRetried then
      SendWrite(b, 1, true);
    elsif class = ReadClass & bridge[b].read.state = ReadRetried then
      SendRead(b, true);
    else
      cover "credit grant overtakes its retry" true;
      assert bridge[b].credit_bank[class] < CreditLimit "credit bank overflow";
      bridge[b].credit_bank[class] := bridge[b].credit_bank[class] + 1;
    end;
  end;
end;

-- A granted write that may commit holds the snoop until its write-back
-- leaves. Any other granted write releases and asks again once its older
-- reads allow it.
ruleset b: BridgeId; l: LineId do
  rule "bridge takes snoop"
    snoop[b][l].valid
  ==>
  var
    kind: SnoopKind;
    hit: boolean;
  begin
    assert !exists w: WriteIndex do
              response[b][w].valid & bridge[b].write[w].line = l &
              (response[b][w].kind = Grant | response[b][w].kind = GrantWithData)
            end "snoop overtakes a grant";
    kind := snoop[b][l].kind;
    snoop[b][l].valid := false;
    undefine snoop[b][l].kind;

    hit := false;
    for w: WriteIndex do
      alias write: bridge[b].write[w] do
        if write.state = WriteGranted & write.line = l then
          assert !hit "two granted writes on one line";
          hit := true;
          if MayCommit(b, w) then
            assert !write.parked "second parked snoop";
            cover "snoop held" true;
            write.parked := true;
          else
            cover "write released" true;
            cover "write released by snoop-share" kind = SnoopShare;
            undefine write.grant_data;
            SendAnswer(b, l, AnswerReleased);
            MarkReads(b, l);
            write.state := WriteWaiting;
          end;
        end;
      end;
    end;
    if !hit then
      SendAnswer(b, l, AnswerInvalid);
    end;

    if kind = SnoopInvalidate then
      MarkReads(b, l);
    end;
    Advance(b);
  end;
end;

-- START

procedure SetupBridge(b: BridgeId; line0: LineId; full0: boolean;
                      line1: LineId; full1: boolean; relaxed1: boolean;
                      read_line: LineId; read_first: boolean);
begin
  for w: WriteIndex do
    alias write: bridge[b].write[w] do
      write.state := WriteWaiting;
      write.parked := false;
      undefine write.grant_data;
      undefine write.version;
    end;
  end;
  bridge[b].write[0].line := line0;
  bridge[b].write[0].full := full0;
  bridge[b].write[0].relaxed := false;
  bridge[b].write[1].line := line1;
  bridge[b].write[1].full := full1;
  bridge[b].write[1].relaxed := relaxed1;
  alias read: bridge[b].read do
    read.line := read_line;
    read.state := ReadWaiting;
    read.marked := false;
    undefine read.watched;
    undefine read.data;
    if read_first then
      read.floor := 0;
    else
      undefine read.floor;
    end;
  end;
  bridge[b].read_first := read_first;
  for t: TrackerIndex do
    ClearRequest(b, t);
    response[b][t].valid := false;
    undefine response[b][t].kind;
    undefine response[b][t].data;
  end;
  for class: RequestClass do
    credit_grant[b][class] := 0;
    bridge[b].credit_bank[class] := 0;
  end;
  for l: LineId do
    snoop[b][l].valid := false;
    undefine snoop[b][l].kind;
    answer[b][l].valid := false;
    undefine answer[b][l].kind;
    writeback[b][l].valid := false;
    undefine writeback[b][l].data;
    grant_ack[b][l] := false;
  end;
  seen_w1[b] := false;
end;

-- The first bridge writes x then y (partial) and reads y between the two.
-- The second writes y (partial) then x and reads x between the two, so the
-- two streams cross. W1 of the first bridge is strict, or relaxed without a
-- retry. In the read-first start the first bridge instead reads x, then
-- writes y and x (both full), so its W1 is younger than a read of its line
-- and also waits in stream order behind W0.
ruleset start: StartKind do
  startstate "configured"
  var
    x: LineId;
    y: LineId;
    first: boolean;
  begin
    first := true;
    for l: LineId do
      if first then
        x := l;
      else
        y := l;
      end;
      first := false;
    end;

    first := true;
    for b: BridgeId do
      if !first then
        SetupBridge(b, y, false, x, true, false, x, false);
      elsif start = ReadFirst then
        SetupBridge(b, y, true, x, true, false, x, true);
      else
        SetupBridge(b, x, true, y, false, start = RelaxedStreams, y, false);
      end;
      first := false;
    end;

    -- The core starts with a clean copy of both lines.
    for l: LineId do
      core[l].state := CacheShared;
      core[l].data := 0;
      home[l].phase := HomeIdle;
      undefine home[l].requester;
      undefine home[l].tracker;
      undefine home[l].kind;
      for b: BridgeId do
        home[l].bridge_wait[b] := false;
        home[l].bridge_sharer[b] := false;
      end;
      ClearOwner(l);
      home[l].core_sharer := true;
      home[l].memory := 0;
      latest[l] := 0;
    end;

    core_writes_left := CoreWriteLimit;
    core_requests_left := CoreRequestLimit;
    if start = RelaxedStreams then
      retries_left := 0;
    else
      retries_left := RetryLimit;
    end;

    for b: BridgeId do
      Advance(b);
    end;
  end;
end;

rule "quiescent"
  forall b: BridgeId do
    bridge[b].write[0].state = WriteCommitted &
    bridge[b].write[1].state = WriteCommitted &
    bridge[b].read.state = ReadDone &
    forall l: LineId do
      !snoop[b][l].valid & !answer[b][l].valid & !writeback[b][l].valid & !grant_ack[b][l]
    end
  end &
  forall l: LineId do home[l].phase = HomeIdle end
==>
begin
end;

-- PROPERTIES

cover "request waits for the write-back of its own bridge"
  exists b: BridgeId do exists t: TrackerIndex do
    request[b][t].valid &
    home[request[b][t].line].phase = HomeIdle &
    IsBridge(home[request[b][t].line].owner, b)
  end end;

-- A read request, first or replay, that the home would hold behind a
-- younger write of the same bridge that waits for an older write.
function HeldBehindYoungerWrite(b: BridgeId): boolean;
var
  l: LineId;
  w: WriteIndex;
begin
  if !request[b][ReadTracker].valid then
    return false;
  end;
  l := request[b][ReadTracker].line;
  if !IsBridge(home[l].owner, b) then
    return false;
  end;
  w := home[l].owner_write;
  return YoungerThanRead(b, w) & !MayCommit(b, w);
end;

function GrantedWrites(l: LineId): 0..4;
var
  count: 0..4;
begin
  count := 0;
  for b: BridgeId do
    for w: WriteIndex do
      if bridge[b].write[w].state = WriteGranted & bridge[b].write[w].line = l then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

invariant "single ownership"
  forall l: LineId do
    GrantedWrites(l) + (core[l].state = CacheModified ? 1 : 0) <= 1
  end;

invariant "bridge owns a line only through a tracker"
  forall l: LineId do forall b: BridgeId do
    IsBridge(home[l].owner, b) ->
      (exists w: WriteIndex do
         bridge[b].write[w].line = l &
         (bridge[b].write[w].state = WriteGranted |
          (bridge[b].write[w].state = WriteRequested & response[b][w].valid &
           response[b][w].kind != Retry))
       end
       | writeback[b][l].valid
       | (answer[b][l].valid & answer[b][l].kind = AnswerReleased))
  end end;

invariant "core copies are current"
  forall l: LineId do
    core[l].state != CacheInvalid -> core[l].data = latest[l]
  end;

invariant "memory is current without an owner"
  forall l: LineId do
    home[l].owner.kind = AgentNone -> home[l].memory = latest[l]
  end;

invariant "granted merge data is current"
  forall b: BridgeId do forall w: WriteIndex do
    (bridge[b].write[w].state = WriteGranted & !bridge[b].write[w].full)
      -> bridge[b].write[w].grant_data = latest[bridge[b].write[w].line]
  end end;

invariant "observer never sees W1 with W0 stale"
  forall b: BridgeId do
    (seen_w1[b] & core[bridge[b].write[0].line].state != CacheInvalid)
      -> core[bridge[b].write[0].line].data >= bridge[b].write[0].version
  end;

invariant "no read held behind a younger write"
  forall b: BridgeId do
    !HeldBehindYoungerWrite(b)
  end;

liveness "every bridge transaction completes"
  forall b: BridgeId do
    bridge[b].write[0].state = WriteCommitted &
    bridge[b].write[1].state = WriteCommitted &
    bridge[b].read.state = ReadDone
  end;
