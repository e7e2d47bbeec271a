module iocb_read_tracker_checker #(
    parameter READ_TRACKERS   = 256,
    parameter LINE_ADDR_WIDTH = 42
) (
    input logic clk,
    input logic rst_n,
    input logic rt_free_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rt_free_index,
    input logic rt_alloc_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rt_alloc_index,
    input logic [READ_TRACKERS-1:0] rt_watched,
    input logic [READ_TRACKERS-1:0] rt_ready,
    input logic rt_release_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rt_release_index,
    input logic rdata_read_valid,
    input logic [$clog2(READ_TRACKERS)-1:0] rdata_read_index,
    input logic rt_device_done_valid,
    input logic m_rreq_valid,
    input logic m_rreq_ready,
    input logic [3:0] m_rreq_opcode,
    input logic [$clog2(READ_TRACKERS)-1:0] m_rreq_index,
    input logic [3:0] m_rreq_home,
    input logic [LINE_ADDR_WIDTH-1:0] m_rreq_line,
    input logic [2:0] m_rreq_attr,
    input logic [63:0] m_rreq_mask,
    input logic m_rreq_allow_retry,
    input logic err_valid
);

  `include "iocb_defs.vh"

  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ALLOCATION
  alloc_takes_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_alloc_valid |-> rt_free_valid && rt_alloc_index == rt_free_index)
  else
    $error(
        "%m: allocation of tracker %0d, head %0d valid %0b",
        rt_alloc_index,
        rt_free_index,
        rt_free_valid
    );

  // REQUEST LANE
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rreq_valid && !m_rreq_ready |=> m_rreq_valid && $stable(
      {m_rreq_opcode, m_rreq_index, m_rreq_home, m_rreq_line, m_rreq_attr, m_rreq_mask,
       m_rreq_allow_retry}
  ))
  else $error("%m: request dropped or changed while stalled");

  // A READ_WATCHED leaves on m_fab_rreq in the cycle after this handshake,
  // and its read must not have passed its ordering point before then. A
  // request taken straight from rt_alloc is handed over before its entry is
  // written.
  watched_request_before_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rreq_valid && m_rreq_ready && m_rreq_opcode == IOCB_REQ_READ_WATCHED |->
      rt_watched[m_rreq_index] || $past(rt_alloc_valid) && $past(rt_alloc_index) == m_rreq_index)
  else $error("%m: READ_WATCHED of tracker %0d sent after its ordering point", m_rreq_index);

  // READ DATA
  read_of_ready_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_read_valid |-> rt_ready[rdata_read_index])
  else $error("%m: read of tracker %0d before its line is ready", rdata_read_index);

  release_of_ready_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rt_release_valid |-> rt_ready[rt_release_index])
  else $error("%m: release of tracker %0d that is not ready", rt_release_index);

  watched_lines_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (rt_watched & rt_ready) == '0)
  else $error("%m: watched and ready together: %h", rt_watched & rt_ready);

  // RESET
  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(
      !rst_n
  ) |-> !m_rreq_valid && !rt_free_valid && !err_valid && !rt_device_done_valid && rt_ready == '0 &&
      rt_watched == '0)
  else $error("%m: output active in the cycle after reset");

endmodule

bind iocb_read_tracker iocb_read_tracker_checker #(
    .READ_TRACKERS  (READ_TRACKERS),
    .LINE_ADDR_WIDTH(LINE_ADDR_WIDTH)
) u_read_tracker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rt_free_valid(rt_free_valid),
    .rt_free_index(rt_free_index),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_alloc_index(rt_alloc_index),
    .rt_watched(rt_watched),
    .rt_ready(rt_ready),
    .rt_release_valid(rt_release_valid),
    .rt_release_index(rt_release_index),
    .rdata_read_valid(rdata_read_valid),
    .rdata_read_index(rdata_read_index),
    .rt_device_done_valid(rt_device_done_valid),
    .m_rreq_valid(m_rreq_valid),
    .m_rreq_ready(m_rreq_ready),
    .m_rreq_opcode(m_rreq_opcode),
    .m_rreq_index(m_rreq_index),
    .m_rreq_home(m_rreq_home),
    .m_rreq_line(m_rreq_line),
    .m_rreq_attr(m_rreq_attr),
    .m_rreq_mask(m_rreq_mask),
    .m_rreq_allow_retry(m_rreq_allow_retry),
    .err_valid(err_valid)
);
