// Flop-based first-word fall-through FIFO.

module iocb_fifo #(
    parameter WIDTH       = 8,
    parameter DEPTH       = 4,                 // at least 2
    parameter COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [COUNT_WIDTH-1:0] count
);

  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam integer LAST_SLOT_VALUE = DEPTH - 1;
  localparam integer FULL_COUNT_VALUE = DEPTH;
  localparam [POINTER_WIDTH-1:0] LAST_SLOT = LAST_SLOT_VALUE[POINTER_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = FULL_COUNT_VALUE[COUNT_WIDTH-1:0];

  // STATE
  reg  [        WIDTH-1:0] storage_reg        [0:DEPTH-1];
  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] write_pointer_next;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_next;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  COUNT_WIDTH-1:0] count_next;
  reg                      s_ready_reg;
  reg                      m_valid_reg;

  wire                     push;
  wire                     pop;

  assign push = s_valid & s_ready_reg;
  assign pop  = m_valid_reg & m_ready;

  // POINTERS
  always @* begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;

    if (push) begin
      if (write_pointer_reg == LAST_SLOT) begin
        write_pointer_next = {POINTER_WIDTH{1'b0}};
      end else begin
        write_pointer_next = write_pointer_reg + 1'b1;
      end
    end

    if (pop) begin
      if (read_pointer_reg == LAST_SLOT) begin
        read_pointer_next = {POINTER_WIDTH{1'b0}};
      end else begin
        read_pointer_next = read_pointer_reg + 1'b1;
      end
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
      s_ready_reg       <= 1'b0;
      m_valid_reg       <= 1'b0;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
      s_ready_reg       <= count_next != FULL_COUNT;
      m_valid_reg       <= count_next != {COUNT_WIDTH{1'b0}};
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      storage_reg[write_pointer_reg] <= s_data;
    end
  end

  // OUTPUTS
  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = storage_reg[read_pointer_reg];
  assign count   = count_reg;

endmodule
