module iocb_axi_front_checker #(
    parameter ID_WIDTH = 8,
    parameter DATA_WIDTH = 512,
    parameter WRITE_TRACKERS = 128,
    parameter B_INDEX_WIDTH = 7,
    parameter R_INDEX_WIDTH = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_axi_awready,
    input logic                              s_axi_wvalid,
    input logic                              s_axi_wready,
    input logic                              s_axi_wlast,
    input logic                              s_axi_arready,
    input logic                              s_axi_bvalid,
    input logic                              s_axi_bready,
    input logic [              ID_WIDTH-1:0] s_axi_bid,
    input logic [                       1:0] s_axi_bresp,
    input logic                              s_axi_rvalid,
    input logic                              s_axi_rready,
    input logic [              ID_WIDTH-1:0] s_axi_rid,
    input logic [            DATA_WIDTH-1:0] s_axi_rdata,
    input logic                              s_axi_rlast,
    input logic [                       1:0] s_axi_rresp,
    input logic                              s_axi_ruser,
    input logic                              r_out_first,
    input logic                              r_out_poison,
    input logic [                       1:0] r_out_resp,
    input logic                              cfg_poison_slverr,
    input logic                              m_wline_valid,
    input logic                              m_wline_ready,
    input logic [              ID_WIDTH-1:0] m_wline_id,
    input logic [                       3:0] m_wline_opcode,
    input logic [                       1:0] m_wline_rtype,
    input logic [                      41:0] m_wline_line,
    input logic [                      11:0] m_wline_stamp,
    input logic [         B_INDEX_WIDTH-1:0] m_wline_bidx,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_wline_index,
    input logic                              m_rline_valid,
    input logic                              m_rline_ready,
    input logic [              ID_WIDTH-1:0] m_rline_id,
    input logic [                       1:0] m_rline_rtype,
    input logic [                      41:0] m_rline_line,
    input logic [                      63:0] m_rline_mask,
    input logic [                      11:0] m_rline_stamp,
    input logic [         R_INDEX_WIDTH-1:0] m_rline_rbidx,
    input logic                              m_bburst_valid,
    input logic                              m_bburst_ready,
    input logic [              ID_WIDTH-1:0] m_bburst_id,
    input logic [                       6:0] m_bburst_lines,
    input logic [                       1:0] m_bburst_resp,
    input logic [         B_INDEX_WIDTH-1:0] m_bburst_index,
    input logic                              m_rburst_valid,
    input logic                              m_rburst_ready,
    input logic [              ID_WIDTH-1:0] m_rburst_id,
    input logic [                       6:0] m_rburst_lines,
    input logic [                       1:0] m_rburst_resp,
    input logic [         R_INDEX_WIDTH-1:0] m_rburst_index,
    input logic                              aw_rrecord_select,
    input logic                              m_obuf_write_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_obuf_write_index,
    input logic                              m_line_done_valid,
    input logic [$clog2(WRITE_TRACKERS)-1:0] m_line_done_index,
    input logic                              err_valid,
    input logic [                       3:0] err_type,
    input logic [                       3:0] aw_pending_valid,
    input logic [            4*ID_WIDTH-1:0] aw_pending_id,
    input logic [                  4*12-1:0] aw_pending_stamp,
    input logic [                       3:0] ar_pending_valid,
    input logic [                  4*12-1:0] ar_pending_stamp,
    input logic [                      11:0] read_frontier
);

  localparam logic [3:0] AXOP_BARRIER = 4'h3;
  localparam logic [1:0] RTYPE_DEVICE = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [3:0] ERR_UNMAPPED = 4'd0;
  localparam logic [3:0] ERR_UNSUPPORTED = 4'd1;
  localparam logic [6:0] MAX_LINES = 7'd64;

  logic wline_fire;
  logic rline_fire;
  logic bburst_fire;
  logic rburst_fire;
  logic reset_seen;

  assign wline_fire  = m_wline_valid && m_wline_ready;
  assign rline_fire  = m_rline_valid && m_rline_ready;
  assign bburst_fire = m_bburst_valid && m_bburst_ready;
  // R records of atomics come from AW and have no read line.
  assign rburst_fire = m_rburst_valid && m_rburst_ready && !aw_rrecord_select;

  initial begin
    reset_seen = 1'b0;
  end

  function automatic bit older(logic [11:0] stamp, logic [11:0] reference);
    logic [11:0] distance;
    distance = reference - stamp;
    return distance != 12'd0 && !distance[11];
  endfunction

  // LINES PER BURST RECORD
  int                       write_lines_left;
  int                       read_lines_left;
  logic [B_INDEX_WIDTH-1:0] write_index;
  logic [R_INDEX_WIDTH-1:0] read_index;
  logic                     write_tracker_busy[WRITE_TRACKERS];

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      write_lines_left <= 0;
      read_lines_left <= 0;
      for (int tracker = 0; tracker < WRITE_TRACKERS; tracker++) begin
        write_tracker_busy[tracker] <= 1'b0;
      end
    end else begin
      automatic int write_left = write_lines_left;
      automatic int read_left = read_lines_left;

      if (bburst_fire) begin
        if (write_left != 0) begin
          $error("%m: B record sent with %0d lines of the previous burst left", write_left);
        end
        write_left = int'(m_bburst_lines);
        write_index <= m_bburst_index;
      end
      if (wline_fire) begin
        if (write_left == 0) begin
          $error("%m: write line sent beyond its burst record");
        end
        if (m_wline_bidx !== (bburst_fire ? m_bburst_index : write_index)) begin
          $error("%m: write line carries burst index %0d", m_wline_bidx);
        end
        write_left = write_left - 1;
      end
      write_lines_left <= write_left;

      if (rburst_fire) begin
        if (read_left != 0) begin
          $error("%m: R record sent with %0d lines of the previous burst left", read_left);
        end
        read_left = int'(m_rburst_lines);
        read_index <= m_rburst_index;
      end
      if (rline_fire) begin
        if (read_left == 0) begin
          $error("%m: read line sent beyond its burst record");
        end
        if (m_rline_rbidx !== (rburst_fire ? m_rburst_index : read_index)) begin
          $error("%m: read line carries burst index %0d", m_rline_rbidx);
        end
        read_left = read_left - 1;
      end
      read_lines_left <= read_left;

      // write rows between allocation and line done
      if (wline_fire && m_wline_opcode != AXOP_BARRIER) begin
        if (write_tracker_busy[m_wline_index]) begin
          $error("%m: write tracker %0d allocated again before its line was done", m_wline_index);
        end
        write_tracker_busy[m_wline_index] <= 1'b1;
      end
      if (m_obuf_write_valid && !write_tracker_busy[m_obuf_write_index]) begin
        $error("%m: row %0d written without an allocated line", m_obuf_write_index);
      end
      if (m_line_done_valid) begin
        if (!write_tracker_busy[m_line_done_index]) begin
          $error("%m: line done for row %0d without an allocated line", m_line_done_index);
        end
        write_tracker_busy[m_line_done_index] <= 1'b0;
      end
    end
  end

  // RESET
  quiet_after_reset :
  assert property (@(posedge clk) reset_seen && $past(
      !rst_n
  ) |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !m_wline_valid && !m_rline_valid &&
      !m_bburst_valid && !m_rburst_valid && !m_obuf_write_valid && !m_line_done_valid &&
      !err_valid && !s_axi_bvalid && !s_axi_rvalid)
  else $error("%m: ready or valid asserted in the cycle after reset");

  // HANDSHAKES
  // A stalled write line may have its stamp raised to the read floor.
  wline_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wline_valid && !m_wline_ready |=> m_wline_valid && $stable(
      m_wline_line
  ) && $stable(
      m_wline_id
  ) && ($stable(
      m_wline_stamp
  ) || m_wline_stamp == $past(read_frontier) - 12'd1) && $stable(
      m_wline_bidx
  ))
  else $error("%m: write line dropped or changed while stalled");

  rline_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rline_valid && !m_rline_ready |=> m_rline_valid && $stable(
      m_rline_line
  ) && $stable(
      m_rline_id
  ) && $stable(
      m_rline_mask
  ) && $stable(
      m_rline_stamp
  ) && $stable(
      m_rline_rbidx
  ))
  else $error("%m: read line dropped or changed while stalled");

  bburst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bburst_valid && !m_bburst_ready |=> m_bburst_valid && $stable(
      m_bburst_id
  ) && $stable(
      m_bburst_lines
  ) && $stable(
      m_bburst_resp
  ))
  else $error("%m: B record dropped or changed while stalled");

  rburst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rburst_valid && !m_rburst_ready |=> m_rburst_valid && $stable(
      m_rburst_id
  ) && $stable(
      m_rburst_lines
  ) && $stable(
      m_rburst_resp
  ))
  else $error("%m: R record dropped or changed while stalled");

  axi_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ))
  else $error("%m: B dropped or changed while stalled");

  axi_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rlast
  ))
  else $error("%m: R dropped or changed while stalled");

  // RECORDS
  record_lines_match_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bburst_valid |-> (m_bburst_resp == RESP_OKAY) == (m_bburst_lines != 0) &&
      m_bburst_lines <= MAX_LINES)
  else $error("%m: B record with %0d lines and resp %0d", m_bburst_lines, m_bburst_resp);

  read_record_lines_match_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rburst_valid |-> (m_rburst_resp == RESP_OKAY) == (m_rburst_lines != 0) &&
      m_rburst_lines <= MAX_LINES)
  else $error("%m: R record with %0d lines and resp %0d", m_rburst_lines, m_rburst_resp);

  read_mask_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_rline_valid |-> m_rline_mask != 64'd0)
  else $error("%m: read line with an empty byte mask");

  local_error_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> err_type == ERR_UNMAPPED || err_type == ERR_UNSUPPORTED)
  else $error("%m: local error of type %0d", err_type);

  // ROW FILL
  done_with_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_line_done_valid |-> m_obuf_write_valid && m_obuf_write_index == m_line_done_index)
  else $error("%m: line done without the last row write");

  // ORDER ACROSS CHANNELS
  function automatic bit older_write_of_id(logic [ID_WIDTH-1:0] id, logic [11:0] stamp);
    for (int entry = 0; entry < 4; entry++) begin
      if (aw_pending_valid[entry] && aw_pending_id[entry*ID_WIDTH+:ID_WIDTH] == id && older(
              aw_pending_stamp[entry*12+:12], stamp
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit older_write(logic [11:0] stamp);
    for (int entry = 0; entry < 4; entry++) begin
      if (aw_pending_valid[entry] && older(aw_pending_stamp[entry*12+:12], stamp)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A write shares its stamp with the last read accepted before it.
  function automatic bit older_read(logic [11:0] stamp);
    for (int entry = 0; entry < 4; entry++) begin
      if (ar_pending_valid[entry] && !older(stamp, ar_pending_stamp[entry*12+:12])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // B AFTER THE LAST W BEAT
  // Every B answers a different burst whose last W beat was taken in an
  // earlier cycle, so the B handshakes so far stay below the W bursts taken.
  int w_bursts_taken;
  int b_handshakes;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_bursts_taken <= 0;
      b_handshakes <= 0;
    end else begin
      w_bursts_taken <= w_bursts_taken + int'(s_axi_wvalid && s_axi_wready && s_axi_wlast);
      b_handshakes <= b_handshakes + int'(s_axi_bvalid && s_axi_bready);
    end
  end

  b_after_last_w_beat :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_handshakes < w_bursts_taken)
  else $error("%m: B valid with %0d B handshakes and %0d W bursts taken", b_handshakes,
              w_bursts_taken);

  // POISON SETTING PER LINE
  // A line reports poison one way on every beat. The way is the setting one
  // cycle before its first beat is first valid on R.
  logic r_held;  // the beat on R was valid in the last cycle
  logic [2:0] line_report;  // RRESP and RUSER of the last valid beat
  logic poison_slverr_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_held <= 1'b0;
      line_report <= '0;
      poison_slverr_last <= 1'b0;
    end else begin
      r_held <= s_axi_rvalid && !s_axi_rready;
      poison_slverr_last <= cfg_poison_slverr;
      if (s_axi_rvalid) begin
        line_report <= {s_axi_rresp, s_axi_ruser};
      end
    end
  end

  poison_report_per_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !r_out_first |-> {s_axi_rresp, s_axi_ruser} == line_report)
  else $error("%m: RRESP %0d RUSER %0d within a line that began with RRESP %0d RUSER %0d",
              s_axi_rresp, s_axi_ruser, line_report[2:1], line_report[0]);

  poison_setting_at_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && r_out_first && !r_held && r_out_poison && r_out_resp == RESP_OKAY |->
      s_axi_rresp == (poison_slverr_last ? RESP_SLVERR : RESP_OKAY) &&
      s_axi_ruser == !poison_slverr_last)
  else $error("%m: poisoned line begins with RRESP %0d RUSER %0d, POISON_SLVERR was %0d",
              s_axi_rresp, s_axi_ruser, poison_slverr_last);

  error_line_without_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && r_out_resp != RESP_OKAY |-> !s_axi_ruser)
  else $error("%m: RUSER poison on a beat with RRESP %0d", s_axi_rresp);

  read_after_older_writes :
  assert property (@(posedge clk) disable iff (!rst_n) rline_fire |-> !older_write_of_id(
      m_rline_id, m_rline_stamp
  ))
  else $error("%m: read line of ID %0d passes a write burst still being split", m_rline_id);

  device_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rline_fire && m_rline_rtype == RTYPE_DEVICE |-> !older_write(
      m_rline_stamp
  ))
  else $error("%m: device read line passes an older write burst");

  device_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      wline_fire && m_wline_rtype == RTYPE_DEVICE |-> !older_read(
      m_wline_stamp
  ))
  else $error("%m: device write line passes an older read burst");

