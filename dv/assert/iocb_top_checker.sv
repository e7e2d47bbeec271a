module iocb_top_checker #(
    parameter ID_WIDTH   = 8,
    parameter DATA_WIDTH = 512
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [  ID_WIDTH-1:0]   s_axi_awid,
    input logic [          47:0]   s_axi_awaddr,
    input logic [           7:0]   s_axi_awlen,
    input logic [          23:0]   s_axi_awuser,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic [DATA_WIDTH-1:0]   s_axi_wdata,
    input logic [DATA_WIDTH/8-1:0] s_axi_wstrb,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [  ID_WIDTH-1:0]   s_axi_bid,
    input logic [           1:0]   s_axi_bresp,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [  ID_WIDTH-1:0]   s_axi_arid,
    input logic [          47:0]   s_axi_araddr,
    input logic [           7:0]   s_axi_arlen,
    input logic [          23:0]   s_axi_aruser,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,
    input logic [  ID_WIDTH-1:0]   s_axi_rid,
    input logic [DATA_WIDTH-1:0]   s_axi_rdata,
    input logic [           1:0]   s_axi_rresp,
    input logic                    s_axi_rlast,
    input logic                    s_axi_ruser,
    input logic                    s_apb_pready,
    input logic                    m_fab_link_req,
    input logic                    m_fab_rreq_valid,
    input logic                    m_fab_wreq_valid,
    input logic                    m_fab_dat_valid,
    input logic                    m_fab_rsp_valid,
    input logic                    s_fab_snp_credit,
    input logic                    s_fab_rsp_credit,
    input logic                    s_fab_dat_credit,
    input logic                    irq
);

  // BRIDGE OUTPUTS HELD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(s_axi_bid) && $stable(s_axi_bresp))
  else $error("%m: B changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(s_axi_rid) && $stable(s_axi_rdata)
          && $stable(s_axi_rresp) && $stable(s_axi_rlast) && $stable(s_axi_ruser))
  else $error("%m: R changed before its handshake");

  // MASTER INPUTS HELD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(s_axi_awid) && $stable(s_axi_awaddr)
          && $stable(s_axi_awlen) && $stable(s_axi_awuser))
  else $error("%m: AW changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(s_axi_wdata) && $stable(s_axi_wstrb))
  else $error("%m: W changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(s_axi_arid) && $stable(s_axi_araddr)
          && $stable(s_axi_arlen) && $stable(s_axi_aruser))
  else $error("%m: AR changed before its handshake");

  // NO TRANSFER IN RESET
  assert property (@(posedge clk) !rst_n |-> !(s_axi_awvalid && s_axi_awready))
  else $error("%m: AW transfer while in reset");

  assert property (@(posedge clk) !rst_n |-> !(s_axi_wvalid && s_axi_wready))
  else $error("%m: W transfer while in reset");

  assert property (@(posedge clk) !rst_n |-> !(s_axi_arvalid && s_axi_arready))
  else $error("%m: AR transfer while in reset");

  assert property (@(posedge clk) !rst_n |-> !(s_axi_bvalid && s_axi_bready))
  else $error("%m: B transfer while in reset");

  assert property (@(posedge clk) !rst_n |-> !(s_axi_rvalid && s_axi_rready))
  else $error("%m: R transfer while in reset");

  // QUIET IN RESET
  // Registered outputs are checked from the second cycle of reset, because
  // they hold their power-up value until the first edge in reset.
  logic in_reset_reg = 1'b0;

  always @(posedge clk) begin
    in_reset_reg <= !rst_n;
  end

  assert property (@(posedge clk)
      !rst_n && in_reset_reg |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid
          && !s_axi_rvalid)
  else $error("%m: AXI ready or valid high in reset");

  assert property (@(posedge clk) !rst_n && in_reset_reg |-> !s_apb_pready)
  else $error("%m: APB ready high in reset");

  assert property (@(posedge clk)
      !rst_n && in_reset_reg |-> !m_fab_link_req && !m_fab_rreq_valid && !m_fab_wreq_valid
          && !m_fab_dat_valid && !m_fab_rsp_valid && !s_fab_snp_credit && !s_fab_rsp_credit
          && !s_fab_dat_credit)
  else $error("%m: fabric valid, credit or link request high in reset");

  // The irq output is gated with rst_n and is checked from the first cycle.
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("%m: irq high in reset");

endmodule

bind iocb_top iocb_top_checker #(
    .ID_WIDTH  (ID_WIDTH),
    .DATA_WIDTH(DATA_WIDTH)
) u_top_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_awid      (s_axi_awid),
    .s_axi_awaddr    (s_axi_awaddr),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awuser    (s_axi_awuser),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_wdata     (s_axi_wdata),
    .s_axi_wstrb     (s_axi_wstrb),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .s_axi_bid       (s_axi_bid),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_arvalid   (s_axi_arvalid),
    .s_axi_arready   (s_axi_arready),
    .s_axi_arid      (s_axi_arid),
    .s_axi_araddr    (s_axi_araddr),
    .s_axi_arlen     (s_axi_arlen),
    .s_axi_aruser    (s_axi_aruser),
    .s_axi_rvalid    (s_axi_rvalid),
    .s_axi_rready    (s_axi_rready),
    .s_axi_rid       (s_axi_rid),
    .s_axi_rdata     (s_axi_rdata),
    .s_axi_rresp     (s_axi_rresp),
    .s_axi_rlast     (s_axi_rlast),
    .s_axi_ruser     (s_axi_ruser),
    .s_apb_pready    (s_apb_pready),
    .m_fab_link_req  (m_fab_link_req),
    .m_fab_rreq_valid(m_fab_rreq_valid),
    .m_fab_wreq_valid(m_fab_wreq_valid),
    .m_fab_dat_valid (m_fab_dat_valid),
    .m_fab_rsp_valid (m_fab_rsp_valid),
    .s_fab_snp_credit(s_fab_snp_credit),
    .s_fab_rsp_credit(s_fab_rsp_credit),
    .s_fab_dat_credit(s_fab_dat_credit),
    .irq             (irq)
);
