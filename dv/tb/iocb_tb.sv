// The class code mixes int counters with sized fields on purpose.
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package iocb_tb_pkg;
  `include "iocb_defs.vh"
  `include "home/iocb_home.svh"
  `include "env/iocb_axi_burst.svh"
  `include "env/iocb_ref_model.svh"
  `include "env/iocb_scoreboard.svh"
  `include "env/iocb_axi_master.svh"
  `include "env/iocb_apb_driver.svh"
  `include "env/iocb_env.svh"
  `include "env/iocb_test_base.svh"
  `include "env/iocb_tests_basic.svh"
  `include "env/iocb_tests_corner.svh"
  `include "env/iocb_tests_target.svh"
  `include "env/iocb_tests_extra.svh"
  `include "env/iocb_tests_stress.svh"
  `include "env/iocb_tests_stress_fill.svh"
  `include "env/iocb_tests_periph.svh"
  `include "env/iocb_tests_error_agree.svh"
  `include "env/iocb_tests_litmus.svh"
  `include "env/iocb_tests_read.svh"
  `include "env/iocb_tests_protocol.svh"
  `include "env/iocb_tests_mutants.svh"
  `include "env/iocb_tests_atomic.svh"
  `include "env/iocb_tests_atomic_rtl.svh"
  `include "env/iocb_tests_edges.svh"
  `include "env/iocb_tests_snoop_waits.svh"
  `include "env/iocb_tests_meetings.svh"
  `include "env/iocb_tests_sweeps.svh"
  `include "env/iocb_tests_chains.svh"
  `include "env/iocb_tests_younger.svh"
  `include "env/iocb_tests_hold.svh"
  `include "env/iocb_tests_repair_read.svh"
  `include "env/iocb_tests_repair_rob.svh"
  `include "env/iocb_tests_rob.svh"
  `include "env/iocb_tests_readsend.svh"
  `include "env/iocb_test_select.svh"
endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC

module iocb_tb #(
    parameter int ADDR_WIDTH = 48,
    parameter int DATA_WIDTH = 512,
    parameter int ID_WIDTH = 8,
    parameter int WRITE_TRACKERS = 128,
    parameter int READ_TRACKERS = 256,
    parameter int HOMES = 1,
    parameter int SNOOP_DEPTH = 8,
    parameter int REGIONS = 8
);
  import iocb_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic irq;

  iocb_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  iocb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  iocb_fabric_if fabric (
      .clk  (clk),
      .rst_n(rst_n)
  );

  iocb_env  env;
  iocb_test test;

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= (env == null) ? 1'b0 : !env.reset_hold;
    if (env != null) env.tick();
  end

  // BRIDGE
  iocb_top #(
      .ADDR_WIDTH    (ADDR_WIDTH),
      .DATA_WIDTH    (DATA_WIDTH),
      .ID_WIDTH      (ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS (READ_TRACKERS),
      .HOMES         (HOMES),
      .SNOOP_DEPTH   (SNOOP_DEPTH),
      .REGIONS       (REGIONS)
  ) u_top (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_awvalid         (axi.awvalid),
      .s_axi_awready         (axi.awready),
      .s_axi_awid            (axi.awid[ID_WIDTH-1:0]),
      .s_axi_awaddr          (axi.awaddr),
      .s_axi_awlen           (axi.awlen),
      .s_axi_awsize          (axi.awsize),
      .s_axi_awburst         (axi.awburst),
      .s_axi_awlock          (axi.awlock),
      .s_axi_awcache         (axi.awcache),
      .s_axi_awprot          (axi.awprot),
      .s_axi_awqos           (axi.awqos),
      .s_axi_awuser          (axi.awuser),
      .s_axi_wvalid          (axi.wvalid),
      .s_axi_wready          (axi.wready),
      .s_axi_wdata           (axi.wdata[DATA_WIDTH-1:0]),
      .s_axi_wstrb           (axi.wstrb[DATA_WIDTH/8-1:0]),
      .s_axi_wlast           (axi.wlast),
      .s_axi_bvalid          (axi.bvalid),
      .s_axi_bready          (axi.bready),
      .s_axi_bid             (axi.bid[ID_WIDTH-1:0]),
      .s_axi_bresp           (axi.bresp),
      .s_axi_arvalid         (axi.arvalid),
      .s_axi_arready         (axi.arready),
      .s_axi_arid            (axi.arid[ID_WIDTH-1:0]),
      .s_axi_araddr          (axi.araddr),
      .s_axi_arlen           (axi.arlen),
      .s_axi_arsize          (axi.arsize),
      .s_axi_arburst         (axi.arburst),
      .s_axi_arlock          (axi.arlock),
      .s_axi_arcache         (axi.arcache),
      .s_axi_arprot          (axi.arprot),
      .s_axi_arqos           (axi.arqos),
      .s_axi_aruser          (axi.aruser),
      .s_axi_rvalid          (axi.rvalid),
      .s_axi_rready          (axi.rready),
      .s_axi_rid             (axi.rid[ID_WIDTH-1:0]),
      .s_axi_rdata           (axi.rdata[DATA_WIDTH-1:0]),
      .s_axi_rresp           (axi.rresp),
      .s_axi_rlast           (axi.rlast),
      .s_axi_ruser           (axi.ruser),
      .s_apb_psel            (apb.psel),
      .s_apb_penable         (apb.penable),
      .s_apb_pwrite          (apb.pwrite),
      .s_apb_paddr           (apb.paddr),
      .s_apb_pwdata          (apb.pwdata),
      .s_apb_prdata          (apb.prdata),
      .s_apb_pready          (apb.pready),
      .s_apb_pslverr         (apb.pslverr),
      .m_fab_link_req        (fabric.m_fab_link_req),
      .m_fab_link_ack        (fabric.m_fab_link_ack),
      .m_fab_rreq_valid      (fabric.m_fab_rreq_valid),
      .m_fab_rreq_opcode     (fabric.m_fab_rreq_opcode),
      .m_fab_rreq_txn        (fabric.m_fab_rreq_txn),
      .m_fab_rreq_home       (fabric.m_fab_rreq_home),
      .m_fab_rreq_addr       (fabric.m_fab_rreq_addr),
      .m_fab_rreq_attr       (fabric.m_fab_rreq_attr),
      .m_fab_rreq_mask       (fabric.m_fab_rreq_mask),
      .m_fab_rreq_allow_retry(fabric.m_fab_rreq_allow_retry),
      .m_fab_rreq_credit     (fabric.m_fab_rreq_credit),
      .m_fab_wreq_valid      (fabric.m_fab_wreq_valid),
      .m_fab_wreq_opcode     (fabric.m_fab_wreq_opcode),
      .m_fab_wreq_txn        (fabric.m_fab_wreq_txn),
      .m_fab_wreq_home       (fabric.m_fab_wreq_home),
      .m_fab_wreq_addr       (fabric.m_fab_wreq_addr),
      .m_fab_wreq_attr       (fabric.m_fab_wreq_attr),
      .m_fab_wreq_allow_retry(fabric.m_fab_wreq_allow_retry),
      .m_fab_wreq_credit     (fabric.m_fab_wreq_credit),
      .m_fab_dat_valid       (fabric.m_fab_dat_valid),
      .m_fab_dat_opcode      (fabric.m_fab_dat_opcode),
      .m_fab_dat_txn         (fabric.m_fab_dat_txn),
      .m_fab_dat_home        (fabric.m_fab_dat_home),
      .m_fab_dat_addr        (fabric.m_fab_dat_addr),
      .m_fab_dat_mask        (fabric.m_fab_dat_mask),
      .m_fab_dat_data        (fabric.m_fab_dat_data),
      .m_fab_dat_poison      (fabric.m_fab_dat_poison),
      .m_fab_dat_comp        (fabric.m_fab_dat_comp),
      .m_fab_dat_atomic      (fabric.m_fab_dat_atomic),
      .m_fab_dat_credit      (fabric.m_fab_dat_credit),
      .m_fab_rsp_valid       (fabric.m_fab_rsp_valid),
      .m_fab_rsp_opcode      (fabric.m_fab_rsp_opcode),
      .m_fab_rsp_txn         (fabric.m_fab_rsp_txn),
      .m_fab_rsp_snoop_id    (fabric.m_fab_rsp_snoop_id),
      .m_fab_rsp_home        (fabric.m_fab_rsp_home),
      .m_fab_rsp_credit      (fabric.m_fab_rsp_credit),
      .s_fab_snp_valid       (fabric.s_fab_snp_valid),
      .s_fab_snp_opcode      (fabric.s_fab_snp_opcode),
      .s_fab_snp_id          (fabric.s_fab_snp_id),
      .s_fab_snp_home        (fabric.s_fab_snp_home),
      .s_fab_snp_addr        (fabric.s_fab_snp_addr),
      .s_fab_snp_credit      (fabric.s_fab_snp_credit),
      .s_fab_rsp_valid       (fabric.s_fab_rsp_valid),
      .s_fab_rsp_opcode      (fabric.s_fab_rsp_opcode),
      .s_fab_rsp_txn         (fabric.s_fab_rsp_txn),
      .s_fab_rsp_home        (fabric.s_fab_rsp_home),
      .s_fab_rsp_class       (fabric.s_fab_rsp_class),
      .s_fab_rsp_error       (fabric.s_fab_rsp_error),
      .s_fab_rsp_credit      (fabric.s_fab_rsp_credit),
      .s_fab_dat_valid       (fabric.s_fab_dat_valid),
      .s_fab_dat_opcode      (fabric.s_fab_dat_opcode),
      .s_fab_dat_txn         (fabric.s_fab_dat_txn),
      .s_fab_dat_home        (fabric.s_fab_dat_home),
      .s_fab_dat_error       (fabric.s_fab_dat_error),
      .s_fab_dat_poison      (fabric.s_fab_dat_poison),
      .s_fab_dat_data        (fabric.s_fab_dat_data),
      .s_fab_dat_credit      (fabric.s_fab_dat_credit),
      .irq                   (irq)
  );

  // Unused upper bits of the wide interface fields read as zero.
  assign apb.irq = irq;

  if (ID_WIDTH < 16) begin : g_id_pad
    assign axi.bid[15:ID_WIDTH] = '0;
    assign axi.rid[15:ID_WIDTH] = '0;
  end
  if (DATA_WIDTH < 512) begin : g_data_pad
    assign axi.rdata[511:DATA_WIDTH] = '0;
  end

  // TEST
  initial begin
    string name;
    int    seed;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    env = new(axi, apb, fabric, DATA_WIDTH, ID_WIDTH, WRITE_TRACKERS, READ_TRACKERS);
    env.test_name = name;
    env.trace = $test$plusargs("TRACE");
    void'($value$plusargs("WATCHDOG=%d", env.watchdog_cycles));
    test = select_test(name, env);
    if (test == null) begin
      $display("FAIL: no test named %s", name);
      exit(1);
    end
    test.configure();
    env.build();
    env.start();
    test.run();
    env.drain(env.watchdog_cycles);
    env.final_checks();
    env.conclude();
  end

endmodule
