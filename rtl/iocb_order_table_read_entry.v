// Ordering pointers of one read tracker.
module iocb_order_table_read_entry #(
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128
) (
    clk,
    rst_n,
    free_valid,
    free_select,
    alloc_valid,
    alloc_id,
    alloc_tag,
    alloc_relaxed,
    alloc_ido,
    alloc_wait_valid,
    alloc_wait_index,
    alloc_line_valid,
    alloc_line_index,
    unlink_valid,
    unlink_index,
    unlink_pred_valid,
    unlink_pred_index,
    id,
    tag,
    may_issue,
    order_point
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_ID = 0;
  localparam LIST_TAG = 1;
  localparam LIST_LINE = 2;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;

  input wire clk;
  input wire rst_n;
  input wire free_valid;  // free-list head of the previous cycle
  input wire free_select;
  input wire alloc_valid;  // allocated in the previous cycle
  input wire [ID_WIDTH-1:0] alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] alloc_tag;
  input wire alloc_relaxed;
  input wire alloc_ido;
  input wire alloc_wait_valid;
  input wire [WT_INDEX_WIDTH-1:0] alloc_wait_index;
  input wire alloc_line_valid;
  input wire [WT_INDEX_WIDTH-1:0] alloc_line_index;
  input wire unlink_valid;
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire [LISTS-1:0] unlink_pred_valid;
  input wire [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  output wire [ID_WIDTH-1:0] id;
  output wire [IOCB_TAG_WIDTH-1:0] tag;
  output wire may_issue;
  output wire order_point;

  // STATE
  reg active_reg;
  reg [ID_WIDTH-1:0] id_reg;
  reg [IOCB_TAG_WIDTH-1:0] tag_reg;
  reg relaxed_reg;
  reg ido_reg;
  reg wait_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] wait_index_reg;
  reg line_valid_reg;
  reg [WT_INDEX_WIDTH-1:0] line_index_reg;
  reg may_issue_reg;
  reg order_point_reg;

  reg active_next;
  reg wait_valid_next;
  reg [WT_INDEX_WIDTH-1:0] wait_index_next;
  reg line_valid_next;
  reg [WT_INDEX_WIDTH-1:0] line_index_next;

  // The pointers of an allocation arrive one cycle after it, stepped past
  // the unlink that was pending then. The unlink pending now is applied to
  // them like to stored pointers.
  wire relaxed_next;
  wire ido_next;
  wire wait_valid_now;
  wire [WT_INDEX_WIDTH-1:0] wait_index_now;
  wire line_valid_now;
  wire [WT_INDEX_WIDTH-1:0] line_index_now;
  wire wait_leaving;
  wire line_leaving;

  assign relaxed_next = alloc_valid ? alloc_relaxed : relaxed_reg;
  assign ido_next = alloc_valid ? alloc_ido : ido_reg;
  assign wait_valid_now = alloc_valid ? alloc_wait_valid : wait_valid_reg;
  assign wait_index_now = alloc_valid ? alloc_wait_index : wait_index_reg;
  assign line_valid_now = alloc_valid ? alloc_line_valid : line_valid_reg;
  assign line_index_now = alloc_valid ? alloc_line_index : line_index_reg;
  assign wait_leaving = unlink_valid && wait_valid_now && wait_index_now == unlink_index;
  assign line_leaving = unlink_valid && line_valid_now && line_index_now == unlink_index;

  // POINTER STEPS
  always @* begin
    wait_valid_next = wait_valid_now;
    wait_index_next = wait_index_now;
    line_valid_next = line_valid_now;
    line_index_next = line_index_now;

    if (wait_leaving) begin
      wait_valid_next = ido_next ? unlink_pred_valid[LIST_TAG] : unlink_pred_valid[LIST_ID];
      wait_index_next = ido_next ? unlink_pred_index[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          unlink_pred_index[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end
    if (line_leaving) begin
      line_valid_next = unlink_pred_valid[LIST_LINE];
      line_index_next = unlink_pred_index[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end

    // A tracker at the head of the free list holds no read.
    active_next = active_reg;
    if (alloc_valid) begin
      active_next = 1'b1;
    end else if (free_valid && free_select) begin
      active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      id_reg <= {ID_WIDTH{1'b0}};
      tag_reg <= {IOCB_TAG_WIDTH{1'b0}};
      relaxed_reg <= 1'b0;
      ido_reg <= 1'b0;
      wait_valid_reg <= 1'b0;
      line_valid_reg <= 1'b0;
      may_issue_reg <= 1'b0;
      order_point_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
      if (alloc_valid) begin
        id_reg  <= alloc_id;
        tag_reg <= alloc_tag;
      end
      relaxed_reg <= relaxed_next;
      ido_reg <= ido_next;
      wait_valid_reg <= wait_valid_next;
      line_valid_reg <= line_valid_next;
      may_issue_reg <= active_next && !line_valid_next;
      order_point_reg <= active_next && (relaxed_next || !wait_valid_next);
    end
  end

  always @(posedge clk) begin
    wait_index_reg <= wait_index_next;
    line_index_reg <= line_index_next;
  end

  // OUTPUTS
  assign id = id_reg;
  assign tag = tag_reg;
  assign may_issue = may_issue_reg;
  assign order_point = order_point_reg;

endmodule
