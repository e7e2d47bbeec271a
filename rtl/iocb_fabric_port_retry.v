// Retry lists of one request class, one list per home.
module iocb_fabric_port_retry #(
    parameter TRACKERS = 128
) (
    clk,
    rst_n,
    retry_valid,
    grant_valid,
    home,
    index,
    regrant_valid,
    regrant_index
);

  `include "iocb_defs.vh"

  localparam INDEX_WIDTH = $clog2(TRACKERS);
  localparam SPARE_WIDTH = $clog2(TRACKERS + 1);
  localparam HOMES = IOCB_HOMES_MAX;

  input wire clk;
  input wire rst_n;
  input wire retry_valid;
  input wire grant_valid;
  input wire [IOCB_HOME_WIDTH-1:0] home;
  input wire [INDEX_WIDTH-1:0] index;
  output wire regrant_valid;
  output wire [INDEX_WIDTH-1:0] regrant_index;

  // LISTS
  reg [INDEX_WIDTH-1:0] head_reg[0:HOMES-1];
  reg [INDEX_WIDTH-1:0] tail_reg[0:HOMES-1];
  reg [HOMES-1:0] waiting_reg;  // list not empty
  reg [SPARE_WIDTH-1:0] spare_reg[0:HOMES-1];  // credit grants that found no request
  reg [INDEX_WIDTH-1:0] next_reg[0:TRACKERS-1];

  reg regrant_valid_reg;
  reg [INDEX_WIDTH-1:0] regrant_index_reg;

  wire list_waiting;
  wire [INDEX_WIDTH-1:0] list_head;
  wire [INDEX_WIDTH-1:0] list_tail;
  wire [SPARE_WIDTH-1:0] list_spare;
  wire spare_available;
  wire take_spare;
  wire append;
  wire pop;
  wire bank;

  assign list_waiting = waiting_reg[home];
  assign list_head = head_reg[home];
  assign list_tail = tail_reg[home];
  assign list_spare = spare_reg[home];
  assign spare_available = list_spare != {SPARE_WIDTH{1'b0}};

  // OPERATION
  assign take_spare = retry_valid & spare_available;
  assign append = retry_valid & ~spare_available;
  assign pop = grant_valid & list_waiting;
  assign bank = grant_valid & ~list_waiting;

  // CONTROL STATE
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= {HOMES{1'b0}};
      for (entry = 0; entry < HOMES; entry = entry + 1) begin
        spare_reg[entry] <= {SPARE_WIDTH{1'b0}};
      end
      regrant_valid_reg <= 1'b0;
    end else begin
      if (append) begin
        waiting_reg[home] <= 1'b1;
      end
      if (pop && (list_head == list_tail)) begin
        waiting_reg[home] <= 1'b0;
      end

      if (take_spare) begin
        spare_reg[home] <= list_spare - 1'b1;
      end
      if (bank) begin
        spare_reg[home] <= list_spare + 1'b1;
      end

      regrant_valid_reg <= take_spare | pop;
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (append) begin
      tail_reg[home] <= index;
      if (list_waiting) begin
        next_reg[list_tail] <= index;
      end else begin
        head_reg[home] <= index;
      end
    end

    if (pop) begin
      head_reg[home] <= next_reg[list_head];
    end

    regrant_index_reg <= take_spare ? index : list_head;
  end

  assign regrant_valid = regrant_valid_reg;
  assign regrant_index = regrant_index_reg;

endmodule
