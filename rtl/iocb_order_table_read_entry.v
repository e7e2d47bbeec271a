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
    alloc_may_issue,
    alloc_order_point,
    unlink_valid,
    unlink_index,
    unlink_pred_valid,
    unlink_pred_index,
    id,
    tag,
    may_issue,
    may_issue_stored,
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
  input wire free_valid;
  input wire free_select;  // rt_free_index names this row
  input wire alloc_valid;
  input wire [ID_WIDTH-1:0] alloc_id;
  input wire [IOCB_TAG_WIDTH-1:0] alloc_tag;
  input wire alloc_relaxed;
  input wire alloc_ido;
  input wire alloc_wait_valid;
  input wire [WT_INDEX_WIDTH-1:0] alloc_wait_index;
  input wire alloc_line_valid;
  input wire [WT_INDEX_WIDTH-1:0] alloc_line_index;
  input wire alloc_may_issue;
  input wire alloc_order_point;
  input wire unlink_valid;
  input wire [WT_INDEX_WIDTH-1:0] unlink_index;
  input wire [LISTS-1:0] unlink_pred_valid;
  input wire [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  output wire [ID_WIDTH-1:0] id;
  output wire [IOCB_TAG_WIDTH-1:0] tag;
  output wire may_issue;
  output wire may_issue_stored;  // without the allocation bypass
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

  reg active_next;
  reg relaxed_next;
  reg ido_next;
  reg wait_valid_next;
  reg [WT_INDEX_WIDTH-1:0] wait_index_next;
  reg line_valid_next;
  reg [WT_INDEX_WIDTH-1:0] line_index_next;

  wire head;
  wire allocating;
  wire wait_leaving;
  wire line_leaving;
  wire wait_open;
  wire line_open;
  wire may_issue_now;
  wire order_point_now;

  assign head = free_valid && free_select;
  assign allocating = alloc_valid && head;
  assign wait_leaving = unlink_valid && wait_valid_reg && wait_index_reg == unlink_index;
  assign line_leaving = unlink_valid && line_valid_reg && line_index_reg == unlink_index;
  assign wait_open = !wait_leaving ? wait_valid_reg :
      ido_reg ? unlink_pred_valid[LIST_TAG] : unlink_pred_valid[LIST_ID];
  assign line_open = line_leaving ? unlink_pred_valid[LIST_LINE] : line_valid_reg;

  // POINTER STEPS
  always @* begin
    active_next = active_reg;
    relaxed_next = relaxed_reg;
    ido_next = ido_reg;
    wait_valid_next = wait_open;
    wait_index_next = wait_index_reg;
    line_valid_next = line_open;
    line_index_next = line_index_reg;

    if (wait_leaving) begin
      wait_index_next = ido_reg ? unlink_pred_index[LIST_TAG*WT_INDEX_WIDTH+:WT_INDEX_WIDTH] :
          unlink_pred_index[LIST_ID*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end
    if (line_leaving) begin
      line_index_next = unlink_pred_index[LIST_LINE*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end

    if (allocating) begin
      active_next = 1'b1;
      relaxed_next = alloc_relaxed;
      ido_next = alloc_ido;
      wait_valid_next = alloc_wait_valid;
      wait_index_next = alloc_wait_index;
      line_valid_next = alloc_line_valid;
      line_index_next = alloc_line_index;
    end else if (head) begin
      // A tracker at the head of the free list holds no read.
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
    end else begin
      active_reg <= active_next;
      if (allocating) begin
        id_reg  <= alloc_id;
        tag_reg <= alloc_tag;
      end
      relaxed_reg <= relaxed_next;
      ido_reg <= ido_next;
      wait_valid_reg <= wait_valid_next;
      line_valid_reg <= line_valid_next;
    end
  end

  always @(posedge clk) begin
    wait_index_reg <= wait_index_next;
    line_index_reg <= line_index_next;
  end

  // OUTPUTS
  // The write unlinked in this cycle retired one cycle earlier, so its
  // unlink is forwarded here. In the allocation cycle the new read's bits
  // come from the link stage, so the read tracker can send an idle read at
  // once.
  assign may_issue_now = active_reg && !line_open;
  assign order_point_now = active_reg && (relaxed_reg || !wait_open);

  assign id = id_reg;
  assign tag = tag_reg;
  assign may_issue = allocating ? alloc_may_issue : may_issue_now;
  assign may_issue_stored = may_issue_now;
  assign order_point = allocating ? alloc_order_point : order_point_now;

endmodule
