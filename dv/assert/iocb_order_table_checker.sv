module iocb_order_table_checker #(
    parameter ADDR_WIDTH = 48,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    s_wline_valid,
    s_wline_ready,
    s_wline_id,
    s_wline_tag,
    s_wline_opcode,
    s_wline_line,
    s_wline_stamp,
    s_wline_index,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_line,
    s_rline_stamp,
    s_read_frontier,
    wt_free_valid,
    wt_free_index,
    wt_alloc_valid,
    wt_alloc_index,
    rt_free_valid,
    rt_free_index,
    rt_alloc_valid,
    rt_alloc_index,
    bar_alloc_valid,
    wt_retire_valid,
    wt_retire_index,
    wt_may_request,
    wt_may_commit,
    wt_chain_valid,
    wt_chain_index_flat,
    entry_live,
    entry_pred_valid,
    entry_pred_index,
    entry_succ_valid,
    entry_succ_index,
    entry_tail,
    link_write_live,
    link_write_index_reg
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam LISTS = 3;

  input logic clk;
  input logic rst_n;
  input logic s_wline_valid;
  input logic s_wline_ready;
  input logic [ID_WIDTH-1:0] s_wline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input logic [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  input logic [LINE_ADDR_WIDTH-1:0] s_wline_line;
  input logic [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input logic [INDEX_WIDTH-1:0] s_wline_index;
  input logic s_rline_valid;
  input logic s_rline_ready;
  input logic [ID_WIDTH-1:0] s_rline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input logic [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input logic [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input logic [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  input logic wt_free_valid;
  input logic [INDEX_WIDTH-1:0] wt_free_index;
  input logic wt_alloc_valid;
  input logic [INDEX_WIDTH-1:0] wt_alloc_index;
  input logic rt_free_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_free_index;
  input logic rt_alloc_valid;
  input logic [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input logic bar_alloc_valid;
  input logic wt_retire_valid;
  input logic [INDEX_WIDTH-1:0] wt_retire_index;
  input logic [WRITE_TRACKERS-1:0] wt_may_request;
  input logic [WRITE_TRACKERS-1:0] wt_may_commit;
  input logic [WRITE_TRACKERS-1:0] wt_chain_valid;
  input logic [WRITE_TRACKERS*INDEX_WIDTH-1:0] wt_chain_index_flat;
  input logic [WRITE_TRACKERS-1:0] entry_live;
  input logic [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  input logic [WRITE_TRACKERS*LISTS*INDEX_WIDTH-1:0] entry_pred_index;
  input logic [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  input logic [WRITE_TRACKERS*LISTS*INDEX_WIDTH-1:0] entry_succ_index;
  input logic [WRITE_TRACKERS*LISTS-1:0] entry_tail;
  input logic link_write_live;
  input logic [INDEX_WIDTH-1:0] link_write_index_reg;

  // INPUT HANDSHAKES
  // A stalled write line may have its stamp raised to the read floor.
  wline_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wline_valid && !s_wline_ready |=> s_wline_valid &&
      $stable({s_wline_id, s_wline_tag, s_wline_opcode, s_wline_line}) &&
      ($stable(s_wline_stamp) || s_wline_stamp == $past(s_read_frontier) - 1'b1))
  else $error("%m: write line dropped or changed while stalled");

  rline_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rline_valid && !s_rline_ready |=> s_rline_valid &&
      $stable({s_rline_id, s_rline_tag, s_rline_line, s_rline_stamp}))
  else $error("%m: read line dropped or changed while stalled");

  // Stamps are compared modulo their width, so every read must arrive at or
  // just above the frontier.
  logic [IOCB_STAMP_WIDTH-1:0] read_ahead;

  assign read_ahead = s_rline_stamp - s_read_frontier;

  read_at_frontier :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rline_valid |-> !read_ahead[IOCB_STAMP_WIDTH-1])
  else $error("%m: read line with stamp %0d below the frontier %0d", s_rline_stamp, s_read_frontier);

  // TRACKER INPUTS
  retire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_retire_valid |-> entry_live[wt_retire_index])
  else $error("%m: retire of write tracker %0d, which is not linked", wt_retire_index);

  free_head_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_free_valid |-> !entry_live[wt_free_index] &&
      !(link_write_live && link_write_index_reg == wt_free_index))
  else $error("%m: write tracker %0d offered while in use", wt_free_index);

  free_after_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_retire_valid |=> !(wt_free_valid && wt_free_index == $past(wt_retire_index)))
  else $error("%m: write tracker %0d offered in the cycle after its retire", $past(wt_retire_index));

  // ALLOCATION
  write_alloc_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_alloc_valid |-> wt_free_valid && wt_alloc_index == wt_free_index &&
      s_wline_index == wt_free_index)
  else $error("%m: write allocation of %0d with free head %0d", wt_alloc_index, wt_free_index);

  read_alloc_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_alloc_valid |-> rt_free_valid && rt_alloc_index == rt_free_index)
  else $error("%m: read allocation of %0d with free head %0d", rt_alloc_index, rt_free_index);

  write_apart_from_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) !(wt_alloc_valid && bar_alloc_valid))
  else $error("%m: write allocated in the cycle of a barrier allocation");

  barrier_without_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_alloc_valid |-> s_wline_opcode != IOCB_AXOP_BARRIER)
  else $error("%m: barrier took a write tracker");

  // ELIGIBILITY
  eligible_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((wt_may_request | wt_may_commit | wt_chain_valid) & ~entry_live) == '0)
  else $error("%m: eligibility on an unlinked write tracker");

  // LIST SHAPE
  genvar entry;
  genvar list;

  generate
    for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin : g_entry
      logic [INDEX_WIDTH-1:0] chain_target;

      assign chain_target = wt_chain_index_flat[entry*INDEX_WIDTH+:INDEX_WIDTH];

      chain_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          wt_chain_valid[entry] |-> entry_live[chain_target] && chain_target != entry)
      else $error("%m: chain from %0d names %0d", entry, chain_target);

      for (list = 0; list < LISTS; list = list + 1) begin : g_list
        localparam SLOT = entry * LISTS + list;
        logic [INDEX_WIDTH-1:0] pred;
        logic [INDEX_WIDTH-1:0] succ;

        assign pred = entry_pred_index[SLOT*INDEX_WIDTH+:INDEX_WIDTH];
        assign succ = entry_succ_index[SLOT*INDEX_WIDTH+:INDEX_WIDTH];

        pred_links_back :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_live[entry] && entry_pred_valid[SLOT] |->
            entry_live[pred] && entry_succ_valid[pred*LISTS+list] &&
            entry_succ_index[(pred*LISTS+list)*INDEX_WIDTH+:INDEX_WIDTH] == entry)
        else $error("%m: write %0d list %0d predecessor %0d does not point back", entry, list, pred);

        succ_links_back :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_live[entry] && entry_succ_valid[SLOT] |->
            entry_live[succ] && entry_pred_valid[succ*LISTS+list] &&
            entry_pred_index[(succ*LISTS+list)*INDEX_WIDTH+:INDEX_WIDTH] == entry)
        else $error("%m: write %0d list %0d successor %0d does not point back", entry, list, succ);

        tail_without_successor :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_live[entry] |-> entry_tail[SLOT] == !entry_succ_valid[SLOT])
        else $error("%m: write %0d list %0d tail bit disagrees with its successor", entry, list);
      end
    end
  endgenerate

