module iocb_atomic_checker #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic atomic_done_valid,
    input logic atomic_done_ready,
    input logic [$clog2(WRITE_TRACKERS)-1:0] atomic_done_index,
    input logic [1:0] atomic_done_resp,
    input logic wt_retire_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] wt_retire_index,
    input logic wt_commit_valid,
    input logic [WRITE_TRACKERS-1:0] wt_busy,
    input logic atomic_sent_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] wb_rt_index,
    input logic atomic_bsent_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] atomic_bsent_index,
    input logic m_fab_dat_valid,
    input logic [3:0] m_fab_dat_opcode,
    input logic [8:0] m_fab_dat_txn,
    input logic m_fab_dat_comp,
    input logic [3:0] m_fab_dat_atomic
);

  `include "iocb_defs.vh"

  // RESULT HANDSHAKE
  result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_done_valid && !atomic_done_ready |=>
      atomic_done_valid && $stable(atomic_done_index) && $stable(atomic_done_resp))
  else $error("%m: atomic result dropped or changed while stalled");

  result_of_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_done_valid |-> wt_busy[atomic_done_index])
  else $error("%m: atomic result for idle write tracker %0d", atomic_done_index);

  // A result takes the retire port in the next cycle, when no commit uses it.
  result_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_done_valid && atomic_done_ready |=>
      wt_retire_valid && !wt_commit_valid && wt_retire_index == $past(atomic_done_index))
  else $error("%m: atomic result without its retire");

  // ATOMIC MESSAGE
  message_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fab_dat_valid && m_fab_dat_opcode == IOCB_DAT_ATOMIC |->
      m_fab_dat_txn[IOCB_TXN_READ_BIT] && !m_fab_dat_comp &&
      m_fab_dat_atomic inside {IOCB_AXOP_ATOMIC_ADD, IOCB_AXOP_ATOMIC_SWAP, IOCB_AXOP_ATOMIC_CAS})
  else $error("%m: ATOMIC message with txn %h, comp %0d, opcode %0d", m_fab_dat_txn, m_fab_dat_comp,
              m_fab_dat_atomic);

  write_back_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_fab_dat_valid && m_fab_dat_opcode != IOCB_DAT_ATOMIC |-> m_fab_dat_atomic == 4'h0)
  else $error("%m: write-back with atomic opcode %0d", m_fab_dat_atomic);

  sent_then_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_sent_valid |=> m_fab_dat_valid && m_fab_dat_opcode == IOCB_DAT_ATOMIC &&
      m_fab_dat_txn[$clog2(READ_TRACKERS)-1:0] == $past(wb_rt_index))
  else $error("%m: ATOMIC message for read tracker %0d did not leave", $past(wb_rt_index));

  // B BEFORE R
  // Every tracked atomic sees its B handshake exactly once, after its message.
  logic [READ_TRACKERS-1:0] sent_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_reg <= '0;
    end else begin
      if (atomic_sent_valid) sent_reg[wb_rt_index] <= 1'b1;
      if (atomic_bsent_valid) sent_reg[atomic_bsent_index] <= 1'b0;
    end
  end

  bsent_after_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_bsent_valid |-> sent_reg[atomic_bsent_index])
  else $error("%m: B of the atomic on read tracker %0d before its message", atomic_bsent_index);

endmodule

module iocb_atomic_alloc_checker (
    input logic clk,
    input logic rst_n,
    input logic read_link_leave,
    input logic atomic_alloc
);

  // An atomic and a read never take the read free list in one cycle.
  single_read_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_link_leave && atomic_alloc))
  else $error("%m: an atomic and a read allocated read trackers in one cycle");

endmodule

module iocb_atomic_front_checker #(
    parameter ID_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic m_wline_valid,
    input logic m_wline_ready,
    input logic [3:0] m_wline_opcode,
    input logic ar_partial,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic m_bsent_valid
);

  `include "iocb_defs.vh"

  // No atomic is allocated while a read burst has lines on both sides of
  // its allocation.
  between_read_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wline_valid && m_wline_ready &&
      m_wline_opcode inside {IOCB_AXOP_ATOMIC_ADD, IOCB_AXOP_ATOMIC_SWAP, IOCB_AXOP_ATOMIC_CAS} |->
      !ar_partial)
  else $error("%m: atomic allocated inside a read burst");

  bsent_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) m_bsent_valid |-> s_axi_bvalid && s_axi_bready)
  else $error("%m: atomic B release without a B handshake");

endmodule

bind iocb_top iocb_atomic_checker #(
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .READ_TRACKERS(READ_TRACKERS)
) u_atomic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .atomic_done_valid(atomic_done_valid),
    .atomic_done_ready(atomic_done_ready),
    .atomic_done_index(atomic_done_index),
    .atomic_done_resp(atomic_done_resp),
    .wt_retire_valid(wt_retire_valid),
    .wt_retire_index(wt_retire_index),
    .wt_commit_valid(wt_commit_valid),
    .wt_busy(wt_busy),
    .atomic_sent_valid(atomic_sent_valid),
    .wb_rt_index(wb_rt_index),
    .atomic_bsent_valid(atomic_bsent_valid),
    .atomic_bsent_index(atomic_bsent_index),
    .m_fab_dat_valid(m_fab_dat_valid),
    .m_fab_dat_opcode(m_fab_dat_opcode),
    .m_fab_dat_txn(m_fab_dat_txn),
    .m_fab_dat_comp(m_fab_dat_comp),
    .m_fab_dat_atomic(m_fab_dat_atomic)
);

bind iocb_order_table iocb_atomic_alloc_checker u_atomic_alloc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_link_leave(read_link_leave),
    .atomic_alloc(atomic_alloc)
);

bind iocb_axi_front iocb_atomic_front_checker #(
    .ID_WIDTH(ID_WIDTH)
) u_atomic_front_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_wline_valid(m_wline_valid),
    .m_wline_ready(m_wline_ready),
    .m_wline_opcode(m_wline_opcode),
    .ar_partial(ar_partial),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .m_bsent_valid(m_bsent_valid)
);
