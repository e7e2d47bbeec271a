// Shared widths, fields and encodings of the bridge.

// LINE
localparam IOCB_LINE_BYTES = 64;
localparam IOCB_LINE_WIDTH = 512;
localparam IOCB_LINE_OFFSET = 6;
localparam IOCB_PAGE_OFFSET = 12;

// AXUSER FIELDS
localparam IOCB_TAG_WIDTH = 16;
localparam IOCB_OPCODE_WIDTH = 4;
localparam IOCB_AXUSER_WIDTH = 24;
localparam IOCB_AXUSER_TAG_LSB = 0;
localparam IOCB_AXUSER_RO_BIT = 16;
localparam IOCB_AXUSER_IDO_BIT = 17;
localparam IOCB_AXUSER_POISON_BIT = 18;
localparam IOCB_AXUSER_NOSNOOP_BIT = 19;
localparam IOCB_AXUSER_OPCODE_LSB = 20;
localparam IOCB_RUSER_WIDTH = 1;
localparam IOCB_RUSER_POISON_BIT = 0;

// AXUSER OPCODES
localparam [3:0] IOCB_AXOP_NORMAL = 4'h0;       // read on AR, write on AW
localparam [3:0] IOCB_AXOP_CLEAN = 4'h1;        // AR only
localparam [3:0] IOCB_AXOP_INVALIDATE = 4'h2;   // AR only
localparam [3:0] IOCB_AXOP_BARRIER = 4'h3;      // AW only
localparam [3:0] IOCB_AXOP_ATOMIC_ADD = 4'h4;   // AW only
localparam [3:0] IOCB_AXOP_ATOMIC_SWAP = 4'h5;  // AW only
localparam [3:0] IOCB_AXOP_ATOMIC_CAS = 4'h6;   // AW only

function automatic iocb_is_atomic;
  input [3:0] axuser_opcode;
  begin
    iocb_is_atomic = axuser_opcode == IOCB_AXOP_ATOMIC_ADD ||
        axuser_opcode == IOCB_AXOP_ATOMIC_SWAP || axuser_opcode == IOCB_AXOP_ATOMIC_CAS;
  end
endfunction

// AXI FIELD WIDTHS
localparam IOCB_AXI_LEN_WIDTH = 8;
localparam IOCB_AXI_SIZE_WIDTH = 3;
localparam IOCB_AXI_BURST_WIDTH = 2;
localparam IOCB_AXI_CACHE_WIDTH = 4;
localparam IOCB_AXI_PROT_WIDTH = 3;
localparam IOCB_AXI_QOS_WIDTH = 4;
localparam IOCB_AXI_RESP_WIDTH = 2;

// AXI ENCODINGS
localparam [1:0] IOCB_BURST_FIXED = 2'd0;
localparam [1:0] IOCB_BURST_INCR = 2'd1;
localparam [1:0] IOCB_BURST_WRAP = 2'd2;
localparam [1:0] IOCB_RESP_OKAY = 2'd0;
localparam [1:0] IOCB_RESP_EXOKAY = 2'd1;
localparam [1:0] IOCB_RESP_SLVERR = 2'd2;
localparam [1:0] IOCB_RESP_DECERR = 2'd3;

// REGION TYPES
localparam IOCB_RTYPE_WIDTH = 2;
localparam [1:0] IOCB_RTYPE_COHERENT = 2'd0;
localparam [1:0] IOCB_RTYPE_NONCOHERENT = 2'd1;
localparam [1:0] IOCB_RTYPE_DEVICE = 2'd2;
localparam [1:0] IOCB_RTYPE_UNMAPPED = 2'd3;

// ACCEPTANCE STAMP
localparam IOCB_STAMP_WIDTH = 12;

// BARRIERS
localparam IOCB_BARRIERS = 4;           // outstanding at once

// FABRIC FIELD WIDTHS
localparam IOCB_FAB_OPCODE_WIDTH = 4;
localparam IOCB_TXN_WIDTH = 9;          // bit 8 set for a read tracker
localparam IOCB_TXN_READ_BIT = 8;
localparam IOCB_HOME_WIDTH = 4;
localparam IOCB_HOMES_MAX = 16;
localparam IOCB_SNOOP_ID_WIDTH = 8;
localparam IOCB_FAB_ERROR_WIDTH = 2;
localparam IOCB_ATTR_WIDTH = 3;
localparam IOCB_ATTR_NOSNOOP_BIT = 0;
localparam IOCB_ATTR_NONCOHERENT_BIT = 1;
localparam IOCB_ATTR_DEVICE_BIT = 2;
localparam IOCB_CLASS_READ = 1'b0;      // read request lane
localparam IOCB_CLASS_WRITE = 1'b1;     // write request lane
localparam IOCB_CREDIT_WIDTH = 8;

// REQUEST OPCODES, READ LANE
localparam [3:0] IOCB_REQ_READ_WATCHED = 4'h1;
localparam [3:0] IOCB_REQ_READ_ONCE = 4'h2;     // unwatched snapshot
localparam [3:0] IOCB_REQ_READ_DEVICE = 4'h3;   // uncached, byte mask applies
localparam [3:0] IOCB_REQ_CLEAN = 4'h4;
localparam [3:0] IOCB_REQ_INVALIDATE = 4'h5;

// REQUEST OPCODES, WRITE LANE
localparam [3:0] IOCB_REQ_OWN_NODATA = 4'h8;
localparam [3:0] IOCB_REQ_OWN_DATA = 4'h9;

