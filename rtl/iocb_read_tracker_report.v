// Error report pick and atomic results of the read trackers.
module iocb_read_tracker_report #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256
) (
    clk,
    rst_n,
    err_read,
    err_poison,
    err_timeout,
    line_flat,
    id_flat,
    tag_flat,
    report_read,
    report_poison,
    report_timeout,
    err_valid,
    err_type,
    err_line,
    err_id,
    err_tag,
    rt_alloc_valid,
    rt_alloc_index,
    rt_alloc_wt_index,
    rt_resp_flat,
    atomic_done,
    atomic_done_taken,
    m_atomic_done_valid,
    m_atomic_done_ready,
    m_atomic_done_index,
    m_atomic_done_resp
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire [READ_TRACKERS-1:0] err_read;
  input wire [READ_TRACKERS-1:0] err_poison;
  input wire [READ_TRACKERS-1:0] err_timeout;
  input wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [READ_TRACKERS*ID_WIDTH-1:0] id_flat;
  input wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;
  output wire [READ_TRACKERS-1:0] report_read;
  output wire [READ_TRACKERS-1:0] report_poison;
  output wire [READ_TRACKERS-1:0] report_timeout;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;
  input wire rt_alloc_valid;
  input wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  input wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;
  input wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  input wire [READ_TRACKERS-1:0] atomic_done;
  output wire [READ_TRACKERS-1:0] atomic_done_taken;
  output wire m_atomic_done_valid;
  input wire m_atomic_done_ready;
  output wire [WT_INDEX_WIDTH-1:0] m_atomic_done_index;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_atomic_done_resp;

  // ERROR REPORTS
  // A flag holds its tracker until it is picked, and the picked tracker is
  // read in the next cycle. A tracker that finishes then cannot be handed
  // out again for two more cycles, so its line, ID and tag still hold.
  wire [READ_TRACKERS-1:0] report_grant;
  wire report_any;
  wire report_is_read;
  wire report_is_poison;
  reg pick_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] pick_type_reg;
  reg [READ_TRACKERS-1:0] pick_onehot_reg;

  iocb_priority_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_report_picker (
      .request(err_read | err_poison | err_timeout),
      .grant  (report_grant),
      .valid  (report_any)
  );

  assign report_is_read = |(report_grant & err_read);
  assign report_is_poison = ~report_is_read & (|(report_grant & err_poison));
  assign report_read = report_grant & {READ_TRACKERS{report_is_read}};
  assign report_poison = report_grant & {READ_TRACKERS{report_is_poison}};
  assign report_timeout = report_grant & {READ_TRACKERS{~report_is_read & ~report_is_poison}};

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg  <= 1'b0;
      pick_type_reg   <= IOCB_ERR_READ;
      pick_onehot_reg <= {READ_TRACKERS{1'b0}};
    end else begin
      pick_valid_reg  <= report_any;
      pick_onehot_reg <= report_grant;
      if (report_is_read) begin
        pick_type_reg <= IOCB_ERR_READ;
      end else if (report_is_poison) begin
        pick_type_reg <= IOCB_ERR_POISON_IN;
      end else begin
        pick_type_reg <= IOCB_ERR_READ_TIMEOUT;
      end
    end
  end

  // REPORT FIELDS
  reg [LINE_ADDR_WIDTH-1:0] pick_line;
  reg [ID_WIDTH-1:0] pick_id;
  reg [IOCB_TAG_WIDTH-1:0] pick_tag;
  reg err_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] err_type_reg;
  reg [LINE_ADDR_WIDTH-1:0] err_line_reg;
  reg [ID_WIDTH-1:0] err_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] err_tag_reg;
  integer select;

  always @* begin
    pick_line = {LINE_ADDR_WIDTH{1'b0}};
    pick_id = {ID_WIDTH{1'b0}};
    pick_tag = {IOCB_TAG_WIDTH{1'b0}};
    for (select = 0; select < READ_TRACKERS; select = select + 1) begin
      pick_line = pick_line | (line_flat[select*LINE_ADDR_WIDTH+:LINE_ADDR_WIDTH] &
          {LINE_ADDR_WIDTH{pick_onehot_reg[select]}});
      pick_id = pick_id | (id_flat[select*ID_WIDTH+:ID_WIDTH] &
          {ID_WIDTH{pick_onehot_reg[select]}});
      pick_tag = pick_tag | (tag_flat[select*IOCB_TAG_WIDTH+:IOCB_TAG_WIDTH] &
          {IOCB_TAG_WIDTH{pick_onehot_reg[select]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_type_reg  <= IOCB_ERR_READ;
    end else begin
      err_valid_reg <= pick_valid_reg;
      err_type_reg  <= pick_type_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      err_line_reg <= pick_line;
      err_id_reg   <= pick_id;
      err_tag_reg  <= pick_tag;
    end
  end

  // ATOMIC RESULTS
  // One result or timeout per cycle goes to the write tracker, which retires
  // the atomic through its retire port.
  reg [WT_INDEX_WIDTH-1:0] partner_reg[0:READ_TRACKERS-1];
  reg done_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] done_index_reg;
  reg [IOCB_AXI_RESP_WIDTH-1:0] done_resp_reg;
  wire [READ_TRACKERS-1:0] done_grant;
  wire done_any;
  wire done_load;
  wire [RT_INDEX_WIDTH-1:0] done_pick;

  always @(posedge clk) begin
    if (rt_alloc_valid) begin
      partner_reg[rt_alloc_index] <= rt_alloc_wt_index;
    end
  end

  iocb_priority_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_done_picker (
      .request(atomic_done),
      .grant  (done_grant),
      .valid  (done_any)
  );

  iocb_onehot_encoder #(
      .N(READ_TRACKERS)
  ) u_done_encoder (
      .onehot(done_grant),
      .index (done_pick)
  );

  assign done_load = done_any & (~done_valid_reg | m_atomic_done_ready);
  assign atomic_done_taken = done_grant & {READ_TRACKERS{done_load}};

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_index_reg <= {WT_INDEX_WIDTH{1'b0}};
      done_resp_reg  <= IOCB_RESP_OKAY;
    end else if (~done_valid_reg | m_atomic_done_ready) begin
      done_valid_reg <= done_any;
      if (done_any) begin
        done_index_reg <= partner_reg[done_pick];
        done_resp_reg  <= rt_resp_flat[done_pick*IOCB_AXI_RESP_WIDTH+:IOCB_AXI_RESP_WIDTH];
      end
    end
  end

  // OUTPUTS
  assign err_valid = err_valid_reg;
  assign err_type = err_type_reg;
  assign err_line = err_line_reg;
  assign err_id = err_id_reg;
  assign err_tag = err_tag_reg;
  assign m_atomic_done_valid = done_valid_reg;
  assign m_atomic_done_index = done_index_reg;
  assign m_atomic_done_resp = done_resp_reg;

endmodule
