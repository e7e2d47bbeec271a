// Fabric port record of the answer each transaction is waiting for.
module iocb_fabric_port_pending #(
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS  = 256
) (
    clk,
    rst_n,
    wreq_send,
    wreq_opcode,
    wreq_index,
    wreq_allow_retry,
    wb_send,
    wb_opcode,
    wb_index,
    wb_comp,
    wb_atomic,
    wb_rt_index,
    rreq_send,
    rreq_opcode,
    rreq_index,
    rreq_allow_retry,
    rsp_arrive,
    rsp_opcode,
    rsp_txn,
    rsp_expected,
    dat_arrive,
    dat_opcode,
    dat_txn,
    dat_expected
);

  `include "iocb_defs.vh"

  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam TXN_INDEX_WIDTH = IOCB_TXN_READ_BIT;
  localparam WAIT_WIDTH = 2;
  localparam integer WRITE_LAST = WRITE_TRACKERS - 1;
  localparam integer READ_LAST = READ_TRACKERS - 1;
  localparam [TXN_INDEX_WIDTH-1:0] WRITE_OUTSIDE = ~WRITE_LAST[TXN_INDEX_WIDTH-1:0];
  localparam [TXN_INDEX_WIDTH-1:0] READ_OUTSIDE = ~READ_LAST[TXN_INDEX_WIDTH-1:0];

  // ANSWERS AWAITED
  localparam [WAIT_WIDTH-1:0] WAIT_NONE = 2'd0;
  localparam [WAIT_WIDTH-1:0] WAIT_GRANT = 2'd1;  // write side
  localparam [WAIT_WIDTH-1:0] WAIT_GRANT_DATA = 2'd2;  // write side
  localparam [WAIT_WIDTH-1:0] WAIT_READ_DATA = 2'd1;  // read side
  localparam [WAIT_WIDTH-1:0] WAIT_ATOMIC_RESULT = 2'd2;  // read side
  localparam [WAIT_WIDTH-1:0] WAIT_COMPLETION = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire wreq_send;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] wreq_opcode;
  input wire [WT_INDEX_WIDTH-1:0] wreq_index;
  input wire wreq_allow_retry;
  input wire wb_send;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] wb_opcode;
  input wire [WT_INDEX_WIDTH-1:0] wb_index;
  input wire wb_comp;
  input wire wb_atomic;
  input wire [RT_INDEX_WIDTH-1:0] wb_rt_index;
  input wire rreq_send;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] rreq_opcode;
  input wire [RT_INDEX_WIDTH-1:0] rreq_index;
  input wire rreq_allow_retry;
  input wire rsp_arrive;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] rsp_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] rsp_txn;
  output wire rsp_expected;
  input wire dat_arrive;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] dat_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] dat_txn;
  output wire dat_expected;

  // STATE
  reg [WAIT_WIDTH-1:0] write_wait_reg[0:WRITE_TRACKERS-1];
  reg [WRITE_TRACKERS-1:0] write_retry_reg;  // sent with allow_retry high
  reg [WAIT_WIDTH-1:0] read_wait_reg[0:READ_TRACKERS-1];
  reg [READ_TRACKERS-1:0] read_retry_reg;

  // WAIT ON SEND
  reg [WAIT_WIDTH-1:0] wreq_wait;
  reg [WAIT_WIDTH-1:0] rreq_wait;
  wire wb_wait;

  always @* begin
    case (wreq_opcode)
      IOCB_REQ_OWN_NODATA: wreq_wait = WAIT_GRANT;
      IOCB_REQ_OWN_DATA: wreq_wait = WAIT_GRANT_DATA;
      default: wreq_wait = WAIT_NONE;
    endcase

    case (rreq_opcode)
      IOCB_REQ_READ_WATCHED, IOCB_REQ_READ_ONCE, IOCB_REQ_READ_DEVICE: rreq_wait = WAIT_READ_DATA;
      IOCB_REQ_CLEAN, IOCB_REQ_INVALIDATE: rreq_wait = WAIT_COMPLETION;
      default: rreq_wait = WAIT_NONE;
    endcase
  end

  assign wb_wait = wb_comp & ((wb_opcode == IOCB_DAT_WB_FULL) | (wb_opcode == IOCB_DAT_WB_PARTIAL));

  // LOOKUP
  wire rsp_read;
  wire dat_read;
  wire [TXN_INDEX_WIDTH-1:0] rsp_index;
  wire [TXN_INDEX_WIDTH-1:0] dat_index;
  wire rsp_write_known;
  wire rsp_read_known;
  wire dat_write_known;
  wire dat_read_known;
  wire [WAIT_WIDTH-1:0] rsp_write_wait;
  wire [WAIT_WIDTH-1:0] rsp_read_wait;
  wire [WAIT_WIDTH-1:0] dat_write_wait;
  wire [WAIT_WIDTH-1:0] dat_read_wait;
  wire rsp_retry_allowed;
  wire rsp_is_retry;
  wire rsp_write_ok;
  wire rsp_read_ok;
  wire dat_write_ok;
  wire dat_read_ok;

  assign rsp_read = rsp_txn[IOCB_TXN_READ_BIT];
  assign dat_read = dat_txn[IOCB_TXN_READ_BIT];
  assign rsp_index = rsp_txn[TXN_INDEX_WIDTH-1:0];
  assign dat_index = dat_txn[TXN_INDEX_WIDTH-1:0];

  // Tracker counts are powers of two, so an index is in range when no bit
  // above the tracker index is set.
  assign rsp_write_known = ~rsp_read & ~|(rsp_index & WRITE_OUTSIDE);
  assign rsp_read_known = rsp_read & ~|(rsp_index & READ_OUTSIDE);
  assign dat_write_known = ~dat_read & ~|(dat_index & WRITE_OUTSIDE);
  assign dat_read_known = dat_read & ~|(dat_index & READ_OUTSIDE);

  assign rsp_write_wait = write_wait_reg[rsp_index[WT_INDEX_WIDTH-1:0]];
  assign rsp_read_wait = read_wait_reg[rsp_index[RT_INDEX_WIDTH-1:0]];
  assign dat_write_wait = write_wait_reg[dat_index[WT_INDEX_WIDTH-1:0]];
  assign dat_read_wait = read_wait_reg[dat_index[RT_INDEX_WIDTH-1:0]];
  assign rsp_retry_allowed = rsp_read ? read_retry_reg[rsp_index[RT_INDEX_WIDTH-1:0]]
                                      : write_retry_reg[rsp_index[WT_INDEX_WIDTH-1:0]];
  assign rsp_is_retry = rsp_opcode == IOCB_RSP_RETRY;

  assign rsp_write_ok = rsp_write_known & (
      ((rsp_opcode == IOCB_RSP_GRANT) & (rsp_write_wait == WAIT_GRANT))
    | ((rsp_opcode == IOCB_RSP_COMPLETION) & (rsp_write_wait == WAIT_COMPLETION))
    | (rsp_is_retry & rsp_retry_allowed
       & ((rsp_write_wait == WAIT_GRANT) | (rsp_write_wait == WAIT_GRANT_DATA))));
  assign rsp_read_ok = rsp_read_known & (
      ((rsp_opcode == IOCB_RSP_COMPLETION) & (rsp_read_wait == WAIT_COMPLETION))
    | (rsp_is_retry & rsp_retry_allowed & (rsp_read_wait != WAIT_NONE)));
  assign dat_write_ok = dat_write_known & (dat_opcode == IOCB_DAT_GRANT_DATA)
                      & (dat_write_wait == WAIT_GRANT_DATA);
  assign dat_read_ok = dat_read_known & (
      ((dat_opcode == IOCB_DAT_READ_DATA) & (dat_read_wait == WAIT_READ_DATA))
    | ((dat_opcode == IOCB_DAT_ATOMIC_RESULT) & (dat_read_wait == WAIT_ATOMIC_RESULT)));

  // Two answers to one transaction in a cycle: the data message wins and
  // the response is the unexpected one.
  assign dat_expected = dat_write_ok | dat_read_ok;
  assign rsp_expected = (rsp_write_ok | rsp_read_ok)
                      & ~(dat_arrive & dat_expected & (dat_txn == rsp_txn));

  // UPDATE
  wire rsp_clear;
  wire dat_clear;
  integer entry;

  assign rsp_clear = rsp_arrive & rsp_expected;
  assign dat_clear = dat_arrive & dat_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < WRITE_TRACKERS; entry = entry + 1) begin
        write_wait_reg[entry] <= WAIT_NONE;
      end
      for (entry = 0; entry < READ_TRACKERS; entry = entry + 1) begin
        read_wait_reg[entry] <= WAIT_NONE;
      end
      write_retry_reg <= {WRITE_TRACKERS{1'b0}};
      read_retry_reg  <= {READ_TRACKERS{1'b0}};
    end else begin
      if (rsp_clear && !rsp_read) begin
        write_wait_reg[rsp_index[WT_INDEX_WIDTH-1:0]] <= WAIT_NONE;
      end
      if (dat_clear && !dat_read) begin
        write_wait_reg[dat_index[WT_INDEX_WIDTH-1:0]] <= WAIT_NONE;
      end
      if (wb_send && wb_wait) begin
        write_wait_reg[wb_index] <= WAIT_COMPLETION;
      end
      if (wreq_send) begin
        write_wait_reg[wreq_index]  <= wreq_wait;
        write_retry_reg[wreq_index] <= wreq_allow_retry;
      end

      if (rsp_clear && rsp_read) begin
        read_wait_reg[rsp_index[RT_INDEX_WIDTH-1:0]] <= WAIT_NONE;
      end
      if (dat_clear && dat_read) begin
        read_wait_reg[dat_index[RT_INDEX_WIDTH-1:0]] <= WAIT_NONE;
      end
      if (rreq_send) begin
        read_wait_reg[rreq_index]  <= rreq_wait;
        read_retry_reg[rreq_index] <= rreq_allow_retry;
      end
      if (wb_send && wb_atomic) begin
        read_wait_reg[wb_rt_index]  <= WAIT_ATOMIC_RESULT;
        read_retry_reg[wb_rt_index] <= 1'b0;
      end
    end
  end

endmodule
