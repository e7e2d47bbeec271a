// Round-robin pick of the next ownership request and its request register.
module iocb_write_tracker_request #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter WRITE_TRACKERS  = 128
) (
    clk,
    rst_n,
    request,
    request_allow_retry,
    line_flat,
    home_flat,
    attr_flat,
    full,
    send_onehot,
    m_wreq_valid,
    m_wreq_ready,
    m_wreq_opcode,
    m_wreq_index,
    m_wreq_home,
    m_wreq_line,
    m_wreq_attr,
    m_wreq_allow_retry
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] request;
  input wire [WRITE_TRACKERS-1:0] request_allow_retry;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [WRITE_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  input wire [WRITE_TRACKERS*IOCB_ATTR_WIDTH-1:0] attr_flat;
  input wire [WRITE_TRACKERS-1:0] full;
  output wire [WRITE_TRACKERS-1:0] send_onehot;  // request taken into the register
  output wire m_wreq_valid;
  input wire m_wreq_ready;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_wreq_opcode;
  output wire [WT_INDEX_WIDTH-1:0] m_wreq_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_wreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_wreq_line;
  output wire [IOCB_ATTR_WIDTH-1:0] m_wreq_attr;
  output wire m_wreq_allow_retry;

  // REQUEST REGISTER CONTROL
  reg wreq_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] wreq_index_reg;
  wire wreq_free;
  wire request_any;
  wire request_load;

  assign wreq_free = ~wreq_valid_reg | m_wreq_ready;
  assign request_load = wreq_free & request_any;

  // REQUEST PICK
  wire [WRITE_TRACKERS-1:0] request_grant;
  wire [WT_INDEX_WIDTH-1:0] request_index;

  iocb_rr_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP),
      .INDEX_WIDTH(WT_INDEX_WIDTH)
  ) u_request_picker (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(request_load),
      .grant(request_grant),
      .valid(request_any),
      .index(request_index)
  );

  // REQUEST FIELDS
  reg [LINE_ADDR_WIDTH-1:0] request_line;
  reg [IOCB_HOME_WIDTH-1:0] request_home;
  reg [IOCB_ATTR_WIDTH-1:0] request_attr;
  reg request_full;
  reg request_retry;
  integer request_select;

  always @* begin
    request_line  = {LINE_ADDR_WIDTH{1'b0}};
    request_home  = {IOCB_HOME_WIDTH{1'b0}};
    request_attr  = {IOCB_ATTR_WIDTH{1'b0}};
    request_full  = 1'b0;
    request_retry = 1'b0;
    for (
        request_select = 0; request_select < WRITE_TRACKERS; request_select = request_select + 1
    ) begin
      request_line = request_line |
          (line_flat[request_select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
           {LINE_ADDR_WIDTH{request_grant[request_select]}});
      request_home = request_home |
          (home_flat[request_select*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] &
           {IOCB_HOME_WIDTH{request_grant[request_select]}});
      request_attr = request_attr |
          (attr_flat[request_select*IOCB_ATTR_WIDTH+:IOCB_ATTR_WIDTH] &
           {IOCB_ATTR_WIDTH{request_grant[request_select]}});
      request_full = request_full | (full[request_select] & request_grant[request_select]);
      request_retry = request_retry |
          (request_allow_retry[request_select] & request_grant[request_select]);
    end
  end

  // REQUEST REGISTER
  reg [IOCB_FAB_OPCODE_WIDTH-1:0] wreq_opcode_reg;
  reg [IOCB_HOME_WIDTH-1:0] wreq_home_reg;
  reg [LINE_ADDR_WIDTH-1:0] wreq_line_reg;
  reg [IOCB_ATTR_WIDTH-1:0] wreq_attr_reg;
  reg wreq_allow_retry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wreq_valid_reg <= 1'b0;
      wreq_index_reg <= {WT_INDEX_WIDTH{1'b0}};
    end else if (wreq_free) begin
      wreq_valid_reg <= request_any;
      wreq_index_reg <= request_index;
    end
  end

  always @(posedge clk) begin
    if (request_load) begin
      wreq_opcode_reg <= request_full ? IOCB_REQ_OWN_NODATA : IOCB_REQ_OWN_DATA;
      wreq_home_reg <= request_home;
      wreq_line_reg <= request_line;
      wreq_attr_reg <= request_attr;
      wreq_allow_retry_reg <= request_retry;
    end
  end

  // OUTPUTS
  assign send_onehot = request_grant & {WRITE_TRACKERS{request_load}};
  assign m_wreq_valid = wreq_valid_reg;
  assign m_wreq_opcode = wreq_opcode_reg;
  assign m_wreq_index = wreq_index_reg;
  assign m_wreq_home = wreq_home_reg;
  assign m_wreq_line = wreq_line_reg;
  assign m_wreq_attr = wreq_attr_reg;
  assign m_wreq_allow_retry = wreq_allow_retry_reg;

endmodule