endmodule

bind iocb_order_table iocb_order_table_checker #(
    .ADDR_WIDTH(ADDR_WIDTH),
    .ID_WIDTH(ID_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS)
) u_order_table_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_wline_valid(s_wline_valid),
    .s_wline_ready(s_wline_ready),
    .s_wline_id(s_wline_id),
    .s_wline_tag(s_wline_tag),
    .s_wline_opcode(s_wline_opcode),
    .s_wline_line(s_wline_line),
    .s_wline_stamp(s_wline_stamp),
    .s_wline_index(s_wline_index),
    .s_rline_valid(s_rline_valid),
    .s_rline_ready(s_rline_ready),
    .s_rline_id(s_rline_id),
    .s_rline_tag(s_rline_tag),
    .s_rline_line(s_rline_line),
    .s_rline_stamp(s_rline_stamp),
    .s_read_frontier(s_read_frontier),
    .wt_free_valid(wt_free_valid),
    .wt_free_index(wt_free_index),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_index(wt_alloc_index),
    .rt_free_valid(rt_free_valid),
    .rt_free_index(rt_free_index),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_index(rt_alloc_index),
    .bar_alloc_valid(bar_alloc_valid),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .wt_may_request(wt_may_request),
    .wt_may_commit(wt_may_commit),
    .wt_chain_valid(wt_chain_valid),
    .wt_chain_index_flat(wt_chain_index_flat),
    .entry_live(entry_live),
    .entry_pred_valid(entry_pred_valid),
    .entry_pred_index(entry_pred_index),
    .entry_succ_valid(entry_succ_valid),
    .entry_succ_index(entry_succ_index),
    .entry_tail(entry_tail),
    .link_write_live(link_write_live),
    .link_write_index_reg(link_write_index_reg)
);
