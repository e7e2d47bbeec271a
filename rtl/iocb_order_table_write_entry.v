// Ordering state of one write tracker and its share of the allocation compares.
module iocb_order_table_write_entry #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    own_index,
    entry_line,
    barrier_blocked,
    write_key_id,
    write_key_tag,
    write_key_line,
    read_key_id,
    read_key_tag,
    read_key_ido,
    read_key_line,
    read_key_stamp,
    read_found_ido,
    read_frontier,
    link_valid,
    link_select,
    link_index,
    link_id,
    link_tag,
    link_ido,
    link_relaxed,
    link_stamp,
    link_pred_valid,
    link_pred_index,
    link_pred_stamp,
    link_pred_aged,
    link_chainable,
    link_behind,
    unlink_valid,
    unlink_self,
    unlink_index,
    unlink_pred_valid,
    unlink_pred_index,
    unlink_pred_stamp,
    unlink_pred_aged,
    unlink_succ_valid,
    unlink_succ_index,
    unlink_succ_chainable,
    unlink_tail,
    retired_self,
    retired_valid,
    retired_index,
    retired_head,
    live,
    id,
    tag,
    pred_valid,
    pred_index,
    pred_stamp,
    pred_aged,
    succ_valid,
    succ_index,
    succ_chainable,
    tail,
    write_found_valid,
    write_found_index,
    write_found_stamp,
    write_found_aged,
    read_found_wait_valid,
    read_found_wait_index,
    read_found_line_valid,
    read_found_line_index,
    read_wait_answer,
    read_wait_answer_leaving,
    read_line_answer,
    read_line_answer_leaving,
    head_retiring,
    reads_in,
    may_request,
    may_commit,
    chain_valid,
    chain_index
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;
  localparam LIST_LINE = 2;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;
  localparam LIST_STAMP_WIDTH = LISTS * IOCB_STAMP_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire [WT_INDEX_WIDTH-1:0] own_index;  // tied at the instance
  input wire [LINE_ADDR_WIDTH-1:0] entry_line;  // from the write tracker
  input wire barrier_blocked;
  input wire [ID_WIDTH-1:0] write_key_id;
  input wire [IOCB_TAG_WIDTH-1:0] write_key_tag;
  input wire [LINE_ADDR_WIDTH-1:0] write_key_line;
  input wire [ID_WIDTH-1:0] read_key_id;
  input wire [IOCB_TAG_WIDTH-1:0] read_key_tag;
  input wire read_key_ido;
  input wire [LINE_ADDR_WIDTH-1:0] read_key_line;
  input wire [IOCB_STAMP_WIDTH-1:0] read_key_stamp;
  input wire read_found_ido;  // of the read in the link stage
  input wire [IOCB_STAMP_WIDTH-1:0] read_frontier;  // one cycle late
  input wire link_valid;
  input wire link_select;  // link_index names this row
  input wire [WT_INDEX_WIDTH-1:0] link_index;
  input wire [ID_WIDTH-1:0] link_id;
  input wire [IOCB_TAG_WIDTH-1:0] link_tag;
  input wire link_ido;
  input wire link_relaxed;
  input wire [IOCB_STAMP_WIDTH-1:0] link_stamp;
  input wire [LISTS-1:0] link_pred_valid;
  input wire [LIST_INDEX_WIDTH-1:0] link_pred_index;
  input wire [LIST_STAMP_WIDTH-1:0] link_pred_stamp;
  input wire [LISTS-1:0] link_pred_aged;
  input wire [LISTS-1:0] link_chainable;
  input wire [LISTS-1:0] link_behind;  // the new write follows this row
  input wire unlink_valid;  // the write leaving in this cycle
  input wire unlink_self;
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire [LISTS-1:0] unlink_pred_valid;
  input wire [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  input wire [LIST_STAMP_WIDTH-1:0] unlink_pred_stamp;
  input wire [LISTS-1:0] unlink_pred_aged;
  input wire [LISTS-1:0] unlink_succ_valid;
  input wire [LIST_INDEX_WIDTH-1:0] unlink_succ_index;
  input wire [LISTS-1:0] unlink_succ_chainable;
  input wire [LISTS-1:0] unlink_tail;
  input wire retired_self;  // leaves in the next cycle
  input wire retired_valid;
  input wire [WT_INDEX_WIDTH-1:0] retired_index;
  input wire [LISTS-1:0] retired_head;  // it has no predecessor after this cycle
  output wire live;
  output wire [ID_WIDTH-1:0] id;
  output wire [IOCB_TAG_WIDTH-1:0] tag;
  output wire [LISTS-1:0] pred_valid;
  output wire [LIST_INDEX_WIDTH-1:0] pred_index;
  output wire [LIST_STAMP_WIDTH-1:0] pred_stamp;
  output wire [LISTS-1:0] pred_aged;
  output wire [LISTS-1:0] succ_valid;
  output wire [LIST_INDEX_WIDTH-1:0] succ_index;
  output wire [LISTS-1:0] succ_chainable;
  output wire [LISTS-1:0] tail;
  output reg [LISTS-1:0] write_found_valid;
  output reg [LIST_INDEX_WIDTH-1:0] write_found_index;
  output reg [LIST_STAMP_WIDTH-1:0] write_found_stamp;
  output reg [LISTS-1:0] write_found_aged;
  output wire read_found_wait_valid;
  output wire [WT_INDEX_WIDTH-1:0] read_found_wait_index;
  output wire read_found_line_valid;
  output wire [WT_INDEX_WIDTH-1:0] read_found_line_index;
  output wire read_wait_answer;  // answers the read in the next cycle
  output wire read_wait_answer_leaving;  // and that answer leaves then
  output wire read_line_answer;
  output wire read_line_answer_leaving;
  output wire [LISTS-1:0] head_retiring;  // this row retired and heads the list
  output wire reads_in;  // every read accepted before this write has reached the table
  output wire may_request;
  output wire may_commit;
  output wire chain_valid;
  output wire [WT_INDEX_WIDTH-1:0] chain_index;

  // Stamps are compared modulo their width, which holds while the two are
  // less than half the stamp range apart. A write stamp that is not aged
  // lies within a few ARs of the read frontier, and so does every read.
  function automatic stamp_older;
    input [IOCB_STAMP_WIDTH-1:0] first;
    input [IOCB_STAMP_WIDTH-1:0] second;
    reg [IOCB_STAMP_WIDTH-1:0] distance;
    begin
      distance = second - first;
      stamp_older = (distance != {IOCB_STAMP_WIDTH{1'b0}}) && !distance[IOCB_STAMP_WIDTH-1];
    end
  endfunction

  // A stamp is aged once the read frontier has passed it, and from then on
  // the write is older than every read still to come. The frontier is
  // compared every cycle and moves by one AR at a time, so it cannot pass a
  // stamp unseen however long the write waits.
  function automatic aging;
    input [IOCB_STAMP_WIDTH-1:0] stamp;
    begin
      aging = stamp_older(stamp, read_frontier);
    end
  endfunction

  // STATE
  reg live_reg;
  reg [ID_WIDTH-1:0] id_reg;
  reg [IOCB_TAG_WIDTH-1:0] tag_reg;
  reg ido_reg;
  reg relaxed_reg;
  reg [IOCB_STAMP_WIDTH-1:0] stamp_reg;
  reg aged_reg;
  reg [LISTS-1:0] pred_valid_reg;
  reg [LIST_INDEX_WIDTH-1:0] pred_index_reg;
  reg [LIST_STAMP_WIDTH-1:0] pred_stamp_reg;
  reg [LISTS-1:0] pred_aged_reg;
  reg [LISTS-1:0] succ_valid_reg;
  reg [LIST_INDEX_WIDTH-1:0] succ_index_reg;
  reg [LISTS-1:0] succ_chainable_reg;
  reg [LISTS-1:0] tail_reg;

  reg live_next;
  reg [ID_WIDTH-1:0] id_next;
  reg [IOCB_TAG_WIDTH-1:0] tag_next;
  reg ido_next;
  reg relaxed_next;
  reg [IOCB_STAMP_WIDTH-1:0] stamp_next;
  reg aged_next;
  reg [LISTS-1:0] pred_valid_next;
  reg [LIST_INDEX_WIDTH-1:0] pred_index_next;
  reg [LIST_STAMP_WIDTH-1:0] pred_stamp_next;
  reg [LISTS-1:0] pred_aged_next;
  reg [LISTS-1:0] succ_valid_next;
  reg [LIST_INDEX_WIDTH-1:0] succ_index_next;
  reg [LISTS-1:0] succ_chainable_next;
  reg [LISTS-1:0] tail_next;

  // COMPARE STAGE
  // The keys are compared in every cycle, whether a line is taken or not.
  // The table qualifies the hits in the link stage with the registered take.
  reg [LISTS-1:0] write_hit_reg;
  reg read_tail_wait_reg;
  reg read_bound_wait_reg;
  reg read_tail_line_reg;
  reg read_bound_line_reg;

  reg [LISTS-1:0] write_hit_next;
  wire write_id_match;
  wire write_tag_match;
  wire write_line_match;

  assign write_id_match = id_reg == write_key_id;
  assign write_tag_match = tag_reg == write_key_tag;
  assign write_line_match = entry_line == write_key_line;

  always @* begin
    write_hit_next[LIST_ID] = write_id_match;
    write_hit_next[LIST_TAG] = write_id_match && write_tag_match;
    write_hit_next[LIST_LINE] = write_line_match;
    write_hit_next = write_hit_next & tail_reg & {LISTS{live_reg}};
  end

  // The compare looks for the youngest live write on each list that was
  // accepted before the read. Either the list tail is that write, or this
  // entry is the first younger write and its predecessor is the answer.
  wire [IOCB_STAMP_WIDTH-1:0] id_pred_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] tag_pred_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] line_pred_stamp;
  wire on_read_wait_list;
  wire on_read_line_list;
  wire older_than_read;
  wire wait_tail;
  wire wait_pred_valid;
  wire id_pred_older;
  wire tag_pred_older;
  wire wait_pred_older;
  wire line_pred_older;
  wire read_tail_wait;
  wire read_bound_wait;
  wire read_tail_line;
  wire read_bound_line;

  assign id_pred_stamp = pred_stamp_reg[LIST_ID*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
  assign tag_pred_stamp = pred_stamp_reg[LIST_TAG*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
  assign line_pred_stamp = pred_stamp_reg[LIST_LINE*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
  assign on_read_wait_list = live_reg && id_reg == read_key_id &&
      (!read_key_ido || tag_reg == read_key_tag);
  assign on_read_line_list = live_reg && entry_line == read_key_line;
  assign older_than_read = aged_reg || stamp_older(stamp_reg, read_key_stamp);
  assign wait_tail = read_key_ido ? tail_reg[LIST_TAG] : tail_reg[LIST_ID];
  assign wait_pred_valid = read_key_ido ? pred_valid_reg[LIST_TAG] : pred_valid_reg[LIST_ID];
  assign id_pred_older = pred_aged_reg[LIST_ID] || stamp_older(id_pred_stamp, read_key_stamp);
  assign tag_pred_older = pred_aged_reg[LIST_TAG] || stamp_older(tag_pred_stamp, read_key_stamp);
  assign wait_pred_older = read_key_ido ? tag_pred_older : id_pred_older;
  assign line_pred_older = pred_aged_reg[LIST_LINE] || stamp_older(line_pred_stamp, read_key_stamp);

  assign read_tail_wait = on_read_wait_list && wait_tail && older_than_read;
  assign read_bound_wait = on_read_wait_list && !older_than_read && wait_pred_valid &&
      wait_pred_older;
  assign read_tail_line = on_read_line_list && tail_reg[LIST_LINE] && older_than_read;
  assign read_bound_line = on_read_line_list && !older_than_read && pred_valid_reg[LIST_LINE] &&
      line_pred_older;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_hit_reg <= {LISTS{1'b0}};
      read_tail_wait_reg <= 1'b0;
      read_bound_wait_reg <= 1'b0;
      read_tail_line_reg <= 1'b0;
      read_bound_line_reg <= 1'b0;
    end else begin
      write_hit_reg <= write_hit_next;
      read_tail_wait_reg <= read_tail_wait;
      read_bound_wait_reg <= read_bound_wait;
      read_tail_line_reg <= read_tail_line;
      read_bound_line_reg <= read_bound_line;
    end
  end

  // LINK STAGE ANSWERS
  // An entry hit in the compare that was unlinked since answers with its own
  // predecessor, which is where its successor would now point.
  reg [LISTS-1:0] forward_valid;
  reg [LIST_INDEX_WIDTH-1:0] forward_index;
  reg [LIST_STAMP_WIDTH-1:0] forward_stamp;
  reg [LISTS-1:0] forward_aged;
  integer forward_list;

  always @* begin
    for (forward_list = 0; forward_list < LISTS; forward_list = forward_list + 1) begin
      forward_valid[forward_list] = live_reg || pred_valid_reg[forward_list];
      forward_index[forward_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
          live_reg ? own_index : pred_index_reg[forward_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
      forward_stamp[forward_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
          live_reg ? stamp_reg : pred_stamp_reg[forward_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
      forward_aged[forward_list] = live_reg ? aged_reg : pred_aged_reg[forward_list];

      write_found_valid[forward_list] = write_hit_reg[forward_list] && forward_valid[forward_list];
      write_found_index[forward_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
          {WT_INDEX_WIDTH{write_hit_reg[forward_list]}} &
          forward_index[forward_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
      write_found_stamp[forward_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
          {IOCB_STAMP_WIDTH{write_hit_reg[forward_list]}} &
          forward_stamp[forward_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
      write_found_aged[forward_list] = write_hit_reg[forward_list] && forward_aged[forward_list];
    end
  end

  wire forward_wait_valid;
  wire [WT_INDEX_WIDTH-1:0] forward_wait_index;
  wire found_pred_valid;
  wire [WT_INDEX_WIDTH-1:0] pred_wait_index;
  wire [WT_INDEX_WIDTH-1:0] forward_line_index;
  wire [WT_INDEX_WIDTH-1:0] pred_line_index;

  assign forward_wait_valid = read_found_ido ? forward_valid[LIST_TAG] : forward_valid[LIST_ID];
  assign forward_wait_index = read_found_ido ?
      forward_index[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
      forward_index[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign found_pred_valid = read_found_ido ? pred_valid_reg[LIST_TAG] : pred_valid_reg[LIST_ID];
  assign pred_wait_index = read_found_ido ?
      pred_index_reg[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
      pred_index_reg[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign forward_line_index = forward_index[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign pred_line_index = pred_index_reg[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];

  assign read_found_wait_valid = (read_tail_wait_reg && forward_wait_valid) ||
      (read_bound_wait_reg && found_pred_valid);
  assign read_found_wait_index = ({WT_INDEX_WIDTH{read_tail_wait_reg}} & forward_wait_index) |
      ({WT_INDEX_WIDTH{read_bound_wait_reg}} & pred_wait_index);
  assign read_found_line_valid = (read_tail_line_reg && forward_valid[LIST_LINE]) ||
      (read_bound_line_reg && pred_valid_reg[LIST_LINE]);
  assign read_found_line_index = ({WT_INDEX_WIDTH{read_tail_line_reg}} & forward_line_index) |
      ({WT_INDEX_WIDTH{read_bound_line_reg}} & pred_line_index);

  // NEXT STATE
  // A retired write leaves two cycles after wt_retire.
  wire is_new;
  reg [LISTS-1:0] pred_leaving;
  reg [LISTS-1:0] succ_leaving;
  reg [LISTS-1:0] pred_aged_now;
  integer list;
  integer leave_list;

  assign is_new = link_valid && link_select;

  always @* begin
    for (leave_list = 0; leave_list < LISTS; leave_list = leave_list + 1) begin
      pred_leaving[leave_list] = live_reg && unlink_valid && pred_valid_reg[leave_list] &&
          pred_index_reg[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == unlink_index;
      succ_leaving[leave_list] = live_reg && unlink_valid && succ_valid_reg[leave_list] &&
          succ_index_reg[leave_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == unlink_index;
      pred_aged_now[leave_list] = pred_aged_reg[leave_list] ||
          aging(pred_stamp_reg[leave_list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]);
    end
  end

  // READ ANSWER OF L
  // The row's answer in the link stage follows from its next state, which
  // only a leaving write changes for a live row, so the table can reduce and
  // register the valid bits already in T.
  reg [LISTS-1:0] pred_valid_after;
  reg [LIST_INDEX_WIDTH-1:0] pred_index_after;
  integer after_list;

  always @* begin
    for (after_list = 0; after_list < LISTS; after_list = after_list + 1) begin
      pred_valid_after[after_list] = pred_leaving[after_list] ? unlink_pred_valid[after_list] :
          pred_valid_reg[after_list];
      pred_index_after[after_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] = pred_leaving[after_list] ?
          unlink_pred_index[after_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          pred_index_reg[after_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end
  end

  assign head_retiring = {LISTS{retired_self}} & ~pred_valid_after;

  wire wait_after_valid;
  wire [WT_INDEX_WIDTH-1:0] wait_after_index;
  wire [WT_INDEX_WIDTH-1:0] line_after_index;
  wire wait_self;
  wire line_self;

  assign wait_after_valid = read_key_ido ? pred_valid_after[LIST_TAG] : pred_valid_after[LIST_ID];
  assign wait_after_index = read_key_ido ?
      pred_index_after[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
      pred_index_after[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign line_after_index = pred_index_after[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
  assign wait_self = read_tail_wait && !unlink_self;
  assign line_self = read_tail_line && !unlink_self;

  assign read_wait_answer = wait_self ||
      ((read_tail_wait || read_bound_wait) && wait_after_valid);
  assign read_wait_answer_leaving = wait_self ? retired_self :
      (read_tail_wait || read_bound_wait) && wait_after_valid && retired_valid &&
      wait_after_index == retired_index;
  assign read_line_answer = line_self ||
      ((read_tail_line || read_bound_line) && pred_valid_after[LIST_LINE]);
  assign read_line_answer_leaving = line_self ? retired_self :
      (read_tail_line || read_bound_line) && pred_valid_after[LIST_LINE] && retired_valid &&
      line_after_index == retired_index;

  always @* begin
    live_next = live_reg;
    id_next = id_reg;
    tag_next = tag_reg;
    ido_next = ido_reg;
    relaxed_next = relaxed_reg;
    stamp_next = stamp_reg;
    aged_next = aged_reg || aging(stamp_reg);
    pred_valid_next = pred_valid_reg;
    pred_index_next = pred_index_reg;
    pred_stamp_next = pred_stamp_reg;
    pred_aged_next = pred_aged_now;
    succ_valid_next = succ_valid_reg;
    succ_index_next = succ_index_reg;
    succ_chainable_next = succ_chainable_reg;
    tail_next = tail_reg;

    for (list = 0; list < LISTS; list = list + 1) begin
      // predecessor leaves
      if (pred_leaving[list]) begin
        pred_valid_next[list] = unlink_pred_valid[list];
        pred_index_next[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
            unlink_pred_index[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        pred_stamp_next[list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] =
            unlink_pred_stamp[list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH];
        pred_aged_next[list] = unlink_pred_aged[list];
      end

      // A new write behind this one wins over a successor leaving in the same
      // cycle, because the link has already stepped past the leaving write.
      if (link_behind[list]) begin
        succ_valid_next[list] = 1'b1;
        succ_index_next[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] = link_index;
        succ_chainable_next[list] = link_chainable[list];
        tail_next[list] = 1'b0;
      end else if (succ_leaving[list]) begin
        succ_valid_next[list] = unlink_succ_valid[list];
        succ_index_next[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] =
            unlink_succ_index[list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
        succ_chainable_next[list] = unlink_succ_chainable[list];
        tail_next[list] = tail_reg[list] || unlink_tail[list];
      end
    end

    // leaving
    if (unlink_self) begin
      live_next = 1'b0;
      succ_valid_next = {LISTS{1'b0}};
      tail_next = {LISTS{1'b0}};
    end

    // new write
    if (is_new) begin
      live_next = 1'b1;
      id_next = link_id;
      tag_next = link_tag;
      ido_next = link_ido;
      relaxed_next = link_relaxed;
      stamp_next = link_stamp;
      aged_next = aging(link_stamp);
      pred_valid_next = link_pred_valid;
      pred_index_next = link_pred_index;
      pred_stamp_next = link_pred_stamp;
      for (list = 0; list < LISTS; list = list + 1) begin
        pred_aged_next[list] = link_pred_aged[list] ||
            aging(link_pred_stamp[list*IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH]);
      end
      succ_valid_next = {LISTS{1'b0}};
      succ_chainable_next = {LISTS{1'b0}};
      tail_next = {LISTS{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
      id_reg <= {ID_WIDTH{1'b0}};
      tag_reg <= {IOCB_TAG_WIDTH{1'b0}};
      ido_reg <= 1'b0;
      relaxed_reg <= 1'b0;
      aged_reg <= 1'b0;
      pred_valid_reg <= {LISTS{1'b0}};
      pred_aged_reg <= {LISTS{1'b0}};
      succ_valid_reg <= {LISTS{1'b0}};
      succ_chainable_reg <= {LISTS{1'b0}};
      tail_reg <= {LISTS{1'b0}};
    end else begin
      live_reg <= live_next;
      id_reg <= id_next;
      tag_reg <= tag_next;
      ido_reg <= ido_next;
      relaxed_reg <= relaxed_next;
      aged_reg <= aged_next;
      pred_valid_reg <= pred_valid_next;
      pred_aged_reg <= pred_aged_next;
      succ_valid_reg <= succ_valid_next;
      succ_chainable_reg <= succ_chainable_next;
      tail_reg <= tail_next;
    end
  end

  // Indices and stamps are only read under their valid bits.
  always @(posedge clk) begin
    stamp_reg <= stamp_next;
    pred_index_reg <= pred_index_next;
    pred_stamp_reg <= pred_stamp_next;
    succ_index_reg <= succ_index_next;
  end

  // ELIGIBILITY
  // Loaded from the next state, so the outputs leave registers. A retired
  // row clears its own outputs already in its leave cycle, because the write
  // tracker may allocate it again in that cycle. Its neighbours show the
  // retire one cycle after it has left. A write that waits on a list and is
  // not relaxed keeps its chain successor there whatever its predecessors,
  // because it only commits once every older write of that list has.
  //
  // A predecessor that retired in the previous cycle and heads its list is
  // taken as gone already, so a retire shows on its successor two cycles
  // later as it does for a link, although the row leaves one cycle later.
  reg may_request_reg;
  reg may_commit_reg;
  reg chain_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] chain_index_reg;
  reg [LISTS-1:0] head_gone;
  reg [LISTS-1:0] waits_next;
  wire id_chain_next;
  wire tag_chain_next;
  integer head_list;

  always @* begin
    for (head_list = 0; head_list < LISTS; head_list = head_list + 1) begin
      head_gone[head_list] = retired_valid && retired_head[head_list] &&
          pred_valid_next[head_list] &&
          pred_index_next[head_list*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] == retired_index;
    end
    waits_next = pred_valid_next & ~head_gone;
  end

  assign id_chain_next = live_next && succ_valid_next[LIST_ID] && succ_chainable_next[LIST_ID] &&
      (!waits_next[LIST_ID] || (!ido_next && !relaxed_next));
  assign tag_chain_next = live_next && succ_valid_next[LIST_TAG] &&
      succ_chainable_next[LIST_TAG] &&
      (!waits_next[LIST_TAG] || (ido_next && !relaxed_next));

  always @(posedge clk) begin
    if (!rst_n) begin
      may_request_reg <= 1'b0;
      may_commit_reg <= 1'b0;
      chain_valid_reg <= 1'b0;
      chain_index_reg <= {WT_INDEX_WIDTH{1'b0}};
    end else begin
      may_request_reg <= live_next && !retired_self && !waits_next[LIST_LINE] &&
          !barrier_blocked;
      may_commit_reg <= live_next && !retired_self && !barrier_blocked &&
          (relaxed_next || !(ido_next ? waits_next[LIST_TAG] : waits_next[LIST_ID]));
      chain_valid_reg <= (id_chain_next || tag_chain_next) && !retired_self;
      chain_index_reg <= id_chain_next ? succ_index_next[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          tag_chain_next ? succ_index_next[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          {WT_INDEX_WIDTH{1'b0}};
    end
  end

  assign may_request = may_request_reg;
  assign may_commit = may_commit_reg;
  assign chain_valid = chain_valid_reg;
  assign chain_index = chain_index_reg;

  // OUTPUTS
  assign live = live_reg;
  assign reads_in = aged_reg;
  assign id = id_reg;
  assign tag = tag_reg;
  assign pred_valid = pred_valid_reg;
  assign pred_index = pred_index_reg;
  assign pred_stamp = pred_stamp_reg;
  assign pred_aged = pred_aged_now;
  assign succ_valid = succ_valid_reg;
  assign succ_index = succ_index_reg;
  assign succ_chainable = succ_chainable_reg;
  assign tail = tail_reg;

endmodule
