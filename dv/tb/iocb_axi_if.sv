interface iocb_axi_if (
    input logic clk,
    input logic rst_n
);

  // Widths are the largest legal ones, and the testbench connects the low
  // bits of each field to the build.
  localparam int ID_MAX = 16;
  localparam int DATA_MAX = 512;
  localparam int STRB_MAX = DATA_MAX / 8;

  // WRITE ADDRESS
  logic                awvalid;
  logic                awready;
  logic [  ID_MAX-1:0] awid;
  logic [        47:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic [         3:0] awqos;
  logic [        23:0] awuser;

  // WRITE DATA
  logic                wvalid;
  logic                wready;
  logic [DATA_MAX-1:0] wdata;
  logic [STRB_MAX-1:0] wstrb;
  logic                wlast;

  // WRITE RESPONSE
  logic                bvalid;
  logic                bready;
  logic [  ID_MAX-1:0] bid;
  logic [         1:0] bresp;

  // READ ADDRESS
  logic                arvalid;
  logic                arready;
  logic [  ID_MAX-1:0] arid;
  logic [        47:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic [         3:0] arqos;
  logic [        23:0] aruser;

  // READ DATA
  logic                rvalid;
  logic                rready;
  logic [  ID_MAX-1:0] rid;
  logic [DATA_MAX-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                ruser;

endinterface
