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
    s_wline_rtype,
    s_wline_line,
    s_wline_stamp,
    s_wline_index,
    s_rline_valid,
    s_rline_ready,
    s_rline_id,
    s_rline_tag,
    s_rline_ido,
    s_rline_rtype,
    s_rline_line,
    s_rline_stamp,
    s_read_frontier,
    wkey_id,
    wkey_tag,
    wkey_line,
    wkey_opcode,
    wkey_rtype,
    rkey_id,
    rkey_tag,
    rkey_ido,
    rkey_line,
    rkey_stamp,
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
    link_write_index_reg,
    atomic_in_link,
    read_link_valid,
    unlink_valid,
    unlink_group_valid,
    leave_valid,
    leave_group_valid,
    read_leave_valid,
    leave_onehot,
    read_link_ido,
    read_ido_copies,
    rt_alloc_may_issue,
    rt_alloc_order_point,
    stepped_may_issue,
    stepped_order_point
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam LISTS = 3;
  localparam GROUP_ROWS = 16;
  localparam WRITE_GROUPS = (WRITE_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;
  localparam READ_GROUPS = (READ_TRACKERS + GROUP_ROWS - 1) / GROUP_ROWS;

  input logic clk;
  input logic rst_n;
  input logic s_wline_valid;
  input logic s_wline_ready;
  input logic [ID_WIDTH-1:0] s_wline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_wline_tag;
  input logic [IOCB_OPCODE_WIDTH-1:0] s_wline_opcode;
  input logic [IOCB_RTYPE_WIDTH-1:0] s_wline_rtype;
  input logic [LINE_ADDR_WIDTH-1:0] s_wline_line;
  input logic [IOCB_STAMP_WIDTH-1:0] s_wline_stamp;
  input logic [INDEX_WIDTH-1:0] s_wline_index;
  input logic s_rline_valid;
  input logic s_rline_ready;
  input logic [ID_WIDTH-1:0] s_rline_id;
  input logic [IOCB_TAG_WIDTH-1:0] s_rline_tag;
  input logic s_rline_ido;
  input logic [IOCB_RTYPE_WIDTH-1:0] s_rline_rtype;
  input logic [LINE_ADDR_WIDTH-1:0] s_rline_line;
  input logic [IOCB_STAMP_WIDTH-1:0] s_rline_stamp;
  input logic [IOCB_STAMP_WIDTH-1:0] s_read_frontier;
  input logic [ID_WIDTH-1:0] wkey_id;  // copy of the first row group
  input logic [IOCB_TAG_WIDTH-1:0] wkey_tag;
  input logic [LINE_ADDR_WIDTH-1:0] wkey_line;
  input logic [IOCB_OPCODE_WIDTH-1:0] wkey_opcode;
  input logic [IOCB_RTYPE_WIDTH-1:0] wkey_rtype;
  input logic [ID_WIDTH-1:0] rkey_id;
  input logic [IOCB_TAG_WIDTH-1:0] rkey_tag;
  input logic rkey_ido;
  input logic [LINE_ADDR_WIDTH-1:0] rkey_line;
  input logic [IOCB_STAMP_WIDTH-1:0] rkey_stamp;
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
  input logic atomic_in_link;
  input logic read_link_valid;
  input logic unlink_valid;
  input logic [WRITE_GROUPS-1:0] unlink_group_valid;
  input logic leave_valid;
  input logic [WRITE_GROUPS:0] leave_group_valid;
  input logic [READ_GROUPS-1:0] read_leave_valid;
  input logic [WRITE_TRACKERS-1:0] leave_onehot;
  input logic read_link_ido;
  input logic [WRITE_GROUPS-1:0] read_ido_copies;
  input logic rt_alloc_may_issue;
  input logic rt_alloc_order_point;
  input logic stepped_may_issue;  // from the reduced and stepped answers
  input logic stepped_order_point;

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

  // KEY COPIES
  // The rows compare the copies, so they must hold the offered lines.
  wkey_follows_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wline_valid |-> wkey_id == s_wline_id && wkey_tag == s_wline_tag &&
      wkey_line == s_wline_line && wkey_opcode == s_wline_opcode && wkey_rtype == s_wline_rtype)
  else $error("%m: write key copy differs from the offered line");

  rkey_follows_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rline_valid |-> rkey_id == s_rline_id && rkey_tag == s_rline_tag &&
      rkey_ido == s_rline_ido && rkey_line == s_rline_line && rkey_stamp == s_rline_stamp)
  else $error("%m: read key copy differs from the offered line");

  // The device hold looks only at the read link stage, which is enough while
  // the front end never offers an older device read with a device write.
  logic [IOCB_STAMP_WIDTH-1:0] read_lead;

  assign read_lead = s_wline_stamp - s_rline_stamp;

  device_pair_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_wline_valid && s_wline_rtype == IOCB_RTYPE_DEVICE && s_wline_opcode != IOCB_AXOP_BARRIER &&
        s_rline_valid && s_rline_rtype == IOCB_RTYPE_DEVICE && !read_lead[IOCB_STAMP_WIDTH-1]))
  else $error("%m: device write offered with an older device read");

  // An atomic takes the read free-list head in the link stage, so that head
  // must still be there and a read in the link stage must not take it.
  atomic_has_read_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_in_link |-> rt_free_valid && rt_alloc_valid && rt_alloc_index == rt_free_index)
  else $error("%m: atomic in the link stage without its read tracker");

  atomic_head_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wline_valid && s_wline_ready && s_wline_opcode inside
      {IOCB_AXOP_ATOMIC_ADD, IOCB_AXOP_ATOMIC_SWAP, IOCB_AXOP_ATOMIC_CAS} |=>
      atomic_in_link && rt_free_index == $past(rt_free_index))
  else $error("%m: read free-list head changed under an atomic");

  read_held_by_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_link_valid && atomic_in_link |-> !s_rline_ready)
  else $error("%m: read line taken while the read link stage waits for an atomic");

  // TRACKER INPUTS
  retire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_retire_valid |-> entry_live[wt_retire_index])
  else $error("%m: retire of write tracker %0d, which is not linked", wt_retire_index);

  // A row leaving in this cycle may be offered, because it is linked again
  // only in the link stage of the next cycle.
  free_head_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_free_valid |-> !(entry_live[wt_free_index] && !leave_onehot[wt_free_index]) &&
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

  // REGISTER COPIES
  unlink_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_group_valid == {WRITE_GROUPS{unlink_valid}})
  else $error("%m: a group copy of the pending unlink differs from the unlink register");

  leave_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_group_valid == {(WRITE_GROUPS + 1) {leave_valid}} &&
      read_leave_valid == {READ_GROUPS{leave_valid}} &&
      leave_valid == (leave_onehot != '0) && $onehot0(leave_onehot))
  else $error("%m: a copy of the leaving write differs from the others");

  read_ido_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_link_valid |-> read_ido_copies == {WRITE_GROUPS{read_link_ido}})
  else $error("%m: a group copy of the read link ordering bit differs");

  leave_after_unlink :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlink_valid |=> leave_valid)
  else $error("%m: a retired write did not leave in the next cycle");

  // The allocation bits come from registered answer bits, and must agree
  // with the reduced answers stepped past the leaving write.
  alloc_bits_from_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_alloc_valid |-> rt_alloc_may_issue == stepped_may_issue &&
      rt_alloc_order_point == stepped_order_point)
  else $error("%m: allocation bits may_issue %b order_point %b, stepped answers give %b %b",
              rt_alloc_may_issue, rt_alloc_order_point, stepped_may_issue, stepped_order_point);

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
    .s_wline_rtype(s_wline_rtype),
    .s_wline_line(s_wline_line),
    .s_wline_stamp(s_wline_stamp),
    .s_wline_index(s_wline_index),
    .s_rline_valid(s_rline_valid),
    .s_rline_ready(s_rline_ready),
    .s_rline_id(s_rline_id),
    .s_rline_tag(s_rline_tag),
    .s_rline_ido(s_rline_ido),
    .s_rline_rtype(s_rline_rtype),
    .s_rline_line(s_rline_line),
    .s_rline_stamp(s_rline_stamp),
    .s_read_frontier(s_read_frontier),
    .wkey_id(wkey_id_reg[ID_WIDTH-1:0]),
    .wkey_tag(wkey_tag_reg[IOCB_TAG_WIDTH-1:0]),
    .wkey_line(wkey_line_reg[ADDR_WIDTH-IOCB_LINE_OFFSET-1:0]),
    .wkey_opcode(wkey_opcode_reg),
    .wkey_rtype(wkey_rtype_reg),
    .rkey_id(rkey_id_reg[ID_WIDTH-1:0]),
    .rkey_tag(rkey_tag_reg[IOCB_TAG_WIDTH-1:0]),
    .rkey_ido(rkey_ido_reg[0]),
    .rkey_line(rkey_line_reg[ADDR_WIDTH-IOCB_LINE_OFFSET-1:0]),
    .rkey_stamp(rkey_stamp_reg[IOCB_STAMP_WIDTH-1:0]),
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
    .link_write_index_reg(link_write_index_reg),
    .atomic_in_link(atomic_in_link),
    .read_link_valid(read_link_valid),
    .unlink_valid(unlink_valid_reg),
    .unlink_group_valid(unlink_group_valid_reg),
    .leave_valid(link_leave_valid),
    .leave_group_valid(leave_valid_reg),
    .read_leave_valid(u_reads.leave_valid_reg),
    .leave_onehot(leave_onehot_reg),
    .read_link_ido(u_reads.read_link_ido_reg),
    .read_ido_copies(read_link_ido_reg),
    .rt_alloc_may_issue(rt_alloc_may_issue),
    .rt_alloc_order_point(rt_alloc_order_point),
    .stepped_may_issue(atomic_in_link || !u_reads.stepped_line_valid),
    .stepped_order_point(atomic_in_link || u_reads.read_link_relaxed_reg ||
                         !u_reads.stepped_wait_valid)
);
