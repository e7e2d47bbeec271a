// Round-robin pick of write trackers whose grant must be acknowledged.
module iocb_write_tracker_ack #(
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    pending,
    home_flat,
    taken,
    m_ack_valid,
    m_ack_ready,
    m_ack_index,
    m_ack_home
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] pending;
  input wire [WRITE_TRACKERS*IOCB_HOME_WIDTH-1:0] home_flat;
  output wire [WRITE_TRACKERS-1:0] taken;
  output wire m_ack_valid;
  input wire m_ack_ready;
  output wire [WT_INDEX_WIDTH-1:0] m_ack_index;
  output wire [IOCB_HOME_WIDTH-1:0] m_ack_home;

  // ACK PICK
  reg ack_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] ack_index_reg;
  wire ack_free;
  wire ack_any;
  wire ack_load;

  assign ack_free = ~ack_valid_reg | m_ack_ready;
  assign ack_load = ack_free & ack_any;

  // GRANT ACKNOWLEDGEMENT
  // Round robin over trackers with a grant to acknowledge. A tracker is not
  // freed before its acknowledgement has left this register.
  reg [WRITE_TRACKERS-1:0] ack_above_reg;
  reg [IOCB_HOME_WIDTH-1:0] ack_home_reg;
  reg [IOCB_HOME_WIDTH-1:0] ack_home;
  wire [WRITE_TRACKERS-1:0] ack_grant;
  wire [WRITE_TRACKERS-1:0] ack_upper_grant;
  wire [WRITE_TRACKERS-1:0] ack_lower_grant;
  wire ack_upper_valid;
  wire [WT_INDEX_WIDTH-1:0] ack_index;
  integer ack_select;

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_ack_upper_picker (
      .request(pending & ack_above_reg),
      .grant(ack_upper_grant),
      .valid(ack_upper_valid)
  );

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_ack_lower_picker (
      .request(pending),
      .grant(ack_lower_grant),
      .valid(ack_any)
  );

  assign ack_grant = ack_upper_valid ? ack_upper_grant : ack_lower_grant;

  iocb_onehot_encoder #(
      .N(WRITE_TRACKERS)
  ) u_ack_encoder (
      .onehot(ack_grant),
      .index(ack_index)
  );

  always @* begin
    ack_home = {IOCB_HOME_WIDTH{1'b0}};
    for (ack_select = 0; ack_select < WRITE_TRACKERS; ack_select = ack_select + 1) begin
      ack_home = ack_home | (home_flat[ack_select*IOCB_HOME_WIDTH+:IOCB_HOME_WIDTH] &
          {IOCB_HOME_WIDTH{ack_grant[ack_select]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_valid_reg <= 1'b0;
      ack_above_reg <= {WRITE_TRACKERS{1'b1}};
      ack_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      ack_home_reg <= {IOCB_HOME_WIDTH{1'b0}};
    end else if (ack_free) begin
      ack_valid_reg <= ack_any;
      if (ack_any) begin
        ack_above_reg <= {WRITE_TRACKERS{1'b1}} << ack_index << 1;
        ack_index_reg <= ack_index;
        ack_home_reg <= ack_home;
      end
    end
  end

  // OUTPUTS
  assign taken = ack_grant & {WRITE_TRACKERS{ack_load}};
  assign m_ack_valid = ack_valid_reg;
  assign m_ack_index = ack_index_reg;
  assign m_ack_home = ack_home_reg;

endmodule