endmodule

bind iocb_axi_front iocb_axi_front_checker #(
    .ID_WIDTH(ID_WIDTH),
    .DATA_WIDTH(DATA_WIDTH),
    .WRITE_TRACKERS(WRITE_TRACKERS),
    .B_INDEX_WIDTH(B_INDEX_WIDTH),
    .R_INDEX_WIDTH(R_INDEX_WIDTH)
) u_axi_front_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_ruser(s_axi_ruser[0]),
    .r_out_first(r_out_first),
    .r_out_poison(r_out_poison),
    .r_out_resp(r_out_resp),
    .cfg_poison_slverr(cfg_poison_slverr),
    .m_wline_valid(m_wline_valid),
    .m_wline_ready(m_wline_ready),
    .m_wline_id(m_wline_id),
    .m_wline_opcode(m_wline_opcode),
    .m_wline_rtype(m_wline_rtype),
    .m_wline_line(m_wline_line),
    .m_wline_stamp(m_wline_stamp),
    .m_wline_bidx(m_wline_bidx),
    .m_wline_index(m_wline_index),
    .m_rline_valid(m_rline_valid),
    .m_rline_ready(m_rline_ready),
    .m_rline_id(m_rline_id),
    .m_rline_rtype(m_rline_rtype),
    .m_rline_line(m_rline_line),
    .m_rline_mask(m_rline_mask),
    .m_rline_stamp(m_rline_stamp),
    .m_rline_rbidx(m_rline_rbidx),
    .m_bburst_valid(m_bburst_valid),
    .m_bburst_ready(m_bburst_ready),
    .m_bburst_id(m_bburst_id),
    .m_bburst_lines(m_bburst_lines),
    .m_bburst_resp(m_bburst_resp),
    .m_bburst_index(m_bburst_index),
    .m_rburst_valid(m_rburst_valid),
    .m_rburst_ready(m_rburst_ready),
    .m_rburst_id(m_rburst_id),
    .m_rburst_lines(m_rburst_lines),
    .m_rburst_resp(m_rburst_resp),
    .m_rburst_index(m_rburst_index),
    .aw_rrecord_select(aw_rrecord_select),
    .m_obuf_write_valid(m_obuf_write_valid),
    .m_obuf_write_index(m_obuf_write_index),
    .m_line_done_valid(m_line_done_valid),
    .m_line_done_index(m_line_done_index),
    .err_valid(err_valid),
    .err_type(err_type),
    .aw_pending_valid(aw_pending_valid),
    .aw_pending_id(aw_pending_id),
    .aw_pending_stamp(aw_pending_stamp),
    .ar_pending_valid(ar_pending_valid),
    .ar_pending_stamp(ar_pending_stamp),
    .read_frontier(read_frontier)
);
