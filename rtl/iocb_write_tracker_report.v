// Error reports and error event counts of the write trackers.
module iocb_write_tracker_report #(
    parameter LINE_ADDR_WIDTH = 42,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    err_grant,
    err_poison_in,
    err_poison_out,
    err_completion,
    err_timeout,
    err_protocol,
    err_protocol_data,
    line_flat,
    id_flat,
    tag_flat,
    report_grant,
    report_poison_in,
    report_poison_out,
    report_completion,
    report_timeout,
    report_protocol,
    report_protocol_data,
    err_valid,
    err_type,
    err_line,
    err_id,
    err_tag,
    err_counts
);

  `include "iocb_defs.vh"

  localparam EVENT_COUNT_WIDTH = $clog2(WRITE_TRACKERS + 1);
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);  // two protocol events per tracker
  localparam PICK_GROUP = 16;

  input wire clk;
  input wire rst_n;
  input wire [WRITE_TRACKERS-1:0] err_grant;
  input wire [WRITE_TRACKERS-1:0] err_poison_in;
  input wire [WRITE_TRACKERS-1:0] err_poison_out;
  input wire [WRITE_TRACKERS-1:0] err_completion;
  input wire [WRITE_TRACKERS-1:0] err_timeout;
  input wire [WRITE_TRACKERS-1:0] err_protocol;
  input wire [WRITE_TRACKERS-1:0] err_protocol_data;
  input wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] line_flat;
  input wire [WRITE_TRACKERS*ID_WIDTH-1:0] id_flat;
  input wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] tag_flat;
  output wire [WRITE_TRACKERS-1:0] report_grant;
  output wire [WRITE_TRACKERS-1:0] report_poison_in;
  output wire [WRITE_TRACKERS-1:0] report_poison_out;
  output wire [WRITE_TRACKERS-1:0] report_completion;
  output wire [WRITE_TRACKERS-1:0] report_timeout;
  output wire [WRITE_TRACKERS-1:0] report_protocol;
  output wire [WRITE_TRACKERS-1:0] report_protocol_data;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [LINE_ADDR_WIDTH-1:0] err_line;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;
  output wire [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] err_counts;

  wire report_any;
  wire report_is_grant;
  wire report_is_poison_in;
  wire report_is_poison_out;
  wire report_is_completion;
  wire report_is_timeout;

  // ERROR REPORTS
  // The error flags are the entries' error events, registered, and last one
  // cycle. One flagged tracker is picked for the log and the others are
  // only counted. A report never queues, so count, status and log move
  // together.
  wire [WRITE_TRACKERS-1:0] report_pick;
  reg pick_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] pick_type_reg;
  reg [WRITE_TRACKERS-1:0] pick_onehot_reg;

  iocb_priority_picker #(
      .N(WRITE_TRACKERS),
      .GROUP(PICK_GROUP)
  ) u_report_picker (
      .request(err_grant | err_poison_in | err_poison_out | err_completion | err_timeout |
               err_protocol | err_protocol_data),
      .grant(report_pick),
      .valid(report_any)
  );

  assign report_is_grant = |(report_pick & err_grant);
  assign report_is_poison_in = ~report_is_grant & (|(report_pick & err_poison_in));
  assign report_is_poison_out = ~report_is_grant & ~report_is_poison_in &
      (|(report_pick & err_poison_out));
  assign report_is_completion = ~report_is_grant & ~report_is_poison_in & ~report_is_poison_out &
      (|(report_pick & err_completion));
  assign report_is_timeout = ~report_is_grant & ~report_is_poison_in & ~report_is_poison_out &
      ~report_is_completion & (|(report_pick & err_timeout));

  assign report_grant = err_grant;
  assign report_poison_in = err_poison_in;
  assign report_poison_out = err_poison_out;
  assign report_completion = err_completion;
  assign report_timeout = err_timeout;
  assign report_protocol = err_protocol;
  assign report_protocol_data = err_protocol_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg  <= 1'b0;
      pick_type_reg   <= IOCB_ERR_GRANT;
      pick_onehot_reg <= {WRITE_TRACKERS{1'b0}};
    end else begin
      pick_valid_reg  <= report_any;
      pick_onehot_reg <= report_pick;
      if (report_is_grant) begin
        pick_type_reg <= IOCB_ERR_GRANT;
      end else if (report_is_poison_in) begin
        pick_type_reg <= IOCB_ERR_POISON_IN;
      end else if (report_is_poison_out) begin
        pick_type_reg <= IOCB_ERR_POISON_OUT;
      end else if (report_is_completion) begin
        pick_type_reg <= IOCB_ERR_COMPLETION;
      end else if (report_is_timeout) begin
        pick_type_reg <= IOCB_ERR_WRITE_TIMEOUT;
      end else begin
        pick_type_reg <= IOCB_ERR_PROTOCOL;
      end
    end
  end

  // REPORT FIELDS
  // The picked tracker is read one cycle after its flag. It may finish in
  // that cycle, but the free list cannot hand it out for two more cycles, so
  // its line, ID and tag still hold. A protocol error reports zero fields,
  // because the message that caused it carries no line.
  reg [LINE_ADDR_WIDTH-1:0] pick_line;
  reg [ID_WIDTH-1:0] pick_id;
  reg [IOCB_TAG_WIDTH-1:0] pick_tag;
  reg err_valid_reg;
  reg [IOCB_ERR_TYPE_WIDTH-1:0] err_type_reg;
  reg [LINE_ADDR_WIDTH-1:0] err_line_reg;
  reg [ID_WIDTH-1:0] err_id_reg;
  reg [IOCB_TAG_WIDTH-1:0] err_tag_reg;
  wire pick_has_fields;
  integer select;

  assign pick_has_fields = pick_type_reg != IOCB_ERR_PROTOCOL;

  always @* begin
    pick_line = {LINE_ADDR_WIDTH{1'b0}};
    pick_id = {ID_WIDTH{1'b0}};
    pick_tag = {IOCB_TAG_WIDTH{1'b0}};
    for (select = 0; select < WRITE_TRACKERS; select = select + 1) begin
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
      err_type_reg  <= IOCB_ERR_GRANT;
    end else begin
      err_valid_reg <= pick_valid_reg;
      err_type_reg  <= pick_type_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      err_line_reg <= pick_line & {LINE_ADDR_WIDTH{pick_has_fields}};
      err_id_reg   <= pick_id & {ID_WIDTH{pick_has_fields}};
      err_tag_reg  <= pick_tag & {IOCB_TAG_WIDTH{pick_has_fields}};
    end
  end

  // ERROR COUNTS
  // The flags are counted in the two stages of the population count, so
  // the counts reach the error unit with the report.
  wire [EVENT_COUNT_WIDTH-1:0] grant_count;
  wire [EVENT_COUNT_WIDTH-1:0] poison_in_count;
  wire [EVENT_COUNT_WIDTH-1:0] poison_out_count;
  wire [EVENT_COUNT_WIDTH-1:0] completion_count;
  wire [EVENT_COUNT_WIDTH-1:0] timeout_count;
  wire [WT_COUNT_WIDTH-1:0] protocol_count;
  reg [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] counts_flat;

  iocb_popcount #(
      .N(WRITE_TRACKERS)
  ) u_grant_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (err_grant),
      .count(grant_count)
  );

  iocb_popcount #(
      .N(WRITE_TRACKERS)
  ) u_poison_in_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (err_poison_in),
      .count(poison_in_count)
  );

  iocb_popcount #(
      .N(WRITE_TRACKERS)
  ) u_poison_out_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (err_poison_out),
      .count(poison_out_count)
  );

  iocb_popcount #(
      .N(WRITE_TRACKERS)
  ) u_completion_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (err_completion),
      .count(completion_count)
  );

  iocb_popcount #(
      .N(WRITE_TRACKERS)
  ) u_timeout_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits (err_timeout),
      .count(timeout_count)
  );

  iocb_popcount #(
      .N(2 * WRITE_TRACKERS)
  ) u_protocol_count (
      .clk  (clk),
      .rst_n(rst_n),
      .bits ({err_protocol, err_protocol_data}),
      .count(protocol_count)
  );

  always @* begin
    counts_flat = {(IOCB_ERR_TYPES * WT_COUNT_WIDTH) {1'b0}};
    counts_flat[IOCB_ERR_GRANT*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = {1'b0, grant_count};
    counts_flat[IOCB_ERR_POISON_IN*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = {1'b0, poison_in_count};
    counts_flat[IOCB_ERR_POISON_OUT*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = {1'b0, poison_out_count};
    counts_flat[IOCB_ERR_COMPLETION*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = {1'b0, completion_count};
    counts_flat[IOCB_ERR_WRITE_TIMEOUT*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = {1'b0, timeout_count};
    counts_flat[IOCB_ERR_PROTOCOL*WT_COUNT_WIDTH+:WT_COUNT_WIDTH] = protocol_count;
  end

  // OUTPUTS
  assign err_valid  = err_valid_reg;
  assign err_type   = err_type_reg;
  assign err_line   = err_line_reg;
  assign err_id     = err_id_reg;
  assign err_tag    = err_tag_reg;
  assign err_counts = counts_flat;

endmodule
