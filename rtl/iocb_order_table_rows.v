// Row reductions of the ordering table: unlink select and compare answers.
module iocb_order_table_rows #(
    parameter WRITE_TRACKERS = 128
) (
    unlink_onehot,
    entry_pred_valid,
    entry_pred_index,
    entry_pred_stamp,
    entry_pred_aged,
    entry_succ_valid,
    entry_succ_index,
    entry_succ_chainable,
    entry_tail,
    entry_write_found_valid,
    entry_write_found_index,
    entry_write_found_stamp,
    entry_write_found_aged,
    entry_read_found_wait_valid,
    entry_read_found_wait_index,
    entry_read_found_line_valid,
    entry_read_found_line_index,
    entry_read_wait_answer,
    entry_read_wait_answer_leaving,
    entry_read_line_answer,
    entry_read_line_answer_leaving,
    unlink_pred_valid,
    unlink_pred_index,
    unlink_pred_stamp,
    unlink_pred_aged,
    unlink_succ_valid,
    unlink_succ_index,
    unlink_succ_chainable,
    unlink_tail,
    write_found_valid,
    write_found_index,
    write_found_stamp,
    write_found_aged,
    read_found_wait_valid,
    read_found_wait_index,
    read_found_line_valid,
    read_found_line_index,
    read_wait_answer,
    read_wait_answer_leaving,
    read_line_answer,
    read_line_answer_leaving
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam LISTS = 3;
  localparam LIST_INDEX_WIDTH = LISTS * WT_INDEX_WIDTH;
  localparam LIST_STAMP_WIDTH = LISTS * IOCB_STAMP_WIDTH;

  input wire [WRITE_TRACKERS-1:0] unlink_onehot;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_valid;
  input wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_pred_index;
  input wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_pred_stamp;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_pred_aged;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_valid;
  input wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_succ_index;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_succ_chainable;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_tail;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_valid;
  input wire [WRITE_TRACKERS*LIST_INDEX_WIDTH-1:0] entry_write_found_index;
  input wire [WRITE_TRACKERS*LIST_STAMP_WIDTH-1:0] entry_write_found_stamp;
  input wire [WRITE_TRACKERS*LISTS-1:0] entry_write_found_aged;
  input wire [WRITE_TRACKERS-1:0] entry_read_found_wait_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_wait_index;
  input wire [WRITE_TRACKERS-1:0] entry_read_found_line_valid;
  input wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] entry_read_found_line_index;
  input wire [WRITE_TRACKERS-1:0] entry_read_wait_answer;
  input wire [WRITE_TRACKERS-1:0] entry_read_wait_answer_leaving;
  input wire [WRITE_TRACKERS-1:0] entry_read_line_answer;
  input wire [WRITE_TRACKERS-1:0] entry_read_line_answer_leaving;
  output reg [LISTS-1:0] unlink_pred_valid;
  output reg [LIST_INDEX_WIDTH-1:0] unlink_pred_index;
  output reg [LIST_STAMP_WIDTH-1:0] unlink_pred_stamp;
  output reg [LISTS-1:0] unlink_pred_aged;
  output reg [LISTS-1:0] unlink_succ_valid;
  output reg [LIST_INDEX_WIDTH-1:0] unlink_succ_index;
  output reg [LISTS-1:0] unlink_succ_chainable;
  output reg [LISTS-1:0] unlink_tail;
  output reg [LISTS-1:0] write_found_valid;
  output reg [LIST_INDEX_WIDTH-1:0] write_found_index;
  output reg [LIST_STAMP_WIDTH-1:0] write_found_stamp;
  output reg [LISTS-1:0] write_found_aged;
  output wire read_found_wait_valid;
  output reg [WT_INDEX_WIDTH-1:0] read_found_wait_index;
  output wire read_found_line_valid;
  output reg [WT_INDEX_WIDTH-1:0] read_found_line_index;
  output wire read_wait_answer;
  output wire read_wait_answer_leaving;
  output wire read_line_answer;
  output wire read_line_answer_leaving;

  // UNLINK SELECT
  integer unlink_row;

  always @* begin
    unlink_pred_valid = {LISTS{1'b0}};
    unlink_pred_index = {LIST_INDEX_WIDTH{1'b0}};
    unlink_pred_stamp = {LIST_STAMP_WIDTH{1'b0}};
    unlink_pred_aged = {LISTS{1'b0}};
    unlink_succ_valid = {LISTS{1'b0}};
    unlink_succ_index = {LIST_INDEX_WIDTH{1'b0}};
    unlink_succ_chainable = {LISTS{1'b0}};
    unlink_tail = {LISTS{1'b0}};

    for (unlink_row = 0; unlink_row < WRITE_TRACKERS; unlink_row = unlink_row + 1) begin
      unlink_pred_valid = unlink_pred_valid |
          ({LISTS{unlink_onehot[unlink_row]}} & entry_pred_valid[unlink_row*LISTS+:LISTS]);
      unlink_pred_index = unlink_pred_index |
          ({LIST_INDEX_WIDTH{unlink_onehot[unlink_row]}} &
           entry_pred_index[unlink_row*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]);
      unlink_pred_stamp = unlink_pred_stamp |
          ({LIST_STAMP_WIDTH{unlink_onehot[unlink_row]}} &
           entry_pred_stamp[unlink_row*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH]);
      unlink_pred_aged = unlink_pred_aged |
          ({LISTS{unlink_onehot[unlink_row]}} & entry_pred_aged[unlink_row*LISTS+:LISTS]);
      unlink_succ_valid = unlink_succ_valid |
          ({LISTS{unlink_onehot[unlink_row]}} & entry_succ_valid[unlink_row*LISTS+:LISTS]);
      unlink_succ_index = unlink_succ_index |
          ({LIST_INDEX_WIDTH{unlink_onehot[unlink_row]}} &
           entry_succ_index[unlink_row*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH]);
      unlink_succ_chainable = unlink_succ_chainable |
          ({LISTS{unlink_onehot[unlink_row]}} & entry_succ_chainable[unlink_row*LISTS+:LISTS]);
      unlink_tail = unlink_tail |
          ({LISTS{unlink_onehot[unlink_row]}} & entry_tail[unlink_row*LISTS+:LISTS]);
    end
  end

  // WRITE ANSWERS
  integer write_row;

  always @* begin
    write_found_valid = {LISTS{1'b0}};
    write_found_index = {LIST_INDEX_WIDTH{1'b0}};
    write_found_stamp = {LIST_STAMP_WIDTH{1'b0}};
    write_found_aged  = {LISTS{1'b0}};

    for (write_row = 0; write_row < WRITE_TRACKERS; write_row = write_row + 1) begin
      write_found_valid = write_found_valid | entry_write_found_valid[write_row*LISTS+:LISTS];
      write_found_index = write_found_index |
          entry_write_found_index[write_row*LIST_INDEX_WIDTH+:LIST_INDEX_WIDTH];
      write_found_stamp = write_found_stamp |
          entry_write_found_stamp[write_row*LIST_STAMP_WIDTH+:LIST_STAMP_WIDTH];
      write_found_aged = write_found_aged | entry_write_found_aged[write_row*LISTS+:LISTS];
    end
  end

  // READ ANSWERS
  integer read_row;

  assign read_wait_answer = |entry_read_wait_answer;
  assign read_wait_answer_leaving = |entry_read_wait_answer_leaving;
  assign read_line_answer = |entry_read_line_answer;
  assign read_line_answer_leaving = |entry_read_line_answer_leaving;

  assign read_found_wait_valid = |entry_read_found_wait_valid;
  assign read_found_line_valid = |entry_read_found_line_valid;

  always @* begin
    read_found_wait_index = {WT_INDEX_WIDTH{1'b0}};
    read_found_line_index = {WT_INDEX_WIDTH{1'b0}};

    for (read_row = 0; read_row < WRITE_TRACKERS; read_row = read_row + 1) begin
      read_found_wait_index = read_found_wait_index |
          entry_read_found_wait_index[read_row*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
      read_found_line_index = read_found_line_index |
          entry_read_found_line_index[read_row*WT_INDEX_WIDTH+:WT_INDEX_WIDTH];
    end
  end

endmodule