// OUTBOUND DATA OPCODES
localparam [3:0] IOCB_DAT_WB_FULL = 4'h1;
localparam [3:0] IOCB_DAT_WB_PARTIAL = 4'h2;
localparam [3:0] IOCB_DAT_ATOMIC = 4'h3;

// OUTBOUND RESPONSE OPCODES
localparam [3:0] IOCB_RSP_SNOOP_INVALID = 4'h1;
localparam [3:0] IOCB_RSP_SNOOP_RELEASED = 4'h2;
localparam [3:0] IOCB_RSP_GRANT_ACK = 4'h3;

// SNOOP OPCODES
localparam [3:0] IOCB_SNP_INVALIDATE = 4'h1;
localparam [3:0] IOCB_SNP_SHARE = 4'h2;

// INBOUND RESPONSE OPCODES
localparam [3:0] IOCB_RSP_GRANT = 4'h1;
localparam [3:0] IOCB_RSP_RETRY = 4'h2;
localparam [3:0] IOCB_RSP_CREDIT_GRANT = 4'h3;
localparam [3:0] IOCB_RSP_COMPLETION = 4'h4;

// INBOUND DATA OPCODES
localparam [3:0] IOCB_DAT_READ_DATA = 4'h1;
localparam [3:0] IOCB_DAT_GRANT_DATA = 4'h2;
localparam [3:0] IOCB_DAT_ATOMIC_RESULT = 4'h3;

// FABRIC ERROR CODES
localparam [1:0] IOCB_FAB_OK = 2'd0;
localparam [1:0] IOCB_FAB_DATA_ERROR = 2'd1;    // SLVERR on AXI
localparam [1:0] IOCB_FAB_NONEXISTENT = 2'd2;   // DECERR on AXI
localparam [1:0] IOCB_FAB_PROTOCOL = 2'd3;      // SLVERR on AXI

// CREDITS THE BRIDGE GIVES
localparam IOCB_RSP_IN_CREDITS = 16;
localparam IOCB_DAT_IN_CREDITS = 16;

// ERROR LOG TYPES
localparam IOCB_ERR_COUNT_WIDTH = 16;
localparam IOCB_TIMEOUT_WIDTH = 16;
localparam IOCB_ERR_TYPE_WIDTH = 4;
localparam IOCB_ERR_TYPES = 10;
localparam [3:0] IOCB_ERR_UNMAPPED = 4'd0;
localparam [3:0] IOCB_ERR_UNSUPPORTED = 4'd1;   // FIXED burst or opcode
localparam [3:0] IOCB_ERR_GRANT = 4'd2;
localparam [3:0] IOCB_ERR_READ = 4'd3;
localparam [3:0] IOCB_ERR_COMPLETION = 4'd4;
localparam [3:0] IOCB_ERR_POISON_IN = 4'd5;
localparam [3:0] IOCB_ERR_POISON_OUT = 4'd6;
localparam [3:0] IOCB_ERR_WRITE_TIMEOUT = 4'd7;
localparam [3:0] IOCB_ERR_READ_TIMEOUT = 4'd8;
localparam [3:0] IOCB_ERR_PROTOCOL = 4'd9;
localparam IOCB_CREDIT_ERRORS = 4;  // read lane, write lane, data out, response out
localparam IOCB_FP_ERROR_COUNT_WIDTH = 4;  // protocol errors the fabric port finds in one cycle

// APB REGISTER OFFSETS
localparam IOCB_APB_ADDR_WIDTH = 12;
localparam IOCB_APB_DATA_WIDTH = 32;
localparam [11:0] IOCB_REG_ID = 12'h000;
localparam [11:0] IOCB_REG_BUILD = 12'h004;
localparam [11:0] IOCB_REG_CTRL = 12'h008;
localparam [11:0] IOCB_REG_STATUS = 12'h00C;
localparam [11:0] IOCB_REG_HOME_TABLE_LO = 12'h010;
localparam [11:0] IOCB_REG_HOME_TABLE_HI = 12'h014;
localparam [11:0] IOCB_REG_TIMEOUT = 12'h018;
localparam [11:0] IOCB_REG_INT_STATUS = 12'h020;
localparam [11:0] IOCB_REG_INT_MASK = 12'h024;
localparam [11:0] IOCB_REG_ERR_ADDR_LO = 12'h030;
localparam [11:0] IOCB_REG_ERR_ADDR_HI = 12'h034;
localparam [11:0] IOCB_REG_ERR_INFO = 12'h038;
localparam [11:0] IOCB_REG_ERR_TAG = 12'h03C;
localparam [11:0] IOCB_REG_ERR_COUNT = 12'h040;  // one word per error type
localparam [11:0] IOCB_REG_REGION = 12'h100;     // 16 bytes per region
localparam IOCB_REGION_STRIDE = 16;
localparam [11:0] IOCB_REGION_BASE_LO = 12'h0;
localparam [11:0] IOCB_REGION_BASE_HI = 12'h4;
localparam [11:0] IOCB_REGION_LIMIT_LO = 12'h8;
localparam [11:0] IOCB_REGION_LIMIT_HI = 12'hC;
localparam IOCB_REGION_ENABLE_BIT = 2;           // in BASE_LO, type in bits 1:0
localparam [31:0] IOCB_BLOCK_ID = 32'h10CB_0100;

// CTRL FIELDS
localparam IOCB_CTRL_DEFAULT_TYPE_LSB = 0;      // two bits
localparam IOCB_CTRL_POISON_SLVERR_BIT = 2;
