// Of the slots parked on one write and not yet committed, exactly one took
// the hold and it is the oldest, and no further hold goes to that write.
// Committed slots stay parked until their answer is queued. Only the formal
// build reads the slot trackers, which sit in a memory.
module iocb_parked_slots_checker #(
    parameter WRITE_TRACKERS = 4,
    parameter SNOOP_DEPTH = 8,
    parameter COMMIT_AGE_LIMIT = 14
) (
    clk,
    rst_n,
    parked_valid,
    parked_done,
    parked_extra,
    parked_age_flat,
    parked_tracker_flat,
    hold_valid,
    hold_index
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam AGE_WIDTH = 6;
  localparam [AGE_WIDTH-1:0] PARKED_AGE = 3;
  localparam [AGE_WIDTH-1:0] COMMIT_AGE = COMMIT_AGE_LIMIT;

  input wire clk;
  input wire rst_n;
  input wire [SNOOP_DEPTH-1:0] parked_valid;
  input wire [SNOOP_DEPTH-1:0] parked_done;
  input wire [SNOOP_DEPTH-1:0] parked_extra;
  input wire [SNOOP_DEPTH*AGE_WIDTH-1:0] parked_age_flat;
  input wire [SNOOP_DEPTH*WT_INDEX_WIDTH-1:0] parked_tracker_flat;
  input wire hold_valid;
  input wire [WT_INDEX_WIDTH-1:0] hold_index;

  wire [SNOOP_DEPTH-1:0] waiting;

  assign waiting = parked_valid & ~parked_done;

  done_parked :
  assert property (@(posedge clk) disable iff (!rst_n) (parked_done & ~parked_valid) == {SNOOP_DEPTH{1'b0}});

  genvar first;
  genvar second;
  generate
    for (first = 0; first < SNOOP_DEPTH; first = first + 1) begin : g_first
      wire [WT_INDEX_WIDTH-1:0] first_tracker;
      wire [AGE_WIDTH-1:0] first_age;
      wire [SNOOP_DEPTH-1:0] holder_here;

      assign first_tracker = parked_tracker_flat[first*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
      assign first_age = parked_age_flat[first*AGE_WIDTH+:AGE_WIDTH];

      // A slot at the commit age has committed, and no older slot is left
      // to go ahead of it, so it leaves in that cycle.
      parked_aged :
      assert property (@(posedge clk) disable iff (!rst_n) !(parked_valid[first] && first_age < PARKED_AGE));
      waiting_young :
      assert property (@(posedge clk) disable iff (!rst_n) !(waiting[first] && first_age > COMMIT_AGE));
      leaves_by_commit_age :
      assert property (@(posedge clk) disable iff (!rst_n) !(parked_valid[first] && first_age > COMMIT_AGE));

      hold_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(hold_valid && waiting[first] && first_tracker == hold_index));

      for (second = 0; second < SNOOP_DEPTH; second = second + 1) begin : g_second
        wire same_write;
        wire [AGE_WIDTH-1:0] second_age;

        assign same_write = waiting[first] && waiting[second] &&
            parked_tracker_flat[second*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == first_tracker;
        assign second_age = parked_age_flat[second*AGE_WIDTH+:AGE_WIDTH];
        assign holder_here[second] = same_write && !parked_extra[second];

        if (second != first) begin : g_pair
          ages_distinct :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(parked_valid[first] && parked_valid[second] && first_age == second_age));
          holder_oldest :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(same_write && parked_extra[first] && !parked_extra[second] && first_age >= second_age));
        end
        if (second > first) begin : g_later
          one_holder :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(same_write && !parked_extra[first] && !parked_extra[second]));
        end
      end

      extra_has_holder :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(waiting[first] && parked_extra[first] && holder_here == {SNOOP_DEPTH{1'b0}}));
    end
  endgenerate

endmodule

// The held queue of the commit selection holds exactly the parked writes,
// each once, every parked write is granted, the queue pointers agree with
// its count, and each held write is no further back than its wait allows. The proof needs it to
// close by induction.
module iocb_held_queue_checker #(
    parameter WRITE_TRACKERS = 4,
    parameter DEPTH = 8
) (
    clk,
    rst_n,
    parked,
    granted,
    hold_wait_flat,
    storage_flat,
    write_pointer,
    read_pointer,
    count,
    m_valid
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam AGE_WIDTH = 6;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] parked;
  input wire [WRITE_TRACKERS-1:0] granted;
  input wire [WRITE_TRACKERS*AGE_WIDTH-1:0] hold_wait_flat;
  input wire [DEPTH*WT_INDEX_WIDTH-1:0] storage_flat;
  input wire [POINTER_WIDTH-1:0] write_pointer;
  input wire [POINTER_WIDTH-1:0] read_pointer;
  input wire [COUNT_WIDTH-1:0] count;
  input wire m_valid;

  reg [COUNT_WIDTH-1:0] parked_count;
  wire [POINTER_WIDTH-1:0] pointer_distance;
  wire [DEPTH-1:0] occupied;
  integer tracker;

  always @* begin
    parked_count = {COUNT_WIDTH{1'b0}};
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin
      parked_count = parked_count + parked[tracker];
    end
  end

  assign pointer_distance = write_pointer - read_pointer;

  queue_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= DEPTH && pointer_distance == count[POINTER_WIDTH-1:0] && m_valid == (count != 0));
  queue_holds_parked :
  assert property (@(posedge clk) disable iff (!rst_n) count == parked_count);
  parked_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (parked & ~granted) == {WRITE_TRACKERS{1'b0}});

  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_slot
      localparam [POINTER_WIDTH-1:0] SLOT_INDEX = slot;
      wire [POINTER_WIDTH-1:0] distance;
      wire [WT_INDEX_WIDTH-1:0] entry;

      assign distance = SLOT_INDEX - read_pointer;
      assign occupied[slot] = {1'b0, distance} < count;
      assign entry = storage_flat[slot*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

      entry_parked :
      assert property (@(posedge clk) disable iff (!rst_n) !(occupied[slot] && !parked[entry]));

      // A held write moves up one place in every cycle that its wait counts.
      entry_on_schedule :
      assert property (@(posedge clk) disable iff (!rst_n) !(occupied[slot] &&
          hold_wait_flat[entry*AGE_WIDTH+:AGE_WIDTH] + distance > WRITE_TRACKERS));

      for (other = slot + 1; other < DEPTH; other = other + 1) begin : g_other
        entry_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(occupied[slot] && occupied[other] &&
              entry == storage_flat[other*WT_INDEX_WIDTH+:WT_INDEX_WIDTH]));
      end
    end
  endgenerate

endmodule

// The registered pick and continuation of the commit selection keep their
// one-hot copies equal to their indices.
module iocb_commit_pick_checker #(
    parameter WRITE_TRACKERS = 4
) (
    clk,
    rst_n,
    pick_index,
    pick_onehot,
    continuation_index,
    continuation_onehot
);

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);

  input wire clk;
  input wire rst_n;
  input wire [WT_INDEX_WIDTH-1:0] pick_index;
  input wire [WRITE_TRACKERS-1:0] pick_onehot;
  input wire [WT_INDEX_WIDTH-1:0] continuation_index;
  input wire [WRITE_TRACKERS-1:0] continuation_onehot;

  wire [WRITE_TRACKERS-1:0] one;

  assign one = {{(WRITE_TRACKERS - 1) {1'b0}}, 1'b1};

  pick_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_onehot == {WRITE_TRACKERS{1'b0}} || pick_onehot == (one << pick_index));
  continuation_onehot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      continuation_onehot == {WRITE_TRACKERS{1'b0}} ||
      continuation_onehot == (one << continuation_index));

endmodule

// Each waiting entry of the B table counts exactly the lines that the B
// checker still expects for it.
module iocb_bresp_lines_checker #(
    parameter B_BURSTS = 4,
    parameter LINE_COUNT_WIDTH = 7
) (
    clk,
    rst_n,
    live,
    lines_flat,
    remaining_flat
);

  input wire clk;
  input wire rst_n;
  input wire [B_BURSTS-1:0] live;
  input wire [B_BURSTS*LINE_COUNT_WIDTH-1:0] lines_flat;
  input wire [B_BURSTS*LINE_COUNT_WIDTH-1:0] remaining_flat;

  genvar entry;
  generate
    for (entry = 0; entry < B_BURSTS; entry = entry + 1) begin : g_entry
      lines_match :
      assert property (@(posedge clk) disable iff (!rst_n) !(live[entry] &&
          lines_flat[entry*LINE_COUNT_WIDTH+:LINE_COUNT_WIDTH] !=
          remaining_flat[entry*LINE_COUNT_WIDTH+:LINE_COUNT_WIDTH]));
    end
  endgenerate

endmodule

// The beats still owed for each burst are those of the active burst and
// those in the output stage and FIFO, and a beat there has RLAST set exactly
// when no later beat of its burst follows it. Only the formal build reads
// the FIFO storage, which sits in a memory.
module iocb_rbeat_pipe_checker #(
    parameter ID_WIDTH = 2,
    parameter R_BURSTS = 4
) (
    clk,
    rst_n,
    owed_flat,
    burst_id_flat,
    active,
    active_burst,
    active_id,
    active_left,
    out_valid,
    out_burst,
    out_id,
    out_last,
    fifo_count,
    fifo_read_pointer,
    fifo_write_pointer,
    fifo_burst_flat,
    fifo_id_flat,
    fifo_last
);

  `include "iocb_defs.vh"

  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH + 1;
  localparam FIFO_DEPTH = 3;
  localparam PLACES = FIFO_DEPTH + 1;  // FIFO from its head, then the output stage

  input wire clk;
  input wire rst_n;
  input wire [R_BURSTS*BEAT_COUNT_WIDTH-1:0] owed_flat;
  input wire [R_BURSTS*ID_WIDTH-1:0] burst_id_flat;
  input wire active;
  input wire [R_INDEX_WIDTH-1:0] active_burst;
  input wire [ID_WIDTH-1:0] active_id;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] active_left;
  input wire out_valid;
  input wire [R_INDEX_WIDTH-1:0] out_burst;
  input wire [ID_WIDTH-1:0] out_id;
  input wire out_last;
  input wire [1:0] fifo_count;
  input wire [1:0] fifo_read_pointer;
  input wire [1:0] fifo_write_pointer;
  input wire [FIFO_DEPTH*R_INDEX_WIDTH-1:0] fifo_burst_flat;
  input wire [FIFO_DEPTH*ID_WIDTH-1:0] fifo_id_flat;
  input wire [FIFO_DEPTH-1:0] fifo_last;

  // PLACES IN BEAT ORDER
  reg [PLACES-1:0] place_valid;
  reg [PLACES*R_INDEX_WIDTH-1:0] place_burst_flat;
  reg [PLACES*ID_WIDTH-1:0] place_id_flat;
  reg [PLACES-1:0] place_last;
  integer place;
  integer slot;

  always @* begin
    for (place = 0; place < FIFO_DEPTH; place = place + 1) begin
      slot = fifo_read_pointer + place;
      if (slot >= FIFO_DEPTH) slot = slot - FIFO_DEPTH;
      place_valid[place] = place < fifo_count;
      place_burst_flat[place*R_INDEX_WIDTH+:R_INDEX_WIDTH] =
          fifo_burst_flat[slot*R_INDEX_WIDTH+:R_INDEX_WIDTH];
      place_id_flat[place*ID_WIDTH+:ID_WIDTH] = fifo_id_flat[slot*ID_WIDTH+:ID_WIDTH];
      place_last[place] = fifo_last[slot];
    end
    place_valid[FIFO_DEPTH] = out_valid;
    place_burst_flat[FIFO_DEPTH*R_INDEX_WIDTH+:R_INDEX_WIDTH] = out_burst;
    place_id_flat[FIFO_DEPTH*ID_WIDTH+:ID_WIDTH] = out_id;
    place_last[FIFO_DEPTH] = out_last;
  end

  fifo_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FIFO_DEPTH);
  read_pointer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_read_pointer < FIFO_DEPTH);
  wire [2:0] pointer_sum;
  wire [2:0] write_expected;

  assign pointer_sum = fifo_read_pointer + fifo_count;
  assign write_expected = (pointer_sum >= FIFO_DEPTH) ? pointer_sum - FIFO_DEPTH : pointer_sum;

  write_pointer_follows :
  assert property (@(posedge clk) disable iff (!rst_n) write_expected == {1'b0, fifo_write_pointer});

  // OWED BEATS PER BURST
  genvar burst;
  genvar position;
  generate
    for (burst = 0; burst < R_BURSTS; burst = burst + 1) begin : g_burst
      reg [BEAT_COUNT_WIDTH-1:0] in_flight;
      wire [BEAT_COUNT_WIDTH-1:0] owed;
      wire here_active;
      integer index;

      assign owed = owed_flat[burst*BEAT_COUNT_WIDTH+:BEAT_COUNT_WIDTH];
      assign here_active = active && active_burst == burst;

      always @* begin
        in_flight = here_active ? BEAT_COUNT_WIDTH'(active_left) + 1'b1 : {BEAT_COUNT_WIDTH{1'b0}};
        for (index = 0; index < PLACES; index = index + 1) begin
          if (place_valid[index] && place_burst_flat[index*R_INDEX_WIDTH+:R_INDEX_WIDTH] == burst) begin
            in_flight = in_flight + 1'b1;
          end
        end
      end

      owed_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n) owed == in_flight);
      active_id_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(here_active && active_id != burst_id_flat[burst*ID_WIDTH+:ID_WIDTH]));
    end

    for (position = 0; position < PLACES; position = position + 1) begin : g_place
      reg [BEAT_COUNT_WIDTH-1:0] up_to_here;  // beats of the same burst up to this place
      wire [R_INDEX_WIDTH-1:0] place_burst;
      integer earlier;

      assign place_burst = place_burst_flat[position*R_INDEX_WIDTH+:R_INDEX_WIDTH];

      always @* begin
        up_to_here = {BEAT_COUNT_WIDTH{1'b0}};
        for (earlier = 0; earlier <= position; earlier = earlier + 1) begin
          if (place_valid[earlier] &&
              place_burst_flat[earlier*R_INDEX_WIDTH+:R_INDEX_WIDTH] == place_burst) begin
            up_to_here = up_to_here + 1'b1;
          end
        end
      end

      last_matches_owed :
      assert property (@(posedge clk) disable iff (!rst_n) !(place_valid[position] &&
          place_last[position] != (owed_flat[place_burst*BEAT_COUNT_WIDTH+:BEAT_COUNT_WIDTH] == up_to_here)));
      id_matches_burst :
      assert property (@(posedge clk) disable iff (!rst_n) !(place_valid[position] &&
          place_id_flat[position*ID_WIDTH+:ID_WIDTH] != burst_id_flat[place_burst*ID_WIDTH+:ID_WIDTH]));
    end
  endgenerate

endmodule

// The B table links the waiting bursts of each ID in acceptance order. The
// checker's age relation is a strict order on the waiting bursts, the tail
// of an ID is its youngest burst, and every other burst links to the next
// younger burst of its ID.
module iocb_bresp_chain_checker #(
    parameter ID_WIDTH = 2,
    parameter B_BURSTS = 4
) (
    clk,
    rst_n,
    live,
    older_flat,
    id_flat,
    tail,
    successor_valid,
    successor_flat
);

  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);

  input wire clk;
  input wire rst_n;
  input wire [B_BURSTS-1:0] live;
  input wire [B_BURSTS*B_BURSTS-1:0] older_flat;  // bit e*N+o: o accepted before e
  input wire [B_BURSTS*ID_WIDTH-1:0] id_flat;
  input wire [B_BURSTS-1:0] tail;
  input wire [B_BURSTS-1:0] successor_valid;
  input wire [B_BURSTS*B_INDEX_WIDTH-1:0] successor_flat;

  genvar entry;
  genvar other;
  genvar third;
  generate
    for (entry = 0; entry < B_BURSTS; entry = entry + 1) begin : g_entry
      wire [ID_WIDTH-1:0] entry_id;
      wire [B_INDEX_WIDTH-1:0] successor;
      wire [B_BURSTS-1:0] younger_same;  // waiting bursts of the ID accepted after this one
      wire [B_BURSTS-1:0] between;  // younger than this one and older than its successor

      assign entry_id = id_flat[entry*ID_WIDTH+:ID_WIDTH];
      assign successor = successor_flat[entry*B_INDEX_WIDTH+:B_INDEX_WIDTH];

      for (other = 0; other < B_BURSTS; other = other + 1) begin : g_other
        assign younger_same[other] = live[other] && older_flat[other*B_BURSTS+entry] &&
            id_flat[other*ID_WIDTH+:ID_WIDTH] == entry_id;
        assign between[other] = younger_same[other] &&
            older_flat[successor*B_BURSTS+other];

        if (other != entry) begin : g_pair
          older_live :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(live[entry] && older_flat[entry*B_BURSTS+other] && !live[other]));
          older_one_way :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(older_flat[entry*B_BURSTS+other] && older_flat[other*B_BURSTS+entry]));
          older_total :
          assert property (@(posedge clk) disable iff (!rst_n) !(live[entry] && live[other] &&
              !older_flat[entry*B_BURSTS+other] && !older_flat[other*B_BURSTS+entry]));

          for (third = 0; third < B_BURSTS; third = third + 1) begin : g_third
            if (third != entry && third != other) begin : g_distinct
              older_transitive :
              assert property (@(posedge clk) disable iff (!rst_n)
                  !(live[entry] && older_flat[entry*B_BURSTS+other] &&
                    older_flat[other*B_BURSTS+third] && !older_flat[entry*B_BURSTS+third]));
            end
          end
        end else begin : g_self
          older_not_self :
          assert property (@(posedge clk) disable iff (!rst_n) !older_flat[entry*B_BURSTS+entry]);
        end
      end

      tail_youngest :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[entry] && tail[entry] != (younger_same == {B_BURSTS{1'b0}})));
      successor_unless_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[entry] && successor_valid[entry] == tail[entry]));
      successor_next_younger :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(live[entry] && successor_valid[entry] &&
            (!younger_same[successor] || between != {B_BURSTS{1'b0}})));
    end
  endgenerate

endmodule

// OWNERSHIP PROOF STATE
// Ties the record of the ownership checker and the home model of the
// ownership proof to the tracker states, the request register and the
// write-back pipeline. Every committed write has exactly one write-back in
// the read stage or in one of the two output queues until the port takes it.
// The home model records an answer when the port delivers it, and the tracker
// acts on it a cycle later from the write tracker's answer registers, so an
// answer waiting there counts as taken.
module iocb_owner_state_checker #(
    parameter WRITE_TRACKERS = 4,
    parameter QUEUE_DEPTH = 3,
    parameter SNOOP_DEPTH = 8
) (
    clk,
    rst_n,
    state_flat,
    device,
    launched,
    sent_own_data,
    sent_allow_retry,
    busy,
    write_back_pending,
    parked,
    live,
    in_use,
    write_back_owed,
    owned,
    hold_owed,
    asked,
    asked_data,
    asked_retry,
    device_sent,
    retried,
    atomic_sent,
    filling,
    holding,
    atomic_flat,
    wreq_valid,
    wreq_index,
    wreq_opcode,
    wreq_allow_retry,
    answer_rsp_valid,
    answer_rsp_lane,
    answer_rsp_opcode,
    answer_dat_valid,
    answer_dat_lane,
    answer_regrant_valid,
    answer_regrant_lane,
    stage_valid,
    stage_issue,
    stage_reserved,
    stage_onehot,
    normal_count,
    normal_read_pointer,
    normal_write_pointer,
    normal_flags,
    normal_entries,
    reserved_count,
    reserved_read_pointer,
    reserved_write_pointer,
    reserved_flags,
    reserved_entries,
    device_done,
    device_done_index,
    slot_valid,
    slot_done,
    slot_extra,
    snoop_stage,
    snoop_queue_count,
    snoops_inside,
    slot_older_flat,
    slot_tracker_flat
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam STATE_WIDTH = 4;
  localparam COUNT_WIDTH = $clog2(QUEUE_DEPTH + 1);
  localparam POINTER_WIDTH = $clog2(QUEUE_DEPTH);
  localparam SLOT_WIDTH = WT_INDEX_WIDTH + 1 + IOCB_OPCODE_WIDTH;  // index, device, atomic
  localparam ANSWER_LANES = (WRITE_TRACKERS < 16) ? WRITE_TRACKERS : 16;  // as in the write tracker
  localparam ANSWER_GROUPS = (WRITE_TRACKERS + ANSWER_LANES - 1) / ANSWER_LANES;
  localparam LANE_WIDTH = $clog2(ANSWER_LANES);
  localparam [STATE_WIDTH-1:0] STATE_FREE = 4'd0;
  localparam [STATE_WIDTH-1:0] STATE_FILL = 4'd1;
  localparam [STATE_WIDTH-1:0] STATE_ASK = 4'd2;
  localparam [STATE_WIDTH-1:0] STATE_SENT = 4'd3;
  localparam [STATE_WIDTH-1:0] STATE_RETRIED = 4'd4;
  localparam [STATE_WIDTH-1:0] STATE_RESEND = 4'd5;
  localparam [STATE_WIDTH-1:0] STATE_GRANTED = 4'd6;
  localparam [STATE_WIDTH-1:0] STATE_DEVICE_WAIT = 4'd7;
  localparam [STATE_WIDTH-1:0] STATE_DEVICE_SENT = 4'd8;
  localparam [STATE_WIDTH-1:0] STATE_RETIRE = 4'd9;
  localparam [STATE_WIDTH-1:0] STATE_DRAIN = 4'd10;
  localparam [STATE_WIDTH-1:0] STATE_ATOMIC_WAIT = 4'd11;
  localparam [STATE_WIDTH-1:0] STATE_ATOMIC_SENT = 4'd12;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS*STATE_WIDTH-1:0] state_flat;
  input wire [WRITE_TRACKERS-1:0] device;
  input wire [WRITE_TRACKERS-1:0] launched;
  input wire [WRITE_TRACKERS-1:0] sent_own_data;
  input wire [WRITE_TRACKERS-1:0] sent_allow_retry;
  input wire [WRITE_TRACKERS-1:0] busy;
  input wire [WRITE_TRACKERS-1:0] write_back_pending;
  input wire [WRITE_TRACKERS-1:0] parked;
  input wire [WRITE_TRACKERS-1:0] live;
  input wire [WRITE_TRACKERS-1:0] in_use;
  input wire [WRITE_TRACKERS-1:0] write_back_owed;
  input wire [WRITE_TRACKERS-1:0] owned;
  input wire [WRITE_TRACKERS-1:0] hold_owed;
  input wire [WRITE_TRACKERS-1:0] asked;
  input wire [WRITE_TRACKERS-1:0] asked_data;
  input wire [WRITE_TRACKERS-1:0] asked_retry;
  input wire [WRITE_TRACKERS-1:0] device_sent;
  input wire [WRITE_TRACKERS-1:0] retried;
  input wire [WRITE_TRACKERS-1:0] atomic_sent;
  input wire [WRITE_TRACKERS-1:0] filling;
  input wire [WRITE_TRACKERS-1:0] holding;
  input wire [WRITE_TRACKERS*IOCB_OPCODE_WIDTH-1:0] atomic_flat;
  input wire wreq_valid;
  input wire [WT_INDEX_WIDTH-1:0] wreq_index;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] wreq_opcode;
  input wire wreq_allow_retry;
  input wire [ANSWER_GROUPS-1:0] answer_rsp_valid;
  input wire [ANSWER_GROUPS*LANE_WIDTH-1:0] answer_rsp_lane;
  input wire [ANSWER_GROUPS*IOCB_FAB_OPCODE_WIDTH-1:0] answer_rsp_opcode;
  input wire [ANSWER_GROUPS-1:0] answer_dat_valid;
  input wire [ANSWER_GROUPS*LANE_WIDTH-1:0] answer_dat_lane;
  input wire [ANSWER_GROUPS-1:0] answer_regrant_valid;
  input wire [ANSWER_GROUPS*LANE_WIDTH-1:0] answer_regrant_lane;
  input wire stage_valid;
  input wire stage_issue;
  input wire stage_reserved;
  input wire [WRITE_TRACKERS-1:0] stage_onehot;
  input wire [COUNT_WIDTH-1:0] normal_count;
  input wire [POINTER_WIDTH-1:0] normal_read_pointer;
  input wire [POINTER_WIDTH-1:0] normal_write_pointer;
  input wire [1:0] normal_flags;  // m_valid and s_ready registers
  input wire [QUEUE_DEPTH*SLOT_WIDTH-1:0] normal_entries;  // {index, device, atomic} per slot
  input wire [COUNT_WIDTH-1:0] reserved_count;
  input wire [POINTER_WIDTH-1:0] reserved_read_pointer;
  input wire [POINTER_WIDTH-1:0] reserved_write_pointer;
  input wire [1:0] reserved_flags;
  input wire [QUEUE_DEPTH*SLOT_WIDTH-1:0] reserved_entries;
  input wire device_done;
  input wire [WT_INDEX_WIDTH-1:0] device_done_index;
  input wire [SNOOP_DEPTH-1:0] slot_valid;  // parking slots of the snoop engine
  input wire [SNOOP_DEPTH-1:0] slot_done;
  input wire [SNOOP_DEPTH-1:0] slot_extra;
  input wire snoop_stage;
  input wire [SNOOP_DEPTH-1:0] snoop_queue_count;
  input wire [SNOOP_DEPTH-1:0] snoops_inside;
  input wire [SNOOP_DEPTH*SNOOP_DEPTH-1:0] slot_older_flat;  // per slot, the slots parked before it
  input wire [SNOOP_DEPTH*WT_INDEX_WIDTH-1:0] slot_tracker_flat;

  // SNOOPS INSIDE THE ENGINE
  reg [SNOOP_DEPTH-1:0] slots_used;
  integer used;

  always @* begin
    slots_used = {SNOOP_DEPTH{1'b0}};
    for (used = 0; used < SNOOP_DEPTH; used = used + 1) begin
      slots_used = slots_used + slot_valid[used];
    end
  end

  snoops_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      snoops_inside == snoop_stage + slots_used + snoop_queue_count &&
      (slot_done & ~slot_valid) == {SNOOP_DEPTH{1'b0}} && snoops_inside <= SNOOP_DEPTH);

  // The parked slots are in a strict order of age, so exactly one answer
  // leaves per cycle.
  genvar first;
  genvar second;
  genvar third;
  generate
    for (first = 0; first < SNOOP_DEPTH; first = first + 1) begin : g_first
      slot_older_parked :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot_older_flat[first*SNOOP_DEPTH+first] ||
            (slot_older_flat[first*SNOOP_DEPTH+:SNOOP_DEPTH] & ~slot_valid) != {SNOOP_DEPTH{1'b0}}));
      for (second = 0; second < SNOOP_DEPTH; second = second + 1) begin : g_second
        if (second != first) begin : g_pair
          slot_order_total :
          assert property (@(posedge clk) disable iff (!rst_n)
              !(slot_valid[first] && slot_valid[second] &&
                slot_older_flat[first*SNOOP_DEPTH+second] == slot_older_flat[second*SNOOP_DEPTH+first]));
          for (third = 0; third < SNOOP_DEPTH; third = third + 1) begin : g_third
            if (third != first && third != second) begin : g_triple
              slot_order_transitive :
              assert property (@(posedge clk) disable iff (!rst_n)
                  !(slot_older_flat[first*SNOOP_DEPTH+second] && slot_older_flat[second*SNOOP_DEPTH+third] &&
                    !slot_older_flat[first*SNOOP_DEPTH+third]));
            end
          end
        end
      end
    end
  endgenerate

  // QUEUE OCCUPANCY
  wire [QUEUE_DEPTH-1:0] normal_used;
  wire [QUEUE_DEPTH-1:0] reserved_used;

  genvar slot;
  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_slot
      localparam [POINTER_WIDTH-1:0] SLOT = slot;
      wire [POINTER_WIDTH:0] normal_distance;
      wire [POINTER_WIDTH:0] reserved_distance;

      assign normal_distance = (SLOT >= normal_read_pointer) ? SLOT - normal_read_pointer :
          SLOT + QUEUE_DEPTH - normal_read_pointer;
      assign reserved_distance = (SLOT >= reserved_read_pointer) ? SLOT - reserved_read_pointer :
          SLOT + QUEUE_DEPTH - reserved_read_pointer;
      assign normal_used[slot] = normal_distance < normal_count;
      assign reserved_used[slot] = reserved_distance < reserved_count;
    end
  endgenerate

  queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_read_pointer < QUEUE_DEPTH && reserved_read_pointer < QUEUE_DEPTH &&
      normal_count <= QUEUE_DEPTH && reserved_count <= QUEUE_DEPTH &&
      normal_write_pointer < QUEUE_DEPTH && reserved_write_pointer < QUEUE_DEPTH);
  normal_queue_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_write_pointer == (normal_read_pointer + normal_count) % QUEUE_DEPTH &&
      normal_flags[1] == (normal_count != 0) && !(normal_flags[0] && normal_count == QUEUE_DEPTH));
  reserved_queue_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_write_pointer == (reserved_read_pointer + reserved_count) % QUEUE_DEPTH &&
      reserved_flags[1] == (reserved_count != 0) && !(reserved_flags[0] && reserved_count == QUEUE_DEPTH));
  stage_one_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stage_valid && (stage_onehot == 0 || (stage_onehot & (stage_onehot - 1'b1)) != 0)));

  genvar tracker;
  generate
    for (tracker = 0; tracker < WRITE_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [WT_INDEX_WIDTH-1:0] INDEX = tracker;
      localparam integer GROUP = tracker / ANSWER_LANES;
      localparam integer LANE_NUMBER = tracker % ANSWER_LANES;
      localparam [LANE_WIDTH-1:0] LANE = LANE_NUMBER[LANE_WIDTH-1:0];
      wire [STATE_WIDTH-1:0] state;
      wire rsp_waiting;  // answers in the answer registers, taken next cycle
      wire grant_waiting;
      wire retry_waiting;
      wire completion_waiting;
      wire data_waiting;
      wire regrant_waiting;
      wire request_here;
      wire in_stage;
      wire atomic_write;
      wire [2:0] own_queued;  // ownership write-backs of this tracker in the pipeline
      reg waited_on;  // a parking slot waits on this write
      reg held_here;  // the holding slot of this write waits
      integer parking;
      reg [2:0] own_sum;
      reg [2:0] issue_sum;  // device writes and atomics in the pipeline
      reg [2:0] reserved_sum;
      reg entries_match;  // queued entries carry the kind of their tracker
      integer entry;

      assign state = state_flat[tracker*STATE_WIDTH+:STATE_WIDTH];
      assign rsp_waiting = answer_rsp_valid[GROUP] && answer_rsp_lane[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE;
      assign grant_waiting = rsp_waiting &&
          answer_rsp_opcode[GROUP*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH] == IOCB_RSP_GRANT;
      assign retry_waiting = rsp_waiting &&
          answer_rsp_opcode[GROUP*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH] == IOCB_RSP_RETRY;
      assign completion_waiting = rsp_waiting &&
          answer_rsp_opcode[GROUP*IOCB_FAB_OPCODE_WIDTH+:IOCB_FAB_OPCODE_WIDTH] == IOCB_RSP_COMPLETION;
      assign data_waiting = answer_dat_valid[GROUP] && answer_dat_lane[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE;
      assign regrant_waiting = answer_regrant_valid[GROUP] &&
          answer_regrant_lane[GROUP*LANE_WIDTH+:LANE_WIDTH] == LANE;
      assign request_here = wreq_valid && wreq_index == INDEX;
      assign in_stage = stage_valid && stage_onehot[tracker];
      assign atomic_write = atomic_flat[tracker*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH] != 0;

      always @* begin
        waited_on = 1'b0;
        held_here = 1'b0;
        for (parking = 0; parking < SNOOP_DEPTH; parking = parking + 1) begin
          if (slot_valid[parking] && !slot_done[parking] &&
              slot_tracker_flat[parking*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == INDEX) begin
            waited_on = 1'b1;
            held_here = held_here | !slot_extra[parking];
          end
        end
      end

      always @* begin
        own_sum = {2'b00, in_stage && !stage_issue};
        issue_sum = {2'b00, in_stage && stage_issue};
        entries_match = !(in_stage && stage_issue != (device[tracker] || atomic_write));
        reserved_sum = {2'b00, in_stage && stage_reserved};
        for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
          if (normal_used[entry] && normal_entries[entry*SLOT_WIDTH+1+IOCB_OPCODE_WIDTH+:WT_INDEX_WIDTH] == INDEX) begin
            entries_match = entries_match &&
                normal_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] == (device[tracker] && !atomic_write) &&
                normal_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] ==
                atomic_flat[tracker*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH];
            own_sum = own_sum + (!normal_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] &&
                normal_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] == 0);
            issue_sum = issue_sum + (normal_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] ||
                normal_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] != 0);
          end
          if (reserved_used[entry] && reserved_entries[entry*SLOT_WIDTH+1+IOCB_OPCODE_WIDTH+:WT_INDEX_WIDTH] == INDEX) begin
            entries_match = entries_match &&
                reserved_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] == (device[tracker] && !atomic_write) &&
                reserved_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] ==
                atomic_flat[tracker*IOCB_OPCODE_WIDTH+:IOCB_OPCODE_WIDTH];
            own_sum = own_sum + (!reserved_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] &&
                reserved_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] == 0);
            issue_sum = issue_sum + (reserved_entries[entry*SLOT_WIDTH+IOCB_OPCODE_WIDTH] ||
                reserved_entries[entry*SLOT_WIDTH+:IOCB_OPCODE_WIDTH] != 0);
            reserved_sum = reserved_sum + 1'b1;
          end
        end
      end

      // RECORDS AGAINST THE TRACKER STATE
      live_is_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          live[tracker] == (state != STATE_FREE && state != STATE_DRAIN) && busy[tracker] == live[tracker]);
      in_use_is_not_free :
      assert property (@(posedge clk) disable iff (!rst_n) in_use[tracker] == (state != STATE_FREE));
      owed_is_pending :
      assert property (@(posedge clk) disable iff (!rst_n) write_back_owed[tracker] == write_back_pending[tracker]);
      owned_is_granted_or_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          owned[tracker] == (state == STATE_GRANTED || write_back_pending[tracker] || grant_waiting ||
          data_waiting) && holding[tracker] == owned[tracker]);
      pending_in_drain :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(write_back_pending[tracker] && state != STATE_DRAIN));
      filling_is_fill :
      assert property (@(posedge clk) disable iff (!rst_n) filling[tracker] == (state == STATE_FILL));
      retried_is_retried :
      assert property (@(posedge clk) disable iff (!rst_n)
          retried[tracker] == ((state == STATE_RETRIED && !regrant_waiting) || retry_waiting));

      // ANSWER REGISTERS
      answer_in_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((grant_waiting || retry_waiting || data_waiting) && (state != STATE_SENT || request_here)));
      answer_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(rsp_waiting && data_waiting) && !(grant_waiting && sent_own_data[tracker]) &&
          !(data_waiting && !sent_own_data[tracker]) && !(retry_waiting && !sent_allow_retry[tracker]) &&
          !(rsp_waiting && !grant_waiting && !retry_waiting && !completion_waiting));
      completion_in_device_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(completion_waiting && !(state == STATE_DEVICE_SENT && launched[tracker])));
      regrant_in_retried :
      assert property (@(posedge clk) disable iff (!rst_n) !(regrant_waiting && state != STATE_RETRIED));

      // REQUESTS
      asked_is_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          asked[tracker] == (state == STATE_SENT && !request_here && !rsp_waiting && !data_waiting));
      asked_kind :
      assert property (@(posedge clk) disable iff (!rst_n) !(asked[tracker] &&
          (asked_data[tracker] != sent_own_data[tracker] || asked_retry[tracker] != sent_allow_retry[tracker])));
      request_register :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(request_here && state != STATE_SENT));
      request_register_kind :
      assert property (@(posedge clk) disable iff (!rst_n) !(request_here &&
          ((wreq_opcode == IOCB_REQ_OWN_DATA) != sent_own_data[tracker] ||
           wreq_allow_retry != sent_allow_retry[tracker])));

      // WRITE-BACK PIPELINE
      one_write_back_queued :
      assert property (@(posedge clk) disable iff (!rst_n) own_sum == {2'b00, write_back_pending[tracker]});
      issue_queued_or_sent :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_sum + device_sent[tracker] + atomic_sent[tracker] + completion_waiting ==
          {2'b00, state == STATE_DEVICE_SENT || state == STATE_ATOMIC_SENT});
      device_sent_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(device_sent[tracker] && !(state == STATE_DEVICE_SENT && launched[tracker])) &&
          !(atomic_sent[tracker] && state != STATE_ATOMIC_SENT));
      queued_kind :
      assert property (@(posedge clk) disable iff (!rst_n) entries_match);
      issue_states :
      assert property (@(posedge clk) disable iff (!rst_n) !(device[tracker] && atomic_write) &&
          !((state == STATE_ATOMIC_WAIT || state == STATE_ATOMIC_SENT) && !atomic_write) &&
          !((state == STATE_DEVICE_WAIT || state == STATE_DEVICE_SENT) && !device[tracker]));
      no_ownership_for_issue :
      assert property (@(posedge clk) disable iff (!rst_n) !((atomic_write || device[tracker]) &&
          (state == STATE_ASK || state == STATE_SENT || state == STATE_RETRIED ||
           state == STATE_RESEND || state == STATE_GRANTED)));
      reserved_after_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((reserved_sum != 0 || parked[tracker]) && !hold_owed[tracker]));
      parked_is_waited_on :
      assert property (@(posedge clk) disable iff (!rst_n)
          parked[tracker] == waited_on && (!waited_on || held_here));
      parked_granted :
      assert property (@(posedge clk) disable iff (!rst_n) !(waited_on && state != STATE_GRANTED));
      retire_register :
      assert property (@(posedge clk) disable iff (!rst_n)
          (state == STATE_RETIRE) == (device_done && device_done_index == INDEX));
    end
  endgenerate

endmodule

// READ TRACKER STATE
// Ties the life checker and the home model of the read proof to the entry
// states. Allocation into a busy entry and allocation of an entry other than
// the one that rt_alloc named are properties of the proof, the rest are
// induction helpers.
module iocb_read_state_checker #(
    parameter READ_TRACKERS = 4
) (
    clk,
    rst_n,
    rt_alloc_valid,
    rt_alloc_index,
    entry_alloc,
    state_flat,
    released_flat,
    allow_retry_flat,
    atomic,
    in_use,
    released,
    asked,
    asked_retry,
    retried,
    atomic_owed,
    rreq_valid,
    rreq_index,
    rreq_allow_retry
);

  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam STATE_WIDTH = 3;
  localparam [STATE_WIDTH-1:0] STATE_FREE = 3'd0;
  localparam [STATE_WIDTH-1:0] STATE_WAIT = 3'd1;
  localparam [STATE_WIDTH-1:0] STATE_PENDING = 3'd2;
  localparam [STATE_WIDTH-1:0] STATE_RETRY = 3'd3;
  localparam [STATE_WIDTH-1:0] STATE_DONE = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic [READ_TRACKERS-1:0] entry_alloc;  // allocation seen by each entry
  input logic [READ_TRACKERS*STATE_WIDTH-1:0] state_flat;
  input logic [READ_TRACKERS-1:0] released_flat;
  input logic [READ_TRACKERS-1:0] allow_retry_flat;
  input logic [READ_TRACKERS-1:0] atomic;
  input logic [READ_TRACKERS-1:0] in_use;
  input logic [READ_TRACKERS-1:0] released;
  input logic [READ_TRACKERS-1:0] asked;
  input logic [READ_TRACKERS-1:0] asked_retry;
  input logic [READ_TRACKERS-1:0] retried;
  input logic [READ_TRACKERS-1:0] atomic_owed;
  input logic rreq_valid;
  input logic [RT_INDEX_WIDTH-1:0] rreq_index;
  input logic rreq_allow_retry;

  // ALLOCATION
  // The entries take an allocation from its registered copies a cycle after
  // rt_alloc.
  logic alloc_valid_reg;
  logic [RT_INDEX_WIDTH-1:0] alloc_index_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid_reg <= 1'b0;
      alloc_index_reg <= {RT_INDEX_WIDTH{1'b0}};
    end else begin
      alloc_valid_reg <= rt_alloc_valid;
      alloc_index_reg <= rt_alloc_index;
    end
  end

  read_alloc_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_alloc == ({{(READ_TRACKERS - 1) {1'b0}}, alloc_valid_reg} << alloc_index_reg));

  genvar tracker;
  generate
    for (tracker = 0; tracker < READ_TRACKERS; tracker = tracker + 1) begin : g_tracker
      localparam [RT_INDEX_WIDTH-1:0] INDEX = tracker;
      logic [STATE_WIDTH-1:0] state;

      assign state = state_flat[tracker*STATE_WIDTH+:STATE_WIDTH];

      read_alloc_free_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(entry_alloc[tracker] && state != STATE_FREE));

      // HELPERS
      read_state_known :
      assert property (@(posedge clk) disable iff (!rst_n) state <= STATE_DONE);
      read_in_use_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          in_use[tracker] == (state != STATE_FREE || entry_alloc[tracker]));
      read_released_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(in_use[tracker] && !entry_alloc[tracker] &&
            released[tracker] != released_flat[tracker]) &&
          !(entry_alloc[tracker] && released[tracker]));
      read_asked_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(asked[tracker] && state != STATE_PENDING) &&
          !(retried[tracker] && state != STATE_RETRY) &&
          !(atomic_owed[tracker] && !entry_alloc[tracker] &&
            !(state == STATE_WAIT && atomic[tracker] && !allow_retry_flat[tracker])));
      read_request_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(rreq_valid && rreq_index == INDEX &&
            ((state != STATE_PENDING && !entry_alloc[tracker]) || asked[tracker])));
      read_retry_matches :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(asked[tracker] && asked_retry[tracker] != allow_retry_flat[tracker]) &&
          !(rreq_valid && rreq_index == INDEX && !entry_alloc[tracker] &&
            rreq_allow_retry != allow_retry_flat[tracker]));
    end
  endgenerate

endmodule
