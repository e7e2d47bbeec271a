// Reset from unknown state on the gate-level netlist, checked at the control outputs.
`timescale 1ns / 1ps

module iocb_gate_reset_tb;

  `include "iocb_defs.vh"

  parameter ADDR_WIDTH = 48;
  parameter DATA_WIDTH = 64;
  parameter ID_WIDTH = 4;

  localparam STRB_WIDTH = DATA_WIDTH / 8;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam RESET_CYCLES = 8;
  localparam IDLE_CYCLES = 64;
  localparam APB_WORDS = 1 << (IOCB_APB_ADDR_WIDTH - 2);
  localparam NAME_WIDTH = 8 * 24;

  reg clk;
  reg rst_n;

  // STIMULUS
  reg m_fab_link_ack;
  reg s_apb_psel;
  reg s_apb_penable;
  reg [IOCB_APB_ADDR_WIDTH-1:0] s_apb_paddr;

  // CONTROL OUTPUTS
  wire s_axi_awready;
  wire s_axi_wready;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire s_axi_rvalid;
  wire [IOCB_APB_DATA_WIDTH-1:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire m_fab_link_req;
  wire m_fab_rreq_valid;
  wire m_fab_wreq_valid;
  wire m_fab_dat_valid;
  wire m_fab_rsp_valid;
  wire s_fab_snp_credit;
  wire s_fab_rsp_credit;
  wire s_fab_dat_credit;
  wire irq;

  integer errors;
  integer cycle;
  integer word;

  iocb_top u_top (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axi_awvalid         (1'b0),
      .s_axi_awready         (s_axi_awready),
      .s_axi_awid            ({ID_WIDTH{1'b0}}),
      .s_axi_awaddr          ({ADDR_WIDTH{1'b0}}),
      .s_axi_awlen           ({IOCB_AXI_LEN_WIDTH{1'b0}}),
      .s_axi_awsize          ({IOCB_AXI_SIZE_WIDTH{1'b0}}),
      .s_axi_awburst         ({IOCB_AXI_BURST_WIDTH{1'b0}}),
      .s_axi_awlock          (1'b0),
      .s_axi_awcache         ({IOCB_AXI_CACHE_WIDTH{1'b0}}),
      .s_axi_awprot          ({IOCB_AXI_PROT_WIDTH{1'b0}}),
      .s_axi_awqos           ({IOCB_AXI_QOS_WIDTH{1'b0}}),
      .s_axi_awuser          ({IOCB_AXUSER_WIDTH{1'b0}}),
      .s_axi_wvalid          (1'b0),
      .s_axi_wready          (s_axi_wready),
      .s_axi_wdata           ({DATA_WIDTH{1'b0}}),
      .s_axi_wstrb           ({STRB_WIDTH{1'b0}}),
      .s_axi_wlast           (1'b0),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (1'b1),
      .s_axi_bid             (),
      .s_axi_bresp           (),
      .s_axi_arvalid         (1'b0),
      .s_axi_arready         (s_axi_arready),
      .s_axi_arid            ({ID_WIDTH{1'b0}}),
      .s_axi_araddr          ({ADDR_WIDTH{1'b0}}),
      .s_axi_arlen           ({IOCB_AXI_LEN_WIDTH{1'b0}}),
      .s_axi_arsize          ({IOCB_AXI_SIZE_WIDTH{1'b0}}),
      .s_axi_arburst         ({IOCB_AXI_BURST_WIDTH{1'b0}}),
      .s_axi_arlock          (1'b0),
      .s_axi_arcache         ({IOCB_AXI_CACHE_WIDTH{1'b0}}),
      .s_axi_arprot          ({IOCB_AXI_PROT_WIDTH{1'b0}}),
      .s_axi_arqos           ({IOCB_AXI_QOS_WIDTH{1'b0}}),
      .s_axi_aruser          ({IOCB_AXUSER_WIDTH{1'b0}}),
      .s_axi_rvalid          (s_axi_rvalid),
      .s_axi_rready          (1'b1),
      .s_axi_rid             (),
      .s_axi_rdata           (),
      .s_axi_rresp           (),
      .s_axi_rlast           (),
      .s_axi_ruser           (),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (1'b0),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          ({IOCB_APB_DATA_WIDTH{1'b0}}),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (s_apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .m_fab_link_req        (m_fab_link_req),
      .m_fab_link_ack        (m_fab_link_ack),
      .m_fab_rreq_valid      (m_fab_rreq_valid),
      .m_fab_rreq_opcode     (),
      .m_fab_rreq_txn        (),
      .m_fab_rreq_home       (),
      .m_fab_rreq_addr       (),
      .m_fab_rreq_attr       (),
      .m_fab_rreq_mask       (),
      .m_fab_rreq_allow_retry(),
      .m_fab_rreq_credit     (1'b0),
      .m_fab_wreq_valid      (m_fab_wreq_valid),
      .m_fab_wreq_opcode     (),
      .m_fab_wreq_txn        (),
      .m_fab_wreq_home       (),
      .m_fab_wreq_addr       (),
      .m_fab_wreq_attr       (),
      .m_fab_wreq_allow_retry(),
      .m_fab_wreq_credit     (1'b0),
      .m_fab_dat_valid       (m_fab_dat_valid),
      .m_fab_dat_opcode      (),
      .m_fab_dat_txn         (),
      .m_fab_dat_home        (),
      .m_fab_dat_addr        (),
      .m_fab_dat_mask        (),
      .m_fab_dat_data        (),
      .m_fab_dat_poison      (),
      .m_fab_dat_comp        (),
      .m_fab_dat_atomic      (),
      .m_fab_dat_credit      (1'b0),
      .m_fab_rsp_valid       (m_fab_rsp_valid),
      .m_fab_rsp_opcode      (),
      .m_fab_rsp_txn         (),
      .m_fab_rsp_snoop_id    (),
      .m_fab_rsp_home        (),
      .m_fab_rsp_credit      (1'b0),
      .s_fab_snp_valid       (1'b0),
      .s_fab_snp_opcode      ({IOCB_FAB_OPCODE_WIDTH{1'b0}}),
      .s_fab_snp_id          ({IOCB_SNOOP_ID_WIDTH{1'b0}}),
      .s_fab_snp_home        ({IOCB_HOME_WIDTH{1'b0}}),
      .s_fab_snp_addr        ({LINE_ADDR_WIDTH{1'b0}}),
      .s_fab_snp_credit      (s_fab_snp_credit),
      .s_fab_rsp_valid       (1'b0),
      .s_fab_rsp_opcode      ({IOCB_FAB_OPCODE_WIDTH{1'b0}}),
      .s_fab_rsp_txn         ({IOCB_TXN_WIDTH{1'b0}}),
      .s_fab_rsp_home        ({IOCB_HOME_WIDTH{1'b0}}),
      .s_fab_rsp_class       (1'b0),
      .s_fab_rsp_error       ({IOCB_FAB_ERROR_WIDTH{1'b0}}),
      .s_fab_rsp_credit      (s_fab_rsp_credit),
      .s_fab_dat_valid       (1'b0),
      .s_fab_dat_opcode      ({IOCB_FAB_OPCODE_WIDTH{1'b0}}),
      .s_fab_dat_txn         ({IOCB_TXN_WIDTH{1'b0}}),
      .s_fab_dat_home        ({IOCB_HOME_WIDTH{1'b0}}),
      .s_fab_dat_error       ({IOCB_FAB_ERROR_WIDTH{1'b0}}),
      .s_fab_dat_poison      (1'b0),
      .s_fab_dat_data        ({IOCB_LINE_WIDTH{1'b0}}),
      .s_fab_dat_credit      (s_fab_dat_credit),
      .irq                   (irq)
  );

  // CHECKS
  // In reset the control outputs must be known and low, after it they must
  // be known.
  task check_output;
    input [NAME_WIDTH-1:0] name;
    input [IOCB_APB_DATA_WIDTH-1:0] value;
    input in_reset;
    begin
      if ((^value) === 1'bx) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: %0s is %b", cycle, name, value);
      end else if (in_reset && value != 0) begin
        errors = errors + 1;
        $display("FAIL cycle %0d: %0s is %b in reset", cycle, name, value);
      end
    end
  endtask

  task check_outputs;
    input in_reset;
    begin
      check_output("s_axi_awready", s_axi_awready, in_reset);
      check_output("s_axi_wready", s_axi_wready, in_reset);
      check_output("s_axi_bvalid", s_axi_bvalid, in_reset);
      check_output("s_axi_arready", s_axi_arready, in_reset);
      check_output("s_axi_rvalid", s_axi_rvalid, in_reset);
      check_output("s_apb_pready", s_apb_pready, in_reset);
      check_output("s_apb_pslverr", s_apb_pslverr, 1'b0);
      check_output("s_apb_prdata", s_apb_prdata, 1'b0);
      check_output("m_fab_link_req", m_fab_link_req, in_reset);
      check_output("m_fab_rreq_valid", m_fab_rreq_valid, in_reset);
      check_output("m_fab_wreq_valid", m_fab_wreq_valid, in_reset);
      check_output("m_fab_dat_valid", m_fab_dat_valid, in_reset);
      check_output("m_fab_rsp_valid", m_fab_rsp_valid, in_reset);
      check_output("s_fab_snp_credit", s_fab_snp_credit, in_reset);
      check_output("s_fab_rsp_credit", s_fab_rsp_credit, in_reset);
      check_output("s_fab_dat_credit", s_fab_dat_credit, in_reset);
      check_output("irq", irq, in_reset);
    end
  endtask

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // HOME LINK
  // The home answers the link request from a register, as a home must.
  always @(posedge clk) begin
    m_fab_link_ack <= rst_n & m_fab_link_req;
  end

  // SEQUENCE
  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    m_fab_link_ack = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_paddr = {IOCB_APB_ADDR_WIDTH{1'b0}};

    // The flops must start unknown, or the test proves nothing. The outputs
    // are gated with rst_n, so rst_n is high for the first time step only,
    // before any clock edge, to show the flops through the gates. Then, with
    // rst_n low and still before the first edge, irq must already be low.
    rst_n = 1'b1;
    #1;
    if ((^{m_fab_link_req, irq, s_axi_bvalid, s_axi_rvalid}) !== 1'bx) begin
      errors = errors + 1;
      $display("FAIL the registered outputs are known before the first clock edge");
    end
    rst_n = 1'b0;
    #1;
    if (irq !== 1'b0) begin
      errors = errors + 1;
      $display("FAIL irq is %b with rst_n low before the first clock edge", irq);
    end

    // reset from unknown state
    @(posedge clk);
    for (cycle = 1; cycle <= RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs(1'b1);
    end

    // idle after reset
    rst_n = 1'b1;
    for (cycle = RESET_CYCLES + 1; cycle <= RESET_CYCLES + IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs(1'b0);
    end

    // read every word offset of the APB map
    for (word = 0; word < APB_WORDS; word = word + 1) begin
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_paddr = word * 4;
      @(negedge clk);
      cycle = cycle + 1;
      s_apb_penable = 1'b1;
      #1;
      check_outputs(1'b0);
      @(negedge clk);
      cycle = cycle + 1;
    end
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    @(negedge clk);
    check_outputs(1'b0);

    if (errors == 0) begin
      $display("PASS every control output known from reset, %0d cycles", cycle);
    end else begin
      $display("FAIL %0d unknown or wrong control outputs", errors);
    end
    $finish;
  end

endmodule
