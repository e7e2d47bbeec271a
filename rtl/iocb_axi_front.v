// AXI front end: skid buffers, burst splitting and W lane placement.
module iocb_axi_front #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter B_BURSTS = 128,
    parameter R_BURSTS = 256
) (
    clk,
    rst_n,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awuser,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_aruser,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_ruser,
    aw_map_addr,
    aw_map_type,
    ar_map_addr,
    ar_map_type,
    m_wkey_load,
    m_wkey_id,
    m_wkey_tag,
    m_wkey_line,
    m_wkey_opcode,
    m_wkey_rtype,
    m_wkey_stamp,
    m_rkey_load,
    m_rkey_id,
    m_rkey_tag,
    m_rkey_ido,
    m_rkey_line,
    m_rkey_stamp,
    m_wline_valid,
    m_wline_ready,
    m_wline_id,
    m_wline_tag,
    m_wline_relaxed,
    m_wline_ido,
    m_wline_poison,
    m_wline_nosnoop,
    m_wline_opcode,
    m_wline_rtype,
    m_wline_line,
    m_wline_stamp,
    m_wline_bidx,
    m_wline_index,
    m_wline_rbidx,
    m_wline_hold,
    m_rline_valid,
    m_rline_ready,
    m_rline_id,
    m_rline_tag,
    m_rline_relaxed,
    m_rline_ido,
    m_rline_nosnoop,
    m_rline_opcode,
    m_rline_rtype,
    m_rline_line,
    m_rline_mask,
    m_rline_stamp,
    m_read_frontier,
    m_read_pending_valid,
    m_read_pending_page,
    m_rline_rbidx,
    m_rline_hold,
    m_bburst_valid,
    m_bburst_ready,
    m_bburst_id,
    m_bburst_lines,
    m_bburst_resp,
    m_bburst_atomic,
    m_bburst_index,
    m_rburst_valid,
    m_rburst_ready,
    m_rburst_id,
    m_rburst_addr,
    m_rburst_len,
    m_rburst_size,
    m_rburst_burst,
    m_rburst_lines,
    m_rburst_resp,
    m_rburst_index,
    m_obuf_write_valid,
    m_obuf_write_index,
    m_obuf_write_data,
    m_obuf_write_mask,
    m_line_done_valid,
    m_line_done_index,
    m_line_done_mask,
    s_b_valid,
    s_b_ready,
    s_b_id,
    s_b_resp,
    s_b_atomic,
    s_b_local,
    s_b_rt,
    m_bsent_valid,
    m_bsent_index,
    m_wlast_valid,
    m_wlast_bidx,
    s_r_valid,
    s_r_ready,
    s_r_id,
    s_r_data,
    s_r_resp,
    s_r_last,
    s_r_poison,
    s_r_first,
    cfg_poison_slverr,
    err_valid,
    err_type,
    err_addr,
    err_id,
    err_tag
);

  `include "iocb_defs.vh"

  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam PENDING = 4;  // bursts each channel reports to the other
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam STRB_WIDTH = DATA_WIDTH / 8;
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;

  input wire clk;
  input wire rst_n;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [ID_WIDTH-1:0] s_axi_awid;
  input wire [ADDR_WIDTH-1:0] s_axi_awaddr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_axi_awlen;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_axi_awsize;
  input wire [IOCB_AXI_BURST_WIDTH-1:0] s_axi_awburst;
  input wire s_axi_awlock;
  input wire [IOCB_AXI_CACHE_WIDTH-1:0] s_axi_awcache;
  input wire [IOCB_AXI_PROT_WIDTH-1:0] s_axi_awprot;
  input wire [IOCB_AXI_QOS_WIDTH-1:0] s_axi_awqos;
  input wire [IOCB_AXUSER_WIDTH-1:0] s_axi_awuser;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_WIDTH-1:0] s_axi_wdata;
  input wire [STRB_WIDTH-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [ID_WIDTH-1:0] s_axi_bid;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] s_axi_bresp;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  input wire [ID_WIDTH-1:0] s_axi_arid;
  input wire [ADDR_WIDTH-1:0] s_axi_araddr;
  input wire [IOCB_AXI_LEN_WIDTH-1:0] s_axi_arlen;
  input wire [IOCB_AXI_SIZE_WIDTH-1:0] s_axi_arsize;
  input wire [IOCB_AXI_BURST_WIDTH-1:0] s_axi_arburst;
  input wire s_axi_arlock;
  input wire [IOCB_AXI_CACHE_WIDTH-1:0] s_axi_arcache;
  input wire [IOCB_AXI_PROT_WIDTH-1:0] s_axi_arprot;
  input wire [IOCB_AXI_QOS_WIDTH-1:0] s_axi_arqos;
  input wire [IOCB_AXUSER_WIDTH-1:0] s_axi_aruser;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [ID_WIDTH-1:0] s_axi_rid;
  output wire [DATA_WIDTH-1:0] s_axi_rdata;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire [IOCB_RUSER_WIDTH-1:0] s_axi_ruser;
  output wire [ADDR_WIDTH-1:0] aw_map_addr;
  input wire [IOCB_RTYPE_WIDTH-1:0] aw_map_type;
  output wire [ADDR_WIDTH-1:0] ar_map_addr;
  input wire [IOCB_RTYPE_WIDTH-1:0] ar_map_type;
  output wire m_wkey_load;  // next offered lines, for the ordering table's key copies
  output wire [ID_WIDTH-1:0] m_wkey_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_wkey_tag;
  output wire [LINE_ADDR_WIDTH-1:0] m_wkey_line;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_wkey_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] m_wkey_rtype;
  output wire [IOCB_STAMP_WIDTH-1:0] m_wkey_stamp;
  output wire m_rkey_load;
  output wire [ID_WIDTH-1:0] m_rkey_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_rkey_tag;
  output wire m_rkey_ido;
  output wire [LINE_ADDR_WIDTH-1:0] m_rkey_line;
  output wire [IOCB_STAMP_WIDTH-1:0] m_rkey_stamp;
  output wire m_wline_valid;
  input wire m_wline_ready;
  output wire [ID_WIDTH-1:0] m_wline_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_wline_tag;
  output wire m_wline_relaxed;
  output wire m_wline_ido;
  output wire m_wline_poison;
  output wire m_wline_nosnoop;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_wline_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] m_wline_rtype;
  output wire [LINE_ADDR_WIDTH-1:0] m_wline_line;
  output wire [IOCB_STAMP_WIDTH-1:0] m_wline_stamp;
  output wire [B_INDEX_WIDTH-1:0] m_wline_bidx;
  input wire [WT_INDEX_WIDTH-1:0] m_wline_index;
  output wire [R_INDEX_WIDTH-1:0] m_wline_rbidx;
  output wire m_wline_hold;  // an atomic line may not be taken
  output wire m_rline_valid;
  input wire m_rline_ready;
  output wire [ID_WIDTH-1:0] m_rline_id;
  output wire [IOCB_TAG_WIDTH-1:0] m_rline_tag;
  output wire m_rline_relaxed;
  output wire m_rline_ido;
  output wire m_rline_nosnoop;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_rline_opcode;
  output wire [IOCB_RTYPE_WIDTH-1:0] m_rline_rtype;
  output wire [LINE_ADDR_WIDTH-1:0] m_rline_line;
  output wire [IOCB_LINE_BYTES-1:0] m_rline_mask;
  output wire [IOCB_STAMP_WIDTH-1:0] m_rline_stamp;
  output wire [IOCB_STAMP_WIDTH-1:0] m_read_frontier;  // oldest AR not yet at the ordering table
  output wire [PENDING-1:0] m_read_pending_valid;  // ARs not yet at the ordering table
  output wire [PENDING*PAGE_WIDTH-1:0] m_read_pending_page;
  output wire [R_INDEX_WIDTH-1:0] m_rline_rbidx;
  output wire m_rline_hold;  // the read line may not be taken
  output wire m_bburst_valid;
  input wire m_bburst_ready;
  output wire [ID_WIDTH-1:0] m_bburst_id;
  output wire [LINE_COUNT_WIDTH-1:0] m_bburst_lines;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_bburst_resp;
  output wire m_bburst_atomic;
  input wire [B_INDEX_WIDTH-1:0] m_bburst_index;
  output wire m_rburst_valid;
  input wire m_rburst_ready;
  output wire [ID_WIDTH-1:0] m_rburst_id;
  output wire [IOCB_PAGE_OFFSET-1:0] m_rburst_addr;
  output wire [IOCB_AXI_LEN_WIDTH-1:0] m_rburst_len;
  output wire [IOCB_AXI_SIZE_WIDTH-1:0] m_rburst_size;
  output wire [IOCB_AXI_BURST_WIDTH-1:0] m_rburst_burst;
  output wire [LINE_COUNT_WIDTH-1:0] m_rburst_lines;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] m_rburst_resp;
  input wire [R_INDEX_WIDTH-1:0] m_rburst_index;
  output wire m_obuf_write_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_obuf_write_index;
  output wire [IOCB_LINE_WIDTH-1:0] m_obuf_write_data;
  output wire [IOCB_LINE_WIDTH-1:0] m_obuf_write_mask;
  output wire m_line_done_valid;
  output wire [WT_INDEX_WIDTH-1:0] m_line_done_index;
  output wire [IOCB_LINE_BYTES-1:0] m_line_done_mask;
  input wire s_b_valid;
  output wire s_b_ready;
  input wire [ID_WIDTH-1:0] s_b_id;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_b_resp;
  input wire s_b_atomic;
  input wire s_b_local;
  input wire [RT_INDEX_WIDTH-1:0] s_b_rt;

  // B HANDSHAKE OF A TRACKED ATOMIC
  output wire m_bsent_valid;
  output wire [RT_INDEX_WIDTH-1:0] m_bsent_index;

  // LAST W BEAT OF A BURST
  output wire m_wlast_valid;
  output wire [B_INDEX_WIDTH-1:0] m_wlast_bidx;
  input wire s_r_valid;
  output wire s_r_ready;
  input wire [ID_WIDTH-1:0] s_r_id;
  input wire [DATA_WIDTH-1:0] s_r_data;
  input wire [IOCB_AXI_RESP_WIDTH-1:0] s_r_resp;
  input wire s_r_last;
  input wire s_r_poison;
  input wire s_r_first;  // first beat of its line
  input wire cfg_poison_slverr;
  output wire err_valid;
  output wire [IOCB_ERR_TYPE_WIDTH-1:0] err_type;
  output wire [ADDR_WIDTH-1:0] err_addr;
  output wire [ID_WIDTH-1:0] err_id;
  output wire [IOCB_TAG_WIDTH-1:0] err_tag;

  localparam WRITE_OPEN_WIDTH = $clog2(WRITE_TRACKERS + 1);
  localparam READ_OPEN_WIDTH = $clog2(READ_TRACKERS + 1);
  localparam [WRITE_OPEN_WIDTH-1:0] WRITE_OPEN_LIMIT = WRITE_TRACKERS[WRITE_OPEN_WIDTH-1:0];
  localparam [READ_OPEN_WIDTH-1:0] READ_OPEN_LIMIT = READ_TRACKERS[READ_OPEN_WIDTH-1:0];
  localparam [READ_OPEN_WIDTH-1:0] ATOMIC_OPEN_LIMIT = READ_OPEN_LIMIT - 1'b1;
  localparam BEAT_COUNT_WIDTH = IOCB_AXI_LEN_WIDTH;
  localparam B_SKID_WIDTH = ID_WIDTH + IOCB_AXI_RESP_WIDTH + 2 + RT_INDEX_WIDTH;
  localparam R_SKID_WIDTH = ID_WIDTH + DATA_WIDTH + IOCB_AXI_RESP_WIDTH + 3;

  // AxLOCK, AxCACHE, AxPROT and AxQOS are accepted and ignored.
  wire [2*(1+IOCB_AXI_CACHE_WIDTH+IOCB_AXI_PROT_WIDTH+IOCB_AXI_QOS_WIDTH)-1:0] attributes_unused;

  assign attributes_unused = {
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos
  };

  // ACCEPTANCE STAMPS
  // Stamps count AR bursts only. An AR carries its own number and an AW the
  // number of the last AR before it, so an AW is older than an AR exactly
  // when its stamp is lower, and AW bursts that complete locally do not
  // move the count.
  reg [IOCB_STAMP_WIDTH-1:0] read_count_reg;
  wire [IOCB_STAMP_WIDTH-1:0] read_frontier;

  wire aw_ready;
  wire ar_ready;
  wire w_ready;
  wire b_out_valid;
  wire r_out_valid;
  wire ar_fire;
  wire [IOCB_STAMP_WIDTH-1:0] aw_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] ar_stamp;
  wire aw_fire;
  wire b_fire;
  wire [IOCB_OPCODE_WIDTH-1:0] aw_opcode;
  wire aw_atomic;
  wire aw_room;
  wire ar_room;
  wire r_close;
  reg [WRITE_OPEN_WIDTH-1:0] write_open_reg;
  reg [READ_OPEN_WIDTH-1:0] read_open_reg;

  // NO TRANSFER IN RESET
  // The skid buffers clear at the first edge of reset, so their outputs are
  // gated to keep every channel idle in the reset cycle before that edge.
  assign s_axi_awready = aw_ready && aw_room && rst_n;
  assign s_axi_arready = ar_ready && ar_room && rst_n;
  assign s_axi_wready = w_ready && rst_n;
  assign s_axi_bvalid = b_out_valid && rst_n;
  assign s_axi_rvalid = r_out_valid && rst_n;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  // OPEN BURSTS
  // A burst is open from its address handshake to its B or last R handshake,
  // and an atomic is open on both sides. An atomic needs room for one more
  // read than an AR does, because both may be taken in the same cycle.
  assign aw_opcode = s_axi_awuser[IOCB_AXUSER_OPCODE_LSB+:IOCB_OPCODE_WIDTH];
  assign aw_atomic = iocb_is_atomic(aw_opcode);
  assign aw_room = write_open_reg < WRITE_OPEN_LIMIT &&
      (!aw_atomic || read_open_reg < ATOMIC_OPEN_LIMIT);
  assign ar_room = read_open_reg < READ_OPEN_LIMIT;
  assign r_close = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_open_reg <= {WRITE_OPEN_WIDTH{1'b0}};
      read_open_reg <= {READ_OPEN_WIDTH{1'b0}};
    end else begin
      write_open_reg <= write_open_reg + {{(WRITE_OPEN_WIDTH - 1) {1'b0}}, aw_fire} -
          {{(WRITE_OPEN_WIDTH - 1) {1'b0}}, b_fire};
      read_open_reg <= read_open_reg + {{(READ_OPEN_WIDTH - 1) {1'b0}}, ar_fire} +
          {{(READ_OPEN_WIDTH - 1) {1'b0}}, aw_fire && aw_atomic} -
          {{(READ_OPEN_WIDTH - 1) {1'b0}}, r_close};
    end
  end
  assign aw_stamp = read_count_reg - 1'b1;
  assign ar_stamp = read_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_count_reg <= {IOCB_STAMP_WIDTH{1'b0}};
    end else begin
      read_count_reg <= read_count_reg + {{(IOCB_STAMP_WIDTH - 1) {1'b0}}, ar_fire};
    end
  end

  // WRITE ADDRESS
  wire [PENDING-1:0] aw_pending_valid;
  wire [PENDING*ID_WIDTH-1:0] aw_pending_id;
  wire [PENDING*IOCB_STAMP_WIDTH-1:0] aw_pending_stamp;
  // Only reads are looked up by page, for the write probe.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PENDING*PAGE_WIDTH-1:0] aw_pending_page;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PENDING-1:0] ar_pending_valid;
  wire [PENDING*ID_WIDTH-1:0] ar_pending_id;
  wire [PENDING*IOCB_STAMP_WIDTH-1:0] ar_pending_stamp;
  wire [PENDING*PAGE_WIDTH-1:0] ar_pending_page;
  wire [IOCB_LINE_BYTES-1:0] aw_mask_unused;
  wire aw_line_drop;
  wire [IOCB_LINE_OFFSET-1:0] aw_line_offset;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] aw_line_size;
  wire [IOCB_LINE_OFFSET-1:0] aw_line_wrap;
  wire [BEAT_COUNT_WIDTH-1:0] aw_line_beats;
  wire [IOCB_PAGE_OFFSET-1:0] aw_burst_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] aw_burst_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] aw_burst_size;
  wire [IOCB_AXI_BURST_WIDTH-1:0] aw_burst_unused;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] aw_line_span;
  wire aw_line_last;
  wire aw_partial_unused;
  wire aw_key_ido_unused;
  wire [IOCB_OPCODE_WIDTH-1:0] ar_key_opcode_unused;
  wire [IOCB_RTYPE_WIDTH-1:0] ar_key_rtype_unused;
  wire aw_rrecord_valid;
  wire aw_rrecord_ready;
  wire [LINE_COUNT_WIDTH-1:0] aw_rrecord_lines;
  wire [IOCB_AXI_RESP_WIDTH-1:0] aw_rrecord_resp;
  wire ar_partial;
  wire atomic_waiting;
  wire ar_atomic_waiting_unused;
  wire local_bsent;
  wire ar_burst_valid;
  wire ar_burst_ready;
  wire [ID_WIDTH-1:0] ar_burst_id;
  wire [IOCB_PAGE_OFFSET-1:0] ar_burst_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] ar_burst_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] ar_burst_size;
  wire [IOCB_AXI_BURST_WIDTH-1:0] ar_burst_type;
  wire [LINE_COUNT_WIDTH-1:0] ar_burst_lines;
  wire [IOCB_AXI_RESP_WIDTH-1:0] ar_burst_resp;
  wire [R_INDEX_WIDTH-1:0] ar_rbidx_unused;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] ar_span_unused;
  wire ar_last_unused;
  wire ar_rrecord_unused;
  wire ar_atomic_unused;
  wire [LINE_COUNT_WIDTH-1:0] ar_rrecord_lines_unused;
  wire [IOCB_AXI_RESP_WIDTH-1:0] ar_rrecord_resp_unused;
  wire route_ready;
  wire aw_err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] aw_err_type;
  wire [ADDR_WIDTH-1:0] aw_err_addr;
  wire [ID_WIDTH-1:0] aw_err_id;
  wire [IOCB_TAG_WIDTH-1:0] aw_err_tag;

  iocb_axi_front_split #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .INDEX_WIDTH(B_INDEX_WIDTH),
      .R_INDEX_WIDTH(R_INDEX_WIDTH),
      .WRITE(1)
  ) u_aw_split (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_axi_awvalid && aw_room),
      .s_ready(aw_ready),
      .s_id(s_axi_awid),
      .s_addr(s_axi_awaddr),
      .s_len(s_axi_awlen),
      .s_size(s_axi_awsize),
      .s_burst(s_axi_awburst),
      .s_user(s_axi_awuser),
      .s_stamp(aw_stamp),
      .stamp_floor(read_frontier - 1'b1),
      .map_addr(aw_map_addr),
      .map_type(aw_map_type),
      .pending_valid(aw_pending_valid),
      .pending_id(aw_pending_id),
      .pending_stamp(aw_pending_stamp),
      .pending_page(aw_pending_page),
      .other_valid(ar_pending_valid),
      .other_id(ar_pending_id),
      .other_stamp(ar_pending_stamp),
      .m_key_load(m_wkey_load),
      .m_key_id(m_wkey_id),
      .m_key_tag(m_wkey_tag),
      .m_key_ido(aw_key_ido_unused),
      .m_key_opcode(m_wkey_opcode),
      .m_key_rtype(m_wkey_rtype),
      .m_key_line(m_wkey_line),
      .m_key_stamp(m_wkey_stamp),
      .m_line_valid(m_wline_valid),
      .m_line_ready(m_wline_ready),
      .m_line_id(m_wline_id),
      .m_line_tag(m_wline_tag),
      .m_line_relaxed(m_wline_relaxed),
      .m_line_ido(m_wline_ido),
      .m_line_poison(m_wline_poison),
      .m_line_nosnoop(m_wline_nosnoop),
      .m_line_opcode(m_wline_opcode),
      .m_line_rtype(m_wline_rtype),
      .m_line_line(m_wline_line),
      .m_line_mask(aw_mask_unused),
      .m_line_stamp(m_wline_stamp),
      .m_line_bidx(m_wline_bidx),
      .m_line_drop(aw_line_drop),
      .m_line_offset(aw_line_offset),
      .m_line_size(aw_line_size),
      .m_line_wrap(aw_line_wrap),
      .m_line_beats(aw_line_beats),
      .m_line_rbidx(m_wline_rbidx),
      .m_line_span(aw_line_span),
      .m_line_last(aw_line_last),
      .partial(aw_partial_unused),
      .atomic_waiting(atomic_waiting),
      .m_rrecord_valid(aw_rrecord_valid),
      .m_rrecord_ready(aw_rrecord_ready),
      .m_rrecord_lines(aw_rrecord_lines),
      .m_rrecord_resp(aw_rrecord_resp),
      .m_rrecord_index(m_rburst_index),
      .local_bsent(local_bsent),
      .m_burst_valid(m_bburst_valid),
      .m_burst_ready(m_bburst_ready),
      .m_burst_id(m_bburst_id),
      .m_burst_addr(aw_burst_addr),
      .m_burst_len(aw_burst_len),
      .m_burst_size(aw_burst_size),
      .m_burst_burst(aw_burst_unused),
      .m_burst_lines(m_bburst_lines),
      .m_burst_resp(m_bburst_resp),
      .m_burst_atomic(m_bburst_atomic),
      .m_burst_index(m_bburst_index),
      .drop_ready(route_ready),
      .err_valid(aw_err_valid),
      .err_taken(aw_err_valid),
      .err_type(aw_err_type),
      .err_addr(aw_err_addr),
      .err_id(aw_err_id),
      .err_tag(aw_err_tag)
  );

  // READ ADDRESS
  wire ar_poison_unused;
  wire ar_drop_unused;
  wire [IOCB_LINE_OFFSET-1:0] ar_offset_unused;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] ar_size_unused;
  wire [IOCB_LINE_OFFSET-1:0] ar_wrap_unused;
  wire [BEAT_COUNT_WIDTH-1:0] ar_beats_unused;
  wire ar_err_valid;
  wire ar_err_taken;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] ar_err_type;
  wire [ADDR_WIDTH-1:0] ar_err_addr;
  wire [ID_WIDTH-1:0] ar_err_id;
  wire [IOCB_TAG_WIDTH-1:0] ar_err_tag;

  iocb_axi_front_split #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .INDEX_WIDTH(R_INDEX_WIDTH),
      .R_INDEX_WIDTH(R_INDEX_WIDTH),
      .WRITE(0)
  ) u_ar_split (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_axi_arvalid && ar_room),
      .s_ready(ar_ready),
      .s_id(s_axi_arid),
      .s_addr(s_axi_araddr),
      .s_len(s_axi_arlen),
      .s_size(s_axi_arsize),
      .s_burst(s_axi_arburst),
      .s_user(s_axi_aruser),
      .s_stamp(ar_stamp),
      .stamp_floor(read_frontier - 1'b1),
      .map_addr(ar_map_addr),
      .map_type(ar_map_type),
      .pending_valid(ar_pending_valid),
      .pending_id(ar_pending_id),
      .pending_stamp(ar_pending_stamp),
      .pending_page(ar_pending_page),
      .other_valid(aw_pending_valid),
      .other_id(aw_pending_id),
      .other_stamp(aw_pending_stamp),
      .m_key_load(m_rkey_load),
      .m_key_id(m_rkey_id),
      .m_key_tag(m_rkey_tag),
      .m_key_ido(m_rkey_ido),
      .m_key_opcode(ar_key_opcode_unused),
      .m_key_rtype(ar_key_rtype_unused),
      .m_key_line(m_rkey_line),
      .m_key_stamp(m_rkey_stamp),
      .m_line_valid(m_rline_valid),
      .m_line_ready(m_rline_ready),
      .m_line_id(m_rline_id),
      .m_line_tag(m_rline_tag),
      .m_line_relaxed(m_rline_relaxed),
      .m_line_ido(m_rline_ido),
      .m_line_poison(ar_poison_unused),
      .m_line_nosnoop(m_rline_nosnoop),
      .m_line_opcode(m_rline_opcode),
      .m_line_rtype(m_rline_rtype),
      .m_line_line(m_rline_line),
      .m_line_mask(m_rline_mask),
      .m_line_stamp(m_rline_stamp),
      .m_line_bidx(m_rline_rbidx),
      .m_line_drop(ar_drop_unused),
      .m_line_offset(ar_offset_unused),
      .m_line_size(ar_size_unused),
      .m_line_wrap(ar_wrap_unused),
      .m_line_beats(ar_beats_unused),
      .m_line_rbidx(ar_rbidx_unused),
      .m_line_span(ar_span_unused),
      .m_line_last(ar_last_unused),
      .partial(ar_partial),
      .atomic_waiting(ar_atomic_waiting_unused),
      .m_rrecord_valid(ar_rrecord_unused),
      .m_rrecord_ready(1'b0),
      .m_rrecord_lines(ar_rrecord_lines_unused),
      .m_rrecord_resp(ar_rrecord_resp_unused),
      .m_rrecord_index(m_rburst_index),
      .local_bsent(1'b0),
      .m_burst_valid(ar_burst_valid),
      .m_burst_ready(ar_burst_ready),
      .m_burst_id(ar_burst_id),
      .m_burst_addr(ar_burst_addr),
      .m_burst_len(ar_burst_len),
      .m_burst_size(ar_burst_size),
      .m_burst_burst(ar_burst_type),
      .m_burst_lines(ar_burst_lines),
      .m_burst_resp(ar_burst_resp),
      .m_burst_atomic(ar_atomic_unused),
      .m_burst_index(m_rburst_index),
      .drop_ready(1'b1),
      .err_valid(ar_err_valid),
      .err_taken(ar_err_taken),
      .err_type(ar_err_type),
      .err_addr(ar_err_addr),
      .err_id(ar_err_id),
      .err_tag(ar_err_tag)
  );

  // ATOMIC AND READ ALLOCATION
  // An atomic is not taken while a read burst is part way through its
  // allocation, and a read burst accepted after a waiting atomic does not
  // start until the atomic is taken, so a stream of reads cannot keep an
  // atomic out for good. A read accepted before the atomic is never held: the
  // atomic waits for a write tracker, a write tracker may wait until every
  // older read has reached the ordering table, and holding that read would
  // close the loop. Both act on ready, so an offered line stays valid.
  wire [IOCB_STAMP_WIDTH-1:0] atomic_read_distance;
  wire read_after_atomic;

  assign atomic_read_distance = m_rline_stamp - m_wline_stamp;
  assign read_after_atomic = (atomic_read_distance != {IOCB_STAMP_WIDTH{1'b0}}) &&
      !atomic_read_distance[IOCB_STAMP_WIDTH-1];
  assign m_wline_hold = ar_partial;
  assign m_rline_hold = atomic_waiting && !ar_partial && read_after_atomic;

  // R RECORDS
  // The R record of an atomic goes first unless an AR record is already
  // waiting at the port, which keeps an offered record stable. Records of one
  // ID never meet here, because each channel waits at its head for the older
  // bursts of the ID. An atomic record is always one INCR beat, whatever its
  // AW asked for, and a refused one carries size 0 since its data is zero.
  reg ar_record_offered_reg;
  wire ar_record_select;
  wire aw_rrecord_select;

  assign ar_record_select = ar_burst_valid && (!aw_rrecord_valid || ar_record_offered_reg);
  assign aw_rrecord_select = aw_rrecord_valid && !ar_record_select;
  assign aw_rrecord_ready = m_rburst_ready && aw_rrecord_select;
  assign ar_burst_ready = m_rburst_ready && ar_record_select;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_record_offered_reg <= 1'b0;
    end else begin
      ar_record_offered_reg <= ar_record_select && !m_rburst_ready;
    end
  end

  assign m_rburst_valid = aw_rrecord_select || ar_record_select;
  assign m_rburst_id = aw_rrecord_select ? m_bburst_id : ar_burst_id;
  assign m_rburst_addr = aw_rrecord_select ? aw_burst_addr : ar_burst_addr;
  assign m_rburst_len = aw_rrecord_select ? {IOCB_AXI_LEN_WIDTH{1'b0}} : ar_burst_len;
  assign m_rburst_size = !aw_rrecord_select ? ar_burst_size :
      (aw_rrecord_resp == IOCB_RESP_OKAY) ? aw_burst_size : {IOCB_AXI_SIZE_WIDTH{1'b0}};
  assign m_rburst_burst = aw_rrecord_select ? IOCB_BURST_INCR : ar_burst_type;
  assign m_rburst_lines = aw_rrecord_select ? aw_rrecord_lines : ar_burst_lines;
  assign m_rburst_resp = aw_rrecord_select ? aw_rrecord_resp : ar_burst_resp;
  // READ FRONTIER
  // Every AR still to reach the ordering table is at or above the stamp of
  // the oldest pending AR, or of the next AR when none is pending. One below
  // it is the floor to which AW stamps are raised.
  assign read_frontier = ar_pending_valid[0] ? ar_pending_stamp[0+:IOCB_STAMP_WIDTH] :
      ar_pending_valid[1] ? ar_pending_stamp[IOCB_STAMP_WIDTH+:IOCB_STAMP_WIDTH] : ar_stamp;
  assign m_read_frontier = read_frontier;
  assign m_read_pending_valid = ar_pending_valid;
  assign m_read_pending_page = ar_pending_page;

  // LOCAL ERROR EVENTS
  assign ar_err_taken = ar_err_valid && !aw_err_valid;
  assign err_valid = aw_err_valid || ar_err_valid;
  assign err_type = aw_err_valid ? aw_err_type : ar_err_type;
  assign err_addr = aw_err_valid ? aw_err_addr : ar_err_addr;
  assign err_id = aw_err_valid ? aw_err_id : ar_err_id;
  assign err_tag = aw_err_valid ? aw_err_tag : ar_err_tag;

  // W ROUTE
  // Beats of a burst that completes locally are routed as one dropped entry.
  // The entry of the last line of each burst reports its last beat, which
  // every B waits for.
  wire wline_fire;
  wire aw_drop_fire;
  wire route_valid;

  assign wline_fire = m_wline_valid && m_wline_ready;
  assign aw_drop_fire = m_bburst_valid && m_bburst_ready && m_bburst_resp != IOCB_RESP_OKAY;
  assign route_valid = wline_fire || aw_drop_fire;

  iocb_axi_front_wdata #(
      .DATA_WIDTH(DATA_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .B_BURSTS(B_BURSTS)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(w_ready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_route_valid(route_valid),
      .s_route_ready(route_ready),
      .s_route_drop(!wline_fire || aw_line_drop),
      .s_route_index(m_wline_index),
      .s_route_offset(aw_line_offset),
      .s_route_size(aw_line_size),
      .s_route_wrap(aw_line_wrap),
      .s_route_beats(wline_fire ? aw_line_beats : aw_burst_len),
      .s_route_atomic(wline_fire && m_wline_opcode != IOCB_AXOP_NORMAL && !aw_line_drop),
      .s_route_span(aw_line_span),
      .s_route_last(!wline_fire || aw_line_last),
      .s_route_bidx(wline_fire ? m_wline_bidx : m_bburst_index),
      .m_obuf_write_valid(m_obuf_write_valid),
      .m_obuf_write_index(m_obuf_write_index),
      .m_obuf_write_data(m_obuf_write_data),
      .m_obuf_write_mask(m_obuf_write_mask),
      .m_line_done_valid(m_line_done_valid),
      .m_line_done_index(m_line_done_index),
      .m_line_done_mask(m_line_done_mask),
      .m_wlast_valid(m_wlast_valid),
      .m_wlast_bidx(m_wlast_bidx)
  );

  // B AND R SKID BUFFERS
  wire b_atomic;
  wire b_local;
  wire [RT_INDEX_WIDTH-1:0] b_rt;

  iocb_skid_buffer #(
      .WIDTH(B_SKID_WIDTH)
  ) u_b_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_b_valid),
      .s_ready(s_b_ready),
      .s_data({s_b_id, s_b_resp, s_b_atomic, s_b_local, s_b_rt}),
      .m_valid(b_out_valid),
      .m_ready(s_axi_bready && rst_n),
      .m_data({s_axi_bid, s_axi_bresp, b_atomic, b_local, b_rt})
  );

  // The R beat of an atomic may leave only after its B handshake.
  assign b_fire = s_axi_bvalid && s_axi_bready;
  assign m_bsent_valid = b_fire && b_atomic && !b_local;
  assign m_bsent_index = b_rt;
  assign local_bsent = b_fire && b_atomic && b_local;

  wire [IOCB_AXI_RESP_WIDTH-1:0] r_out_resp;
  wire r_out_poison;
  wire r_out_first;

  iocb_skid_buffer #(
      .WIDTH(R_SKID_WIDTH)
  ) u_r_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_r_valid),
      .s_ready(s_r_ready),
      .s_data({s_r_id, s_r_data, s_r_resp, s_r_last, s_r_poison, s_r_first}),
      .m_valid(r_out_valid),
      .m_ready(s_axi_rready && rst_n),
      .m_data({s_axi_rid, s_axi_rdata, r_out_resp, s_axi_rlast, r_out_poison, r_out_first})
  );

  // POISON REPORTING
  // CTRL.POISON_SLVERR is taken for a line in the first cycle its first beat
  // is valid on R and held for the rest of the line. The setting is
  // registered here, so a write reaches lines whose first beat is valid from
  // the second cycle after the APB transfer.
  reg poison_slverr_reg;
  reg line_slverr_reg;
  reg r_waiting_reg;  // the beat on R waited for RREADY in the last cycle
  wire line_slverr;

  assign line_slverr = (r_out_first && !r_waiting_reg) ? poison_slverr_reg : line_slverr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      poison_slverr_reg <= 1'b0;
      line_slverr_reg <= 1'b0;
      r_waiting_reg <= 1'b0;
    end else begin
      poison_slverr_reg <= cfg_poison_slverr;
      r_waiting_reg <= s_axi_rvalid && !s_axi_rready;
      if (s_axi_rvalid) begin
        line_slverr_reg <= line_slverr;
      end
    end
  end

  // A line with an error code keeps it and never reports poison on RUSER.
  assign s_axi_rresp = !(r_out_poison && line_slverr) ? r_out_resp :
      (r_out_resp == IOCB_RESP_DECERR) ? IOCB_RESP_DECERR : IOCB_RESP_SLVERR;
  assign s_axi_ruser[IOCB_RUSER_POISON_BIT] = r_out_poison && !line_slverr &&
      r_out_resp == IOCB_RESP_OKAY;

endmodule
