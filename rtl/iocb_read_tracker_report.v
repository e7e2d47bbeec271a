// Error report pick and atomic results of the read trackers.
module iocb_read_tracker_report #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS  = 256
) (
    clk,
    rst_n,
    err_read,
    err_poison,
    err_timeout,
    report_read,
    report_poison,
    report_timeout,
    err_valid,
    err_type,
    err_index,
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
  output wire [READ_TRACKERS-1:0] report_read;
  output wire [READ_TRACKERS-1:0] report_poison;
  output wire [READ_TRACKERS-1:0] report_timeout;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [RT_INDEX_WIDTH-1:0] err_index;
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
  // Pending reports keep their tracker from being freed, so the error unit
  // still finds its line, ID and tag.
  wire [READ_TRACKERS-1:0] report_grant;
  wire report_any;
  wire [RT_INDEX_WIDTH-1:0] report_index;
  wire report_is_read;
  wire report_is_poison;
  reg err_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] err_type_reg;
  reg [RT_INDEX_WIDTH-1:0] err_index_reg;

  iocb_priority_picker #(
      .N(READ_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_report_picker (
      .request(err_read | err_poison | err_timeout),
      .grant  (report_grant),
      .valid  (report_any)
  );

  iocb_onehot_encoder #(
      .N(READ_TRACKERS)
  ) u_report_encoder (
      .onehot(report_grant),
      .index (report_index)
  );

  assign report_is_read = |(report_grant & err_read);
  assign report_is_poison = ~report_is_read & (|(report_grant & err_poison));
  assign report_read = report_grant & {READ_TRACKERS{report_is_read}};
  assign report_poison = report_grant & {READ_TRACKERS{report_is_poison}};
  assign report_timeout = report_grant & {READ_TRACKERS{~report_is_read & ~report_is_poison}};

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_type_reg  <= IOCB_ERR_READ;
      err_index_reg <= {RT_INDEX_WIDTH{1'b0}};
    end else begin
      err_valid_reg <= report_any;
      err_index_reg <= report_index;
      if (report_is_read) begin
        err_type_reg <= IOCB_ERR_READ;
      end else if (report_is_poison) begin
        err_type_reg <= IOCB_ERR_POISON_IN;
      end else begin
        err_type_reg <= IOCB_ERR_READ_TIMEOUT;
      end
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
  assign err_index = err_index_reg;
  assign m_atomic_done_valid = done_valid_reg;
  assign m_atomic_done_index = done_index_reg;
  assign m_atomic_done_resp = done_resp_reg;

endmodule
