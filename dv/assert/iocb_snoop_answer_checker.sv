module iocb_snoop_answer_checker #(
    parameter SNOOP_DEPTH = 8,
    parameter ANSWER_LIMIT = 24
) (
    clk,
    rst_n,
    park,
    free_slot,
    parked_valid,
    parked_older,
    answer_request,
    commit_match,
    push_commit,
    push_decision,
    write_pointer,
    decision_pointer,
    read_pointer,
    queue_count
);

  localparam SLOT_INDEX_WIDTH = (SNOOP_DEPTH > 1) ? $clog2(SNOOP_DEPTH) : 1;
  localparam QUEUE_SLOTS = 1 << SLOT_INDEX_WIDTH;
  localparam QUEUE_COUNT_WIDTH = SLOT_INDEX_WIDTH + 1;
  localparam integer QUEUE_SLOTS_VALUE = QUEUE_SLOTS;
  localparam [QUEUE_COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_SLOTS_VALUE[QUEUE_COUNT_WIDTH-1:0];
  localparam AGE_WIDTH = 6;
  localparam [AGE_WIDTH-1:0] AGE_MAX = {AGE_WIDTH{1'b1}};
  // A snoop reaches the engine one cycle after the port and is decided in the
  // next, so an entry made at the decision is three cycles old a cycle later.
  localparam [AGE_WIDTH-1:0] DECIDED_AGE = 3;
  // An answer popped at age a is on m_fab_rsp_valid at age a + 1.
  localparam [AGE_WIDTH-1:0] QUEUE_LIMIT = ANSWER_LIMIT - 1;
  localparam [AGE_WIDTH-1:0] PARK_LIMIT = ANSWER_LIMIT - 2;

  input logic clk;
  input logic rst_n;
  input logic park;
  input logic [SNOOP_DEPTH-1:0] free_slot;
  input logic [SNOOP_DEPTH-1:0] parked_valid;
  input logic [SNOOP_DEPTH*SNOOP_DEPTH-1:0] parked_older;
  input logic [SNOOP_DEPTH-1:0] answer_request;
  input logic [SNOOP_DEPTH-1:0] commit_match;
  input logic push_commit;
  input logic push_decision;
  input logic [SLOT_INDEX_WIDTH-1:0] write_pointer;
  input logic [SLOT_INDEX_WIDTH-1:0] decision_pointer;
  input logic [SLOT_INDEX_WIDTH-1:0] read_pointer;
  input logic [QUEUE_COUNT_WIDTH-1:0] queue_count;

  function automatic [AGE_WIDTH-1:0] older;
    input [AGE_WIDTH-1:0] age;
    begin
      older = (age == AGE_MAX) ? AGE_MAX : age + 1'b1;
    end
  endfunction

  // PARKED SNOOPS
  logic [SNOOP_DEPTH*AGE_WIDTH-1:0] parked_age_flat;
  logic [AGE_WIDTH-1:0] commit_age;

  always_comb begin
    commit_age = '0;
    for (int slot = 0; slot < SNOOP_DEPTH; slot++) begin
      if (commit_match[slot]) begin
        commit_age = commit_age | parked_age_flat[slot*AGE_WIDTH+:AGE_WIDTH];
      end
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < SNOOP_DEPTH; slot = slot + 1) begin : g_parked
      logic [AGE_WIDTH-1:0] age;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          age <= '0;
        end else if (park && free_slot[slot]) begin
          age <= DECIDED_AGE;
        end else begin
          age <= older(age);
        end
      end

      assign parked_age_flat[slot*AGE_WIDTH+:AGE_WIDTH] = age;

      parked_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) !(parked_valid[slot] && age > PARK_LIMIT));
    end
  endgenerate

  // AGE ORDER
  genvar other;
  generate
    for (slot = 0; slot < SNOOP_DEPTH; slot = slot + 1) begin : g_order
      logic [AGE_WIDTH-1:0] age;

      assign age = parked_age_flat[slot*AGE_WIDTH+:AGE_WIDTH];

      for (other = 0; other < SNOOP_DEPTH; other = other + 1) begin : g_other
        logic [AGE_WIDTH-1:0] other_age;
        logic older_bit;

        assign other_age = parked_age_flat[other*AGE_WIDTH+:AGE_WIDTH];
        assign older_bit = parked_older[slot*SNOOP_DEPTH+other];

        older_parked :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(older_bit && (other == slot || !parked_valid[other])));
        older_by_age :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(parked_valid[slot] && parked_valid[other] && other != slot &&
              older_bit != (other_age > age)));
        answer_oldest_first :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(commit_match[slot] && answer_request[other] && other_age > age));
      end
    end
  endgenerate

  // RESPONSE QUEUE
  logic [SLOT_INDEX_WIDTH-1:0] pointer_distance;

  assign pointer_distance = write_pointer - read_pointer;

  queue_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_distance == queue_count[SLOT_INDEX_WIDTH-1:0] && queue_count <= QUEUE_FULL);

  generate
    for (slot = 0; slot < QUEUE_SLOTS; slot = slot + 1) begin : g_queue
      localparam [SLOT_INDEX_WIDTH-1:0] SLOT_INDEX = slot;
      logic [AGE_WIDTH-1:0] age;
      logic [SLOT_INDEX_WIDTH-1:0] distance;
      logic occupied;

      assign distance = SLOT_INDEX - read_pointer;
      assign occupied = {1'b0, distance} < queue_count;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          age <= '0;
        end else if (push_commit && write_pointer == SLOT_INDEX) begin
          age <= older(commit_age);
        end else if (push_decision && decision_pointer == SLOT_INDEX) begin
          age <= DECIDED_AGE;
        end else begin
          age <= older(age);
        end
      end

      // An answer leaves the queue one place per cycle, so its age and its
      // distance from the head grow no more than one per cycle together.
      answer_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) !(occupied && age > QUEUE_LIMIT));
      answer_on_schedule :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(occupied && age + AGE_WIDTH'(distance) > QUEUE_LIMIT));
    end
  endgenerate

endmodule
