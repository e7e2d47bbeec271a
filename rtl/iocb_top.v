// I/O-coherent bridge from an AXI4 slave port to the coherent fabric.
module iocb_top #(
    parameter ADDR_WIDTH = 48,
    parameter DATA_WIDTH = 512,
    parameter ID_WIDTH = 8,
    parameter WRITE_TRACKERS = 128,
    parameter READ_TRACKERS = 256,
    parameter HOMES = 1,
    parameter SNOOP_DEPTH = 8,
    parameter REGIONS = 8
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
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    m_fab_link_req,
    m_fab_link_ack,
    m_fab_rreq_valid,
    m_fab_rreq_opcode,
    m_fab_rreq_txn,
    m_fab_rreq_home,
    m_fab_rreq_addr,
    m_fab_rreq_attr,
    m_fab_rreq_mask,
    m_fab_rreq_allow_retry,
    m_fab_rreq_credit,
    m_fab_wreq_valid,
    m_fab_wreq_opcode,
    m_fab_wreq_txn,
    m_fab_wreq_home,
    m_fab_wreq_addr,
    m_fab_wreq_attr,
    m_fab_wreq_allow_retry,
    m_fab_wreq_credit,
    m_fab_dat_valid,
    m_fab_dat_opcode,
    m_fab_dat_txn,
    m_fab_dat_home,
    m_fab_dat_addr,
    m_fab_dat_mask,
    m_fab_dat_data,
    m_fab_dat_poison,
    m_fab_dat_comp,
    m_fab_dat_atomic,
    m_fab_dat_credit,
    m_fab_rsp_valid,
    m_fab_rsp_opcode,
    m_fab_rsp_txn,
    m_fab_rsp_snoop_id,
    m_fab_rsp_home,
    m_fab_rsp_credit,
    s_fab_snp_valid,
    s_fab_snp_opcode,
    s_fab_snp_id,
    s_fab_snp_home,
    s_fab_snp_addr,
    s_fab_snp_credit,
    s_fab_rsp_valid,
    s_fab_rsp_opcode,
    s_fab_rsp_txn,
    s_fab_rsp_home,
    s_fab_rsp_class,
    s_fab_rsp_error,
    s_fab_rsp_credit,
    s_fab_dat_valid,
    s_fab_dat_opcode,
    s_fab_dat_txn,
    s_fab_dat_home,
    s_fab_dat_error,
    s_fab_dat_poison,
    s_fab_dat_data,
    s_fab_dat_credit,
    irq
);

  `include "iocb_defs.vh"


  localparam STRB_WIDTH = DATA_WIDTH / 8;
  localparam LINE_ADDR_WIDTH = ADDR_WIDTH - IOCB_LINE_OFFSET;
  localparam PAGE_WIDTH = ADDR_WIDTH - IOCB_PAGE_OFFSET;
  localparam PENDING = 4;  // ARs the front end reports for the write probe
  localparam WT_INDEX_WIDTH = $clog2(WRITE_TRACKERS);
  localparam RT_INDEX_WIDTH = $clog2(READ_TRACKERS);
  localparam WT_COUNT_WIDTH = $clog2(2 * WRITE_TRACKERS + 1);
  localparam B_BURSTS = WRITE_TRACKERS;
  localparam R_BURSTS = READ_TRACKERS;
  localparam B_INDEX_WIDTH = $clog2(B_BURSTS);
  localparam R_INDEX_WIDTH = $clog2(R_BURSTS);
  localparam BEATS_PER_LINE = IOCB_LINE_WIDTH / DATA_WIDTH;
  localparam BEAT_INDEX_WIDTH = (BEATS_PER_LINE > 1) ? $clog2(BEATS_PER_LINE) : 1;
  localparam LINE_COUNT_WIDTH = IOCB_PAGE_OFFSET - IOCB_LINE_OFFSET + 1;
  localparam DEV_INDEX_WIDTH = (RT_INDEX_WIDTH > WT_INDEX_WIDTH) ? RT_INDEX_WIDTH : WT_INDEX_WIDTH;
  localparam REGION_CONFIG_WIDTH = 2 * (ADDR_WIDTH - IOCB_PAGE_OFFSET) + IOCB_RTYPE_WIDTH + 1;
  input wire clk;
  input wire rst_n;

  // AXI WRITE ADDRESS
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

  // AXI WRITE DATA
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  input wire [DATA_WIDTH-1:0] s_axi_wdata;
  input wire [STRB_WIDTH-1:0] s_axi_wstrb;
  input wire s_axi_wlast;

  // AXI WRITE RESPONSE
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  output wire [ID_WIDTH-1:0] s_axi_bid;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] s_axi_bresp;

  // AXI READ ADDRESS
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

  // AXI READ DATA
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  output wire [ID_WIDTH-1:0] s_axi_rid;
  output wire [DATA_WIDTH-1:0] s_axi_rdata;
  output wire [IOCB_AXI_RESP_WIDTH-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire [IOCB_RUSER_WIDTH-1:0] s_axi_ruser;

  // APB
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [IOCB_APB_ADDR_WIDTH-1:0] s_apb_paddr;
  input wire [IOCB_APB_DATA_WIDTH-1:0] s_apb_pwdata;
  output wire [IOCB_APB_DATA_WIDTH-1:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // FABRIC LINK
  output wire m_fab_link_req;
  input wire m_fab_link_ack;

  // FABRIC REQUEST, READ LANE
  output wire m_fab_rreq_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rreq_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_rreq_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_rreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_rreq_addr;
  output wire [IOCB_ATTR_WIDTH-1:0] m_fab_rreq_attr;
  output wire [IOCB_LINE_BYTES-1:0] m_fab_rreq_mask;
  output wire m_fab_rreq_allow_retry;
  input wire m_fab_rreq_credit;

  // FABRIC REQUEST, WRITE LANE
  output wire m_fab_wreq_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_wreq_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_wreq_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_wreq_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_wreq_addr;
  output wire [IOCB_ATTR_WIDTH-1:0] m_fab_wreq_attr;
  output wire m_fab_wreq_allow_retry;
  input wire m_fab_wreq_credit;

  // FABRIC DATA OUT
  output wire m_fab_dat_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_dat_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_dat_txn;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_dat_home;
  output wire [LINE_ADDR_WIDTH-1:0] m_fab_dat_addr;
  output wire [IOCB_LINE_BYTES-1:0] m_fab_dat_mask;
  output wire [IOCB_LINE_WIDTH-1:0] m_fab_dat_data;
  output wire m_fab_dat_poison;
  output wire m_fab_dat_comp;
  output wire [IOCB_OPCODE_WIDTH-1:0] m_fab_dat_atomic;
  input wire m_fab_dat_credit;

  // FABRIC RESPONSE OUT
  output wire m_fab_rsp_valid;
  output wire [IOCB_FAB_OPCODE_WIDTH-1:0] m_fab_rsp_opcode;
  output wire [IOCB_TXN_WIDTH-1:0] m_fab_rsp_txn;
  output wire [IOCB_SNOOP_ID_WIDTH-1:0] m_fab_rsp_snoop_id;
  output wire [IOCB_HOME_WIDTH-1:0] m_fab_rsp_home;
  input wire m_fab_rsp_credit;

  // FABRIC SNOOP IN
  input wire s_fab_snp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_snp_opcode;
  input wire [IOCB_SNOOP_ID_WIDTH-1:0] s_fab_snp_id;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_snp_home;
  input wire [LINE_ADDR_WIDTH-1:0] s_fab_snp_addr;
  output wire s_fab_snp_credit;

  // FABRIC RESPONSE IN
  input wire s_fab_rsp_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_rsp_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_rsp_txn;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_rsp_home;
  input wire s_fab_rsp_class;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_rsp_error;
  output wire s_fab_rsp_credit;

  // FABRIC DATA IN
  input wire s_fab_dat_valid;
  input wire [IOCB_FAB_OPCODE_WIDTH-1:0] s_fab_dat_opcode;
  input wire [IOCB_TXN_WIDTH-1:0] s_fab_dat_txn;
  input wire [IOCB_HOME_WIDTH-1:0] s_fab_dat_home;
  input wire [IOCB_FAB_ERROR_WIDTH-1:0] s_fab_dat_error;
  input wire s_fab_dat_poison;
  input wire [IOCB_LINE_WIDTH-1:0] s_fab_dat_data;
  output wire s_fab_dat_credit;

  // INTERRUPT
  output wire irq;


  // ADDRESS MAP LOOKUPS
  wire [ADDR_WIDTH-1:0] aw_map_addr;
  wire [IOCB_RTYPE_WIDTH-1:0] aw_map_type;
  wire [ADDR_WIDTH-1:0] ar_map_addr;
  wire [IOCB_RTYPE_WIDTH-1:0] ar_map_type;

  // WRITE LINE OPERATIONS
  wire wline_valid;
  wire wline_ready;
  wire [ID_WIDTH-1:0] wline_id;
  wire [IOCB_TAG_WIDTH-1:0] wline_tag;
  wire wline_relaxed;
  wire wline_ido;
  wire wline_poison;
  wire wline_nosnoop;
  wire [IOCB_OPCODE_WIDTH-1:0] wline_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] wline_rtype;
  wire [LINE_ADDR_WIDTH-1:0] wline_line;
  wire [IOCB_STAMP_WIDTH-1:0] wline_stamp;
  wire [B_INDEX_WIDTH-1:0] wline_bidx;
  wire [R_INDEX_WIDTH-1:0] wline_rbidx;
  wire wline_hold;
  wire [WT_INDEX_WIDTH-1:0] wline_index;

  // READ LINE OPERATIONS
  wire rline_valid;
  wire rline_ready;
  wire [ID_WIDTH-1:0] rline_id;
  wire [IOCB_TAG_WIDTH-1:0] rline_tag;
  wire rline_relaxed;
  wire rline_ido;
  wire rline_nosnoop;
  wire [IOCB_OPCODE_WIDTH-1:0] rline_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] rline_rtype;
  wire [LINE_ADDR_WIDTH-1:0] rline_line;
  wire [IOCB_LINE_BYTES-1:0] rline_mask;
  wire [IOCB_STAMP_WIDTH-1:0] rline_stamp;
  wire [IOCB_STAMP_WIDTH-1:0] read_frontier;
  wire [PENDING-1:0] read_pending_valid;
  wire [PENDING*PAGE_WIDTH-1:0] read_pending_page;
  wire wkey_load;
  wire [ID_WIDTH-1:0] wkey_id;
  wire [IOCB_TAG_WIDTH-1:0] wkey_tag;
  wire [LINE_ADDR_WIDTH-1:0] wkey_line;
  wire [IOCB_OPCODE_WIDTH-1:0] wkey_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] wkey_rtype;
  wire [IOCB_STAMP_WIDTH-1:0] wkey_stamp;
  wire rkey_load;
  wire [ID_WIDTH-1:0] rkey_id;
  wire [IOCB_TAG_WIDTH-1:0] rkey_tag;
  wire rkey_ido;
  wire [LINE_ADDR_WIDTH-1:0] rkey_line;
  wire [IOCB_STAMP_WIDTH-1:0] rkey_stamp;
  wire [R_INDEX_WIDTH-1:0] rline_rbidx;
  wire rline_hold;

  // BURST RECORDS
  wire bburst_valid;
  wire bburst_ready;
  wire [ID_WIDTH-1:0] bburst_id;
  wire [LINE_COUNT_WIDTH-1:0] bburst_lines;
  wire [IOCB_AXI_RESP_WIDTH-1:0] bburst_resp;
  wire [B_INDEX_WIDTH-1:0] bburst_index;
  wire bburst_atomic;
  wire rburst_valid;
  wire rburst_ready;
  wire [ID_WIDTH-1:0] rburst_id;
  wire [IOCB_PAGE_OFFSET-1:0] rburst_addr;
  wire [IOCB_AXI_LEN_WIDTH-1:0] rburst_len;
  wire [IOCB_AXI_SIZE_WIDTH-1:0] rburst_size;
  wire [IOCB_AXI_BURST_WIDTH-1:0] rburst_burst;
  wire [LINE_COUNT_WIDTH-1:0] rburst_lines;
  wire [IOCB_AXI_RESP_WIDTH-1:0] rburst_resp;
  wire [R_INDEX_WIDTH-1:0] rburst_index;

  // OWNERSHIP BUFFER FILL
  wire obuf_write_valid;
  wire [WT_INDEX_WIDTH-1:0] obuf_write_index;
  wire [IOCB_LINE_WIDTH-1:0] obuf_write_data;
  wire [IOCB_LINE_WIDTH-1:0] obuf_write_mask;
  wire line_done_valid;
  wire [WT_INDEX_WIDTH-1:0] line_done_index;
  wire [IOCB_LINE_BYTES-1:0] line_done_mask;

  // AXI RESPONSES FROM THE REORDER UNIT
  wire b_valid;
  wire b_ready;
  wire [ID_WIDTH-1:0] b_id;
  wire [IOCB_AXI_RESP_WIDTH-1:0] b_resp;
  wire b_atomic;
  wire b_local;
  wire [RT_INDEX_WIDTH-1:0] b_rt;
  wire r_valid;
  wire r_ready;
  wire [ID_WIDTH-1:0] r_id;
  wire [DATA_WIDTH-1:0] r_data;
  wire [IOCB_AXI_RESP_WIDTH-1:0] r_resp;
  wire r_last;
  wire r_poison;
  wire r_first;

  // WRITE TRACKER ALLOCATION
  wire wt_free_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_free_index;
  wire wt_alloc_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_alloc_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_alloc_line;
  wire [IOCB_OPCODE_WIDTH-1:0] wt_alloc_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] wt_alloc_rtype;
  wire wt_alloc_nosnoop;
  wire wt_alloc_poison;
  wire [B_INDEX_WIDTH-1:0] wt_alloc_bidx;
  wire [RT_INDEX_WIDTH-1:0] wt_alloc_rt_index;
  wire bar_alloc_valid;
  wire [B_INDEX_WIDTH-1:0] bar_alloc_bidx;

  // READ TRACKER ALLOCATION
  wire rt_free_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_free_index;
  wire rt_alloc_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_alloc_index;
  wire [LINE_ADDR_WIDTH-1:0] rt_alloc_line;
  wire [IOCB_OPCODE_WIDTH-1:0] rt_alloc_opcode;
  wire [IOCB_RTYPE_WIDTH-1:0] rt_alloc_rtype;
  wire rt_alloc_nosnoop;
  wire rt_alloc_relaxed;
  wire [IOCB_LINE_BYTES-1:0] rt_alloc_mask;
  wire [R_INDEX_WIDTH-1:0] rt_alloc_rbidx;
  wire [WT_INDEX_WIDTH-1:0] rt_alloc_wt_index;

  // ORDERING STATE
  wire [WRITE_TRACKERS-1:0] wt_may_request;
  wire [WRITE_TRACKERS-1:0] wt_reads_in;
  wire [WRITE_TRACKERS-1:0] wt_may_commit;
  wire [WRITE_TRACKERS-1:0] wt_chain_valid;
  wire [WRITE_TRACKERS*WT_INDEX_WIDTH-1:0] wt_chain_index_flat;
  wire [WRITE_TRACKERS-1:0] wt_barrier_blocked;
  wire [READ_TRACKERS-1:0] rt_may_issue;
  wire rt_alloc_may_issue;
  wire rt_alloc_order_point;
  wire [READ_TRACKERS-1:0] rt_order_point;

  // WRITE PROBE
  wire rt_link_valid;
  wire [LINE_ADDR_WIDTH-1:0] rt_link_line;
  wire rt_link_may_issue;
  wire wt_probe_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_probe_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_probe_line;
  wire wt_probe_aged;
  wire wt_probe_free;
  wire rt_probe_valid;
  wire [WT_INDEX_WIDTH-1:0] rt_probe_index;
  wire rt_probe_blocked;
  // No unit reads these vectors. The bound cover points read the IDs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WRITE_TRACKERS*ID_WIDTH-1:0] wt_id_flat;
  wire [WRITE_TRACKERS*IOCB_TAG_WIDTH-1:0] wt_tag_flat;
  wire [READ_TRACKERS*ID_WIDTH-1:0] rt_id_flat;
  wire [READ_TRACKERS*IOCB_TAG_WIDTH-1:0] rt_tag_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ID_WIDTH-1:0] wt_alloc_id;
  wire [IOCB_TAG_WIDTH-1:0] wt_alloc_tag;
  wire [ID_WIDTH-1:0] rt_alloc_id;
  wire [IOCB_TAG_WIDTH-1:0] rt_alloc_tag;

  // WRITE TRACKER STATE
  wire [WRITE_TRACKERS*LINE_ADDR_WIDTH-1:0] wt_line_flat;
  wire [WRITE_TRACKERS-1:0] wt_busy;
  wire [WRITE_TRACKERS-1:0] wt_holdable;
  wire [WRITE_TRACKERS-1:0] wt_releasable;
  wire wt_commit_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_commit_index;
  wire [LINE_ADDR_WIDTH-1:0] wt_commit_line;
  wire wt_retire_valid;
  wire [WT_INDEX_WIDTH-1:0] wt_retire_index;
  wire wt_bdone_valid;
  wire [B_INDEX_WIDTH-1:0] wt_bdone_bidx;
  wire [IOCB_AXI_RESP_WIDTH-1:0] wt_bdone_resp;
  wire [RT_INDEX_WIDTH-1:0] wt_bdone_rt_index;

  // ATOMICS
  wire atomic_done_valid;
  wire atomic_done_ready;
  wire [WT_INDEX_WIDTH-1:0] atomic_done_index;
  wire [IOCB_AXI_RESP_WIDTH-1:0] atomic_done_resp;
  wire atomic_bsent_valid;
  wire [RT_INDEX_WIDTH-1:0] atomic_bsent_index;
  wire atomic_sent_valid;

  // READ TRACKER STATE
  wire [READ_TRACKERS*LINE_ADDR_WIDTH-1:0] rt_line_flat;
  wire [READ_TRACKERS-1:0] rt_watched;
  wire [READ_TRACKERS-1:0] rt_ready;
  wire [READ_TRACKERS*IOCB_AXI_RESP_WIDTH-1:0] rt_resp_flat;
  wire [READ_TRACKERS-1:0] rt_poison;
  wire rt_release_valid;
  wire [RT_INDEX_WIDTH-1:0] rt_release_index;
  wire rdata_read_valid;
  wire [RT_INDEX_WIDTH-1:0] rdata_read_index;
  wire [BEAT_INDEX_WIDTH-1:0] rdata_read_beat;
  wire [DATA_WIDTH-1:0] rdata_read_data;
  wire rt_device_done_valid;

  // SNOOP DECISIONS
  wire snp_release_valid;
  wire [WT_INDEX_WIDTH-1:0] snp_release_index;
  wire snp_hold_valid;
  wire [WT_INDEX_WIDTH-1:0] snp_hold_index;
  wire [READ_TRACKERS-1:0] snp_mark;

  // DEVICE ORDER AND BARRIERS
  wire dev_go_write;
  wire wt_go_valid;
  wire [DEV_INDEX_WIDTH-1:0] wt_go_index;
  wire rt_go_valid;
  wire [DEV_INDEX_WIDTH-1:0] rt_go_index;
  wire bar_bdone_valid;
  wire [B_INDEX_WIDTH-1:0] bar_bdone_bidx;
  wire wlast_valid;
  wire [B_INDEX_WIDTH-1:0] wlast_bidx;

  // FABRIC PORT, WRITE TRACKER SIDE
  wire wreq_valid;
  wire wreq_ready;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] wreq_opcode;
  wire [WT_INDEX_WIDTH-1:0] wreq_index;
  wire [IOCB_HOME_WIDTH-1:0] wreq_home;
  wire [LINE_ADDR_WIDTH-1:0] wreq_line;
  wire [IOCB_ATTR_WIDTH-1:0] wreq_attr;
  wire wreq_allow_retry;
  wire wb_valid;
  wire wb_ready;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] wb_opcode;
  wire [WT_INDEX_WIDTH-1:0] wb_index;
  wire [IOCB_HOME_WIDTH-1:0] wb_home;
  wire [LINE_ADDR_WIDTH-1:0] wb_line;
  wire [IOCB_LINE_BYTES-1:0] wb_mask;
  wire [IOCB_LINE_WIDTH-1:0] wb_data;
  wire wb_poison;
  wire wb_comp;
  wire wb_reserved;
  wire [IOCB_OPCODE_WIDTH-1:0] wb_atomic;
  wire [RT_INDEX_WIDTH-1:0] wb_rt_index;
  wire [IOCB_CREDIT_WIDTH-1:0] wb_credits;
  wire ack_valid;
  wire ack_ready;
  wire [WT_INDEX_WIDTH-1:0] ack_index;
  wire [IOCB_HOME_WIDTH-1:0] ack_home;
  wire wrsp_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] wrsp_opcode;
  wire [WT_INDEX_WIDTH-1:0] wrsp_index;
  wire [IOCB_FAB_ERROR_WIDTH-1:0] wrsp_error;
  wire wregrant_valid;
  wire [WT_INDEX_WIDTH-1:0] wregrant_index;
  wire wdat_valid;
  wire [WT_INDEX_WIDTH-1:0] wdat_index;
  wire [IOCB_LINE_WIDTH-1:0] wdat_data;
  wire wdat_poison;
  wire [IOCB_FAB_ERROR_WIDTH-1:0] wdat_error;

  // FABRIC PORT, READ TRACKER SIDE
  wire rreq_valid;
  wire rreq_ready;
  wire rreq_spare;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] rreq_opcode;
  wire [RT_INDEX_WIDTH-1:0] rreq_index;
  wire [IOCB_HOME_WIDTH-1:0] rreq_home;
  wire [LINE_ADDR_WIDTH-1:0] rreq_line;
  wire [IOCB_ATTR_WIDTH-1:0] rreq_attr;
  wire [IOCB_LINE_BYTES-1:0] rreq_mask;
  wire rreq_allow_retry;
  wire rrsp_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] rrsp_opcode;
  wire [RT_INDEX_WIDTH-1:0] rrsp_index;
  wire [IOCB_FAB_ERROR_WIDTH-1:0] rrsp_error;
  wire rregrant_valid;
  wire [RT_INDEX_WIDTH-1:0] rregrant_index;
  wire rdat_valid;
  wire [RT_INDEX_WIDTH-1:0] rdat_index;
  wire [IOCB_LINE_WIDTH-1:0] rdat_data;
  wire rdat_poison;
  wire [IOCB_FAB_ERROR_WIDTH-1:0] rdat_error;

  // FABRIC PORT, SNOOP SIDE
  wire snp_valid;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] snp_opcode;
  wire [IOCB_SNOOP_ID_WIDTH-1:0] snp_id;
  wire [IOCB_HOME_WIDTH-1:0] snp_home;
  wire [LINE_ADDR_WIDTH-1:0] snp_line;
  wire snprsp_valid;
  wire snprsp_ready;
  wire [IOCB_FAB_OPCODE_WIDTH-1:0] snprsp_opcode;
  wire [IOCB_SNOOP_ID_WIDTH-1:0] snprsp_id;
  wire [IOCB_HOME_WIDTH-1:0] snprsp_home;
  wire snp_retire_valid;
  wire snp_retire_held;
  wire link_up;

  // CONFIGURATION
  wire [REGIONS*REGION_CONFIG_WIDTH-1:0] cfg_regions;
  wire [IOCB_RTYPE_WIDTH-1:0] cfg_default_type;
  wire [IOCB_HOMES_MAX*IOCB_HOME_WIDTH-1:0] cfg_home_table;
  wire cfg_poison_slverr;
  wire [IOCB_TIMEOUT_WIDTH-1:0] cfg_timeout;
  wire timeout_tick;

  // ERROR EVENTS
  wire fe_err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] fe_err_type;
  wire [ADDR_WIDTH-1:0] fe_err_addr;
  wire [ID_WIDTH-1:0] fe_err_id;
  wire [IOCB_TAG_WIDTH-1:0] fe_err_tag;
  wire wt_err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] wt_err_type;
  wire [LINE_ADDR_WIDTH-1:0] wt_err_line;
  wire [ID_WIDTH-1:0] wt_err_id;
  wire [IOCB_TAG_WIDTH-1:0] wt_err_tag;
  wire [IOCB_ERR_TYPES*WT_COUNT_WIDTH-1:0] wt_err_counts;
  wire rt_err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] rt_err_type;
  wire [LINE_ADDR_WIDTH-1:0] rt_err_line;
  wire [ID_WIDTH-1:0] rt_err_id;
  wire [IOCB_TAG_WIDTH-1:0] rt_err_tag;
  wire fp_err_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] fp_err_type;
  wire [LINE_ADDR_WIDTH-1:0] fp_err_line;
  wire [IOCB_FP_ERROR_COUNT_WIDTH-1:0] fp_err_count;

  // ERROR LOG
  wire [IOCB_ERR_TYPES-1:0] int_status;
  wire [IOCB_ERR_TYPES-1:0] int_mask;
  wire [IOCB_ERR_TYPES-1:0] int_clear;
  wire log_valid;
  wire [IOCB_ERR_TYPE_WIDTH-1:0] log_type;
  wire [ADDR_WIDTH-1:0] log_addr;
  wire [ID_WIDTH-1:0] log_id;
  wire [IOCB_TAG_WIDTH-1:0] log_tag;
  wire log_clear;
  wire [IOCB_ERR_TYPES*IOCB_ERR_COUNT_WIDTH-1:0] err_counts;

  iocb_axi_front #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .R_BURSTS(R_BURSTS)
  ) u_axi_front (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .aw_map_addr(aw_map_addr),
      .aw_map_type(aw_map_type),
      .ar_map_addr(ar_map_addr),
      .ar_map_type(ar_map_type),
      .m_wkey_load(wkey_load),
      .m_wkey_id(wkey_id),
      .m_wkey_tag(wkey_tag),
      .m_wkey_line(wkey_line),
      .m_wkey_opcode(wkey_opcode),
      .m_wkey_rtype(wkey_rtype),
      .m_wkey_stamp(wkey_stamp),
      .m_rkey_load(rkey_load),
      .m_rkey_id(rkey_id),
      .m_rkey_tag(rkey_tag),
      .m_rkey_ido(rkey_ido),
      .m_rkey_line(rkey_line),
      .m_rkey_stamp(rkey_stamp),
      .m_wline_valid(wline_valid),
      .m_wline_ready(wline_ready),
      .m_wline_id(wline_id),
      .m_wline_tag(wline_tag),
      .m_wline_relaxed(wline_relaxed),
      .m_wline_ido(wline_ido),
      .m_wline_poison(wline_poison),
      .m_wline_nosnoop(wline_nosnoop),
      .m_wline_opcode(wline_opcode),
      .m_wline_rtype(wline_rtype),
      .m_wline_line(wline_line),
      .m_wline_stamp(wline_stamp),
      .m_wline_bidx(wline_bidx),
      .m_wline_index(wline_index),
      .m_wline_rbidx(wline_rbidx),
      .m_wline_hold(wline_hold),
      .m_rline_valid(rline_valid),
      .m_rline_ready(rline_ready),
      .m_rline_id(rline_id),
      .m_rline_tag(rline_tag),
      .m_rline_relaxed(rline_relaxed),
      .m_rline_ido(rline_ido),
      .m_rline_nosnoop(rline_nosnoop),
      .m_rline_opcode(rline_opcode),
      .m_rline_rtype(rline_rtype),
      .m_rline_line(rline_line),
      .m_rline_mask(rline_mask),
      .m_rline_stamp(rline_stamp),
      .m_read_frontier(read_frontier),
      .m_read_pending_valid(read_pending_valid),
      .m_read_pending_page(read_pending_page),
      .m_rline_rbidx(rline_rbidx),
      .m_rline_hold(rline_hold),
      .m_bburst_valid(bburst_valid),
      .m_bburst_ready(bburst_ready),
      .m_bburst_id(bburst_id),
      .m_bburst_lines(bburst_lines),
      .m_bburst_resp(bburst_resp),
      .m_bburst_index(bburst_index),
      .m_bburst_atomic(bburst_atomic),
      .m_rburst_valid(rburst_valid),
      .m_rburst_ready(rburst_ready),
      .m_rburst_id(rburst_id),
      .m_rburst_addr(rburst_addr),
      .m_rburst_len(rburst_len),
      .m_rburst_size(rburst_size),
      .m_rburst_burst(rburst_burst),
      .m_rburst_lines(rburst_lines),
      .m_rburst_resp(rburst_resp),
      .m_rburst_index(rburst_index),
      .m_obuf_write_valid(obuf_write_valid),
      .m_obuf_write_index(obuf_write_index),
      .m_obuf_write_data(obuf_write_data),
      .m_obuf_write_mask(obuf_write_mask),
      .m_line_done_valid(line_done_valid),
      .m_line_done_index(line_done_index),
      .m_line_done_mask(line_done_mask),
      .s_b_valid(b_valid),
      .s_b_ready(b_ready),
      .s_b_id(b_id),
      .s_b_resp(b_resp),
      .s_b_atomic(b_atomic),
      .s_b_local(b_local),
      .s_b_rt(b_rt),
      .m_bsent_valid(atomic_bsent_valid),
      .m_bsent_index(atomic_bsent_index),
      .m_wlast_valid(wlast_valid),
      .m_wlast_bidx(wlast_bidx),
      .s_r_valid(r_valid),
      .s_r_ready(r_ready),
      .s_r_id(r_id),
      .s_r_data(r_data),
      .s_r_resp(r_resp),
      .s_r_last(r_last),
      .s_r_poison(r_poison),
      .s_r_first(r_first),
      .cfg_poison_slverr(cfg_poison_slverr),
      .err_valid(fe_err_valid),
      .err_type(fe_err_type),
      .err_addr(fe_err_addr),
      .err_id(fe_err_id),
      .err_tag(fe_err_tag)
  );

  iocb_addr_map #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .REGIONS(REGIONS)
  ) u_addr_map (
      .cfg_regions(cfg_regions),
      .cfg_default_type(cfg_default_type),
      .aw_addr(aw_map_addr),
      .aw_type(aw_map_type),
      .ar_addr(ar_map_addr),
      .ar_type(ar_map_type)
  );

  iocb_order_table #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .R_BURSTS(R_BURSTS)
  ) u_order_table (
      .clk(clk),
      .rst_n(rst_n),
      .s_wkey_load(wkey_load),
      .s_wkey_id(wkey_id),
      .s_wkey_tag(wkey_tag),
      .s_wkey_line(wkey_line),
      .s_wkey_opcode(wkey_opcode),
      .s_wkey_rtype(wkey_rtype),
      .s_wkey_stamp(wkey_stamp),
      .s_rkey_load(rkey_load),
      .s_rkey_id(rkey_id),
      .s_rkey_tag(rkey_tag),
      .s_rkey_ido(rkey_ido),
      .s_rkey_line(rkey_line),
      .s_rkey_stamp(rkey_stamp),
      .s_wline_valid(wline_valid),
      .s_wline_ready(wline_ready),
      .s_wline_id(wline_id),
      .s_wline_tag(wline_tag),
      .s_wline_relaxed(wline_relaxed),
      .s_wline_ido(wline_ido),
      .s_wline_poison(wline_poison),
      .s_wline_nosnoop(wline_nosnoop),
      .s_wline_opcode(wline_opcode),
      .s_wline_rtype(wline_rtype),
      .s_wline_line(wline_line),
      .s_wline_stamp(wline_stamp),
      .s_wline_bidx(wline_bidx),
      .s_wline_rbidx(wline_rbidx),
      .s_wline_hold(wline_hold),
      .s_wline_index(wline_index),
      .s_rline_valid(rline_valid),
      .s_rline_ready(rline_ready),
      .s_rline_id(rline_id),
      .s_rline_tag(rline_tag),
      .s_rline_relaxed(rline_relaxed),
      .s_rline_ido(rline_ido),
      .s_rline_nosnoop(rline_nosnoop),
      .s_rline_opcode(rline_opcode),
      .s_rline_rtype(rline_rtype),
      .s_rline_line(rline_line),
      .s_rline_mask(rline_mask),
      .s_rline_stamp(rline_stamp),
      .s_read_frontier(read_frontier),
      .s_rline_rbidx(rline_rbidx),
      .s_rline_hold(rline_hold),
      .wt_free_valid(wt_free_valid),
      .wt_free_index(wt_free_index),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_line(wt_alloc_line),
      .wt_alloc_opcode(wt_alloc_opcode),
      .wt_alloc_rtype(wt_alloc_rtype),
      .wt_alloc_nosnoop(wt_alloc_nosnoop),
      .wt_alloc_poison(wt_alloc_poison),
      .wt_alloc_bidx(wt_alloc_bidx),
      .wt_alloc_rt_index(wt_alloc_rt_index),
      .wt_alloc_id(wt_alloc_id),
      .wt_alloc_tag(wt_alloc_tag),
      .bar_alloc_valid(bar_alloc_valid),
      .bar_alloc_bidx(bar_alloc_bidx),
      .bar_bdone_valid(bar_bdone_valid),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_rtype(rt_alloc_rtype),
      .rt_alloc_nosnoop(rt_alloc_nosnoop),
      .rt_alloc_relaxed(rt_alloc_relaxed),
      .rt_alloc_mask(rt_alloc_mask),
      .rt_alloc_rbidx(rt_alloc_rbidx),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_alloc_id(rt_alloc_id),
      .rt_alloc_tag(rt_alloc_tag),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_alloc_order_point(rt_alloc_order_point),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .wt_barrier_blocked(wt_barrier_blocked),
      .wt_may_request(wt_may_request),
      .wt_reads_in(wt_reads_in),
      .wt_may_commit(wt_may_commit),
      .wt_chain_valid(wt_chain_valid),
      .wt_chain_index_flat(wt_chain_index_flat),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .wt_id_flat(wt_id_flat),
      .wt_tag_flat(wt_tag_flat),
      .rt_id_flat(rt_id_flat),
      .rt_tag_flat(rt_tag_flat)
  );

  iocb_write_tracker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_write_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .wt_free_valid(wt_free_valid),
      .wt_free_index(wt_free_index),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_line(wt_alloc_line),
      .wt_alloc_opcode(wt_alloc_opcode),
      .wt_alloc_rtype(wt_alloc_rtype),
      .wt_alloc_nosnoop(wt_alloc_nosnoop),
      .wt_alloc_poison(wt_alloc_poison),
      .wt_alloc_bidx(wt_alloc_bidx),
      .wt_alloc_rt_index(wt_alloc_rt_index),
      .wt_alloc_id(wt_alloc_id),
      .wt_alloc_tag(wt_alloc_tag),
      .obuf_write_valid(obuf_write_valid),
      .obuf_write_index(obuf_write_index),
      .obuf_write_data(obuf_write_data),
      .obuf_write_mask(obuf_write_mask),
      .line_done_valid(line_done_valid),
      .line_done_index(line_done_index),
      .line_done_mask(line_done_mask),
      .wt_may_request(wt_may_request),
      .wt_reads_in(wt_reads_in),
      .wt_may_commit(wt_may_commit),
      .wt_chain_valid(wt_chain_valid),
      .wt_chain_index_flat(wt_chain_index_flat),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked),
      .dev_go_valid(wt_go_valid),
      .dev_go_write(dev_go_write),
      .dev_go_index(wt_go_index),
      .snp_release_valid(snp_release_valid),
      .snp_release_index(snp_release_index),
      .snp_hold_valid(snp_hold_valid),
      .snp_hold_index(snp_hold_index),
      .cfg_home_table(cfg_home_table),
      .timeout_tick(timeout_tick),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_holdable(wt_holdable),
      .wt_releasable(wt_releasable),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_index(wt_commit_index),
      .wt_commit_line(wt_commit_line),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .wt_bdone_valid(wt_bdone_valid),
      .wt_bdone_bidx(wt_bdone_bidx),
      .wt_bdone_resp(wt_bdone_resp),
      .wt_bdone_rt_index(wt_bdone_rt_index),
      .s_atomic_done_valid(atomic_done_valid),
      .s_atomic_done_ready(atomic_done_ready),
      .s_atomic_done_index(atomic_done_index),
      .s_atomic_done_resp(atomic_done_resp),
      .m_wreq_valid(wreq_valid),
      .m_wreq_ready(wreq_ready),
      .m_wreq_opcode(wreq_opcode),
      .m_wreq_index(wreq_index),
      .m_wreq_home(wreq_home),
      .m_wreq_line(wreq_line),
      .m_wreq_attr(wreq_attr),
      .m_wreq_allow_retry(wreq_allow_retry),
      .m_wb_valid(wb_valid),
      .m_wb_ready(wb_ready),
      .m_wb_opcode(wb_opcode),
      .m_wb_index(wb_index),
      .m_wb_home(wb_home),
      .m_wb_line(wb_line),
      .m_wb_mask(wb_mask),
      .m_wb_data(wb_data),
      .m_wb_poison(wb_poison),
      .m_wb_comp(wb_comp),
      .m_wb_reserved(wb_reserved),
      .m_wb_atomic(wb_atomic),
      .m_wb_rt_index(wb_rt_index),
      .m_wb_credits(wb_credits),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_index(ack_index),
      .m_ack_home(ack_home),
      .s_wrsp_valid(wrsp_valid),
      .s_wrsp_opcode(wrsp_opcode),
      .s_wrsp_index(wrsp_index),
      .s_wrsp_error(wrsp_error),
      .s_wregrant_valid(wregrant_valid),
      .s_wregrant_index(wregrant_index),
      .s_wdat_valid(wdat_valid),
      .s_wdat_index(wdat_index),
      .s_wdat_data(wdat_data),
      .s_wdat_poison(wdat_poison),
      .s_wdat_error(wdat_error),
      .err_valid(wt_err_valid),
      .err_type(wt_err_type),
      .err_line(wt_err_line),
      .err_id(wt_err_id),
      .err_tag(wt_err_tag),
      .err_counts(wt_err_counts)
  );

  iocb_read_tracker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS)
  ) u_read_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .rt_free_valid(rt_free_valid),
      .rt_free_index(rt_free_index),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_line(rt_alloc_line),
      .rt_alloc_opcode(rt_alloc_opcode),
      .rt_alloc_rtype(rt_alloc_rtype),
      .rt_alloc_nosnoop(rt_alloc_nosnoop),
      .rt_alloc_relaxed(rt_alloc_relaxed),
      .rt_alloc_mask(rt_alloc_mask),
      .rt_alloc_wt_index(rt_alloc_wt_index),
      .rt_alloc_may_issue(rt_alloc_may_issue),
      .rt_alloc_order_point(rt_alloc_order_point),
      .rt_may_issue(rt_may_issue),
      .rt_order_point(rt_order_point),
      .snp_mark(snp_mark),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_line(wt_commit_line),
      .atomic_sent_valid(atomic_sent_valid),
      .atomic_sent_index(wb_rt_index),
      .atomic_sent_line(wb_line),
      .atomic_bsent_valid(atomic_bsent_valid),
      .atomic_bsent_index(atomic_bsent_index),
      .m_atomic_done_valid(atomic_done_valid),
      .m_atomic_done_ready(atomic_done_ready),
      .m_atomic_done_index(atomic_done_index),
      .m_atomic_done_resp(atomic_done_resp),
      .dev_go_valid(rt_go_valid),
      .dev_go_write(dev_go_write),
      .dev_go_index(rt_go_index),
      .cfg_home_table(cfg_home_table),
      .timeout_tick(timeout_tick),
      .rt_line_flat(rt_line_flat),
      .rt_watched(rt_watched),
      .rt_ready(rt_ready),
      .rt_resp_flat(rt_resp_flat),
      .rt_poison(rt_poison),
      .rt_release_valid(rt_release_valid),
      .rt_release_index(rt_release_index),
      .rdata_read_valid(rdata_read_valid),
      .rdata_read_index(rdata_read_index),
      .rdata_read_beat(rdata_read_beat),
      .rdata_read_data(rdata_read_data),
      .rt_device_done_valid(rt_device_done_valid),
      .m_rreq_valid(rreq_valid),
      .m_rreq_ready(rreq_ready),
      .m_rreq_spare(rreq_spare),
      .m_rreq_opcode(rreq_opcode),
      .m_rreq_index(rreq_index),
      .m_rreq_home(rreq_home),
      .m_rreq_line(rreq_line),
      .m_rreq_attr(rreq_attr),
      .m_rreq_mask(rreq_mask),
      .m_rreq_allow_retry(rreq_allow_retry),
      .s_rrsp_valid(rrsp_valid),
      .s_rrsp_opcode(rrsp_opcode),
      .s_rrsp_index(rrsp_index),
      .s_rrsp_error(rrsp_error),
      .s_rregrant_valid(rregrant_valid),
      .s_rregrant_index(rregrant_index),
      .s_rdat_valid(rdat_valid),
      .s_rdat_index(rdat_index),
      .s_rdat_data(rdat_data),
      .s_rdat_poison(rdat_poison),
      .s_rdat_error(rdat_error),
      .err_valid(rt_err_valid),
      .err_type(rt_err_type),
      .err_line(rt_err_line),
      .err_id(rt_err_id),
      .err_tag(rt_err_tag),
      .rt_alloc_id(rt_alloc_id),
      .rt_alloc_tag(rt_alloc_tag),
      .rt_link_valid(rt_link_valid),
      .rt_link_line(rt_link_line),
      .rt_link_may_issue(rt_link_may_issue),
      .wt_probe_valid(wt_probe_valid),
      .wt_probe_index(wt_probe_index),
      .wt_probe_line(wt_probe_line),
      .wt_probe_aged(wt_probe_aged),
      .wt_probe_free(wt_probe_free),
      .ar_pending_valid(read_pending_valid),
      .ar_pending_page(read_pending_page),
      .rt_probe_valid(rt_probe_valid),
      .rt_probe_index(rt_probe_index),
      .rt_probe_blocked(rt_probe_blocked)
  );

  iocb_resp_rob #(
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS),
      .R_BURSTS(R_BURSTS)
  ) u_resp_rob (
      .clk(clk),
      .rst_n(rst_n),
      .s_bburst_valid(bburst_valid),
      .s_bburst_ready(bburst_ready),
      .s_bburst_id(bburst_id),
      .s_bburst_lines(bburst_lines),
      .s_bburst_resp(bburst_resp),
      .s_bburst_atomic(bburst_atomic),
      .s_bburst_index(bburst_index),
      .s_rburst_valid(rburst_valid),
      .s_rburst_ready(rburst_ready),
      .s_rburst_id(rburst_id),
      .s_rburst_addr(rburst_addr),
      .s_rburst_len(rburst_len),
      .s_rburst_size(rburst_size),
      .s_rburst_burst(rburst_burst),
      .s_rburst_lines(rburst_lines),
      .s_rburst_resp(rburst_resp),
      .s_rburst_index(rburst_index),
      .wt_bdone_valid(wt_bdone_valid),
      .wt_bdone_bidx(wt_bdone_bidx),
      .wt_bdone_resp(wt_bdone_resp),
      .wt_bdone_rt_index(wt_bdone_rt_index),
      .bar_bdone_valid(bar_bdone_valid),
      .bar_bdone_bidx(bar_bdone_bidx),
      .wlast_valid(wlast_valid),
      .wlast_bidx(wlast_bidx),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_rbidx(rt_alloc_rbidx),
      .rt_ready(rt_ready),
      .rt_resp_flat(rt_resp_flat),
      .rt_poison(rt_poison),
      .rt_release_valid(rt_release_valid),
      .rt_release_index(rt_release_index),
      .rdata_read_valid(rdata_read_valid),
      .rdata_read_index(rdata_read_index),
      .rdata_read_beat(rdata_read_beat),
      .rdata_read_data(rdata_read_data),
      .m_b_valid(b_valid),
      .m_b_ready(b_ready),
      .m_b_id(b_id),
      .m_b_resp(b_resp),
      .m_b_atomic(b_atomic),
      .m_b_local(b_local),
      .m_b_rt(b_rt),
      .m_r_valid(r_valid),
      .m_r_ready(r_ready),
      .m_r_id(r_id),
      .m_r_data(r_data),
      .m_r_resp(r_resp),
      .m_r_last(r_last),
      .m_r_poison(r_poison),
      .m_r_first(r_first)
  );

  iocb_snoop_engine #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .SNOOP_DEPTH(SNOOP_DEPTH)
  ) u_snoop_engine (
      .clk(clk),
      .rst_n(rst_n),
      .s_snp_valid(snp_valid),
      .s_snp_opcode(snp_opcode),
      .s_snp_id(snp_id),
      .s_snp_home(snp_home),
      .s_snp_line(snp_line),
      .wt_line_flat(wt_line_flat),
      .wt_busy(wt_busy),
      .wt_holdable(wt_holdable),
      .wt_releasable(wt_releasable),
      .wt_commit_valid(wt_commit_valid),
      .wt_commit_index(wt_commit_index),
      .rt_line_flat(rt_line_flat),
      .rt_watched(rt_watched),
      .snp_release_valid(snp_release_valid),
      .snp_release_index(snp_release_index),
      .snp_hold_valid(snp_hold_valid),
      .snp_hold_index(snp_hold_index),
      .snp_mark(snp_mark),
      .m_snprsp_valid(snprsp_valid),
      .m_snprsp_ready(snprsp_ready),
      .m_snprsp_opcode(snprsp_opcode),
      .m_snprsp_id(snprsp_id),
      .m_snprsp_home(snprsp_home),
      .snp_retire_valid(snp_retire_valid),
      .snp_retire_held(snp_retire_held)
  );

  iocb_fabric_port #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .SNOOP_DEPTH(SNOOP_DEPTH)
  ) u_fabric_port (
      .clk(clk),
      .rst_n(rst_n),
      .m_fab_link_req(m_fab_link_req),
      .m_fab_link_ack(m_fab_link_ack),
      .m_fab_rreq_valid(m_fab_rreq_valid),
      .m_fab_rreq_opcode(m_fab_rreq_opcode),
      .m_fab_rreq_txn(m_fab_rreq_txn),
      .m_fab_rreq_home(m_fab_rreq_home),
      .m_fab_rreq_addr(m_fab_rreq_addr),
      .m_fab_rreq_attr(m_fab_rreq_attr),
      .m_fab_rreq_mask(m_fab_rreq_mask),
      .m_fab_rreq_allow_retry(m_fab_rreq_allow_retry),
      .m_fab_rreq_credit(m_fab_rreq_credit),
      .m_fab_wreq_valid(m_fab_wreq_valid),
      .m_fab_wreq_opcode(m_fab_wreq_opcode),
      .m_fab_wreq_txn(m_fab_wreq_txn),
      .m_fab_wreq_home(m_fab_wreq_home),
      .m_fab_wreq_addr(m_fab_wreq_addr),
      .m_fab_wreq_attr(m_fab_wreq_attr),
      .m_fab_wreq_allow_retry(m_fab_wreq_allow_retry),
      .m_fab_wreq_credit(m_fab_wreq_credit),
      .m_fab_dat_valid(m_fab_dat_valid),
      .m_fab_dat_opcode(m_fab_dat_opcode),
      .m_fab_dat_txn(m_fab_dat_txn),
      .m_fab_dat_home(m_fab_dat_home),
      .m_fab_dat_addr(m_fab_dat_addr),
      .m_fab_dat_mask(m_fab_dat_mask),
      .m_fab_dat_data(m_fab_dat_data),
      .m_fab_dat_poison(m_fab_dat_poison),
      .m_fab_dat_comp(m_fab_dat_comp),
      .m_fab_dat_atomic(m_fab_dat_atomic),
      .m_fab_dat_credit(m_fab_dat_credit),
      .m_fab_rsp_valid(m_fab_rsp_valid),
      .m_fab_rsp_opcode(m_fab_rsp_opcode),
      .m_fab_rsp_txn(m_fab_rsp_txn),
      .m_fab_rsp_snoop_id(m_fab_rsp_snoop_id),
      .m_fab_rsp_home(m_fab_rsp_home),
      .m_fab_rsp_credit(m_fab_rsp_credit),
      .s_fab_snp_valid(s_fab_snp_valid),
      .s_fab_snp_opcode(s_fab_snp_opcode),
      .s_fab_snp_id(s_fab_snp_id),
      .s_fab_snp_home(s_fab_snp_home),
      .s_fab_snp_addr(s_fab_snp_addr),
      .s_fab_snp_credit(s_fab_snp_credit),
      .s_fab_rsp_valid(s_fab_rsp_valid),
      .s_fab_rsp_opcode(s_fab_rsp_opcode),
      .s_fab_rsp_txn(s_fab_rsp_txn),
      .s_fab_rsp_home(s_fab_rsp_home),
      .s_fab_rsp_class(s_fab_rsp_class),
      .s_fab_rsp_error(s_fab_rsp_error),
      .s_fab_rsp_credit(s_fab_rsp_credit),
      .s_fab_dat_valid(s_fab_dat_valid),
      .s_fab_dat_opcode(s_fab_dat_opcode),
      .s_fab_dat_txn(s_fab_dat_txn),
      .s_fab_dat_home(s_fab_dat_home),
      .s_fab_dat_error(s_fab_dat_error),
      .s_fab_dat_poison(s_fab_dat_poison),
      .s_fab_dat_data(s_fab_dat_data),
      .s_fab_dat_credit(s_fab_dat_credit),
      .s_wreq_valid(wreq_valid),
      .s_wreq_ready(wreq_ready),
      .s_wreq_opcode(wreq_opcode),
      .s_wreq_index(wreq_index),
      .s_wreq_home(wreq_home),
      .s_wreq_line(wreq_line),
      .s_wreq_attr(wreq_attr),
      .s_wreq_allow_retry(wreq_allow_retry),
      .s_wb_valid(wb_valid),
      .s_wb_ready(wb_ready),
      .s_wb_opcode(wb_opcode),
      .s_wb_index(wb_index),
      .s_wb_home(wb_home),
      .s_wb_line(wb_line),
      .s_wb_mask(wb_mask),
      .s_wb_data(wb_data),
      .s_wb_poison(wb_poison),
      .s_wb_comp(wb_comp),
      .s_wb_reserved(wb_reserved),
      .s_wb_atomic(wb_atomic),
      .s_wb_rt_index(wb_rt_index),
      .s_wb_credits(wb_credits),
      .atomic_sent_valid(atomic_sent_valid),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_index(ack_index),
      .s_ack_home(ack_home),
      .m_wrsp_valid(wrsp_valid),
      .m_wrsp_opcode(wrsp_opcode),
      .m_wrsp_index(wrsp_index),
      .m_wrsp_error(wrsp_error),
      .m_wregrant_valid(wregrant_valid),
      .m_wregrant_index(wregrant_index),
      .m_wdat_valid(wdat_valid),
      .m_wdat_index(wdat_index),
      .m_wdat_data(wdat_data),
      .m_wdat_poison(wdat_poison),
      .m_wdat_error(wdat_error),
      .s_rreq_valid(rreq_valid),
      .s_rreq_ready(rreq_ready),
      .s_rreq_spare(rreq_spare),
      .s_rreq_opcode(rreq_opcode),
      .s_rreq_index(rreq_index),
      .s_rreq_home(rreq_home),
      .s_rreq_line(rreq_line),
      .s_rreq_attr(rreq_attr),
      .s_rreq_mask(rreq_mask),
      .s_rreq_allow_retry(rreq_allow_retry),
      .m_rrsp_valid(rrsp_valid),
      .m_rrsp_opcode(rrsp_opcode),
      .m_rrsp_index(rrsp_index),
      .m_rrsp_error(rrsp_error),
      .m_rregrant_valid(rregrant_valid),
      .m_rregrant_index(rregrant_index),
      .m_rdat_valid(rdat_valid),
      .m_rdat_index(rdat_index),
      .m_rdat_data(rdat_data),
      .m_rdat_poison(rdat_poison),
      .m_rdat_error(rdat_error),
      .m_snp_valid(snp_valid),
      .m_snp_opcode(snp_opcode),
      .m_snp_id(snp_id),
      .m_snp_home(snp_home),
      .m_snp_line(snp_line),
      .s_snprsp_valid(snprsp_valid),
      .s_snprsp_ready(snprsp_ready),
      .s_snprsp_opcode(snprsp_opcode),
      .s_snprsp_id(snprsp_id),
      .s_snprsp_home(snprsp_home),
      .snp_retire_valid(snp_retire_valid),
      .snp_retire_held(snp_retire_held),
      .link_up(link_up),
      .err_valid(fp_err_valid),
      .err_type(fp_err_type),
      .err_line(fp_err_line),
      .err_count(fp_err_count)
  );

  iocb_maint_atomic #(
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .B_BURSTS(B_BURSTS)
  ) u_maint_atomic (
      .clk(clk),
      .rst_n(rst_n),
      .wt_alloc_valid(wt_alloc_valid),
      .wt_alloc_index(wt_alloc_index),
      .wt_alloc_rtype(wt_alloc_rtype),
      .rt_alloc_valid(rt_alloc_valid),
      .rt_alloc_index(rt_alloc_index),
      .rt_alloc_rtype(rt_alloc_rtype),
      .bar_alloc_valid(bar_alloc_valid),
      .bar_alloc_bidx(bar_alloc_bidx),
      .wt_busy(wt_busy),
      .wt_retire_valid(wt_retire_valid),
      .wt_retire_index(wt_retire_index),
      .rt_device_done_valid(rt_device_done_valid),
      .wt_barrier_blocked(wt_barrier_blocked),
      .dev_go_write(dev_go_write),
      .wt_go_valid(wt_go_valid),
      .wt_go_index(wt_go_index),
      .rt_go_valid(rt_go_valid),
      .rt_go_index(rt_go_index),
      .bar_bdone_valid(bar_bdone_valid),
      .bar_bdone_bidx(bar_bdone_bidx)
  );

  iocb_error_unit #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS)
  ) u_error_unit (
      .clk(clk),
      .rst_n(rst_n),
      .fe_err_valid(fe_err_valid),
      .fe_err_type(fe_err_type),
      .fe_err_addr(fe_err_addr),
      .fe_err_id(fe_err_id),
      .fe_err_tag(fe_err_tag),
      .wt_err_valid(wt_err_valid),
      .wt_err_type(wt_err_type),
      .wt_err_line(wt_err_line),
      .wt_err_id(wt_err_id),
      .wt_err_tag(wt_err_tag),
      .wt_err_counts(wt_err_counts),
      .rt_err_valid(rt_err_valid),
      .rt_err_type(rt_err_type),
      .rt_err_line(rt_err_line),
      .rt_err_id(rt_err_id),
      .rt_err_tag(rt_err_tag),
      .fp_err_valid(fp_err_valid),
      .fp_err_type(fp_err_type),
      .fp_err_line(fp_err_line),
      .fp_err_count(fp_err_count),
      .cfg_timeout(cfg_timeout),
      .int_mask(int_mask),
      .int_clear(int_clear),
      .log_clear(log_clear),
      .timeout_tick(timeout_tick),
      .int_status(int_status),
      .log_valid(log_valid),
      .log_type(log_type),
      .log_addr(log_addr),
      .log_id(log_id),
      .log_tag(log_tag),
      .err_counts(err_counts),
      .irq(irq)
  );

  iocb_apb_regs #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH(ID_WIDTH),
      .WRITE_TRACKERS(WRITE_TRACKERS),
      .READ_TRACKERS(READ_TRACKERS),
      .HOMES(HOMES),
      .REGIONS(REGIONS)
  ) u_apb_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .link_up(link_up),
      .int_status(int_status),
      .log_valid(log_valid),
      .log_type(log_type),
      .log_addr(log_addr),
      .log_id(log_id),
      .log_tag(log_tag),
      .err_counts(err_counts),
      .cfg_regions(cfg_regions),
      .cfg_default_type(cfg_default_type),
      .cfg_home_table(cfg_home_table),
      .cfg_poison_slverr(cfg_poison_slverr),
      .cfg_timeout(cfg_timeout),
      .int_mask(int_mask),
      .int_clear(int_clear),
      .log_clear(log_clear)
  );

endmodule
