// Included inside module bodies after vh_params.vh, so it carries no include guard
// Every module includes all definitions and uses only some of them
/* verilator lint_off UNUSEDPARAM */

// REQ flit
localparam VH_REQ_OPC_LSB = 0;
localparam VH_REQ_OPC_W = `VH_REQ_OPC_W;
localparam VH_REQ_SRC_LSB = 5;
localparam VH_REQ_TGT_LSB = 12;
localparam VH_REQ_TXN_LSB = 19;
localparam VH_REQ_QOS_LSB = 27;
localparam VH_REQ_CRD_BIT = 29;
localparam VH_REQ_SIZE_LSB = 30;
localparam VH_REQ_SIZE_W = `VH_REQ_SIZE_W;
localparam VH_REQ_ADDR_LSB = 33;
localparam VH_REQ_W = `VH_REQ_W;

// RSP flit
localparam VH_RSP_OPC_LSB = 0;
localparam VH_RSP_OPC_W = `VH_RSP_OPC_W;
localparam VH_RSP_SRC_LSB = 4;
localparam VH_RSP_TGT_LSB = 11;
localparam VH_RSP_TXN_LSB = 18;
localparam VH_RSP_HTID_LSB = 26;
localparam VH_RSP_RESP_LSB = 35;
localparam VH_RSP_ERR_LSB = 38;
localparam VH_RSP_FWD_BIT = 40;
localparam VH_RSP_DHOME_BIT = 41;
localparam VH_RSP_PDIRTY_BIT = 42;
localparam VH_RSP_WBPEND_BIT = 43;
localparam VH_RSP_QOS_LSB = 44;
localparam VH_RSP_W = `VH_RSP_W;

// SNP flit
localparam VH_SNP_OPC_LSB = 0;
localparam VH_SNP_OPC_W = `VH_SNP_OPC_W;
localparam VH_SNP_SRC_LSB = 4;
localparam VH_SNP_TGT_LSB = 11;
localparam VH_SNP_HTID_LSB = 18;
localparam VH_SNP_LINE_LSB = 27;
localparam VH_SNP_FWDN_LSB = 69;
localparam VH_SNP_FWDT_LSB = 76;
localparam VH_SNP_W = `VH_SNP_W;

// DAT flit
localparam VH_DAT_OPC_LSB = 0;
localparam VH_DAT_OPC_W = `VH_DAT_OPC_W;
localparam VH_DAT_SRC_LSB = 3;
localparam VH_DAT_TGT_LSB = 10;
localparam VH_DAT_TXN_LSB = 17;
localparam VH_DAT_HTID_LSB = 25;
localparam VH_DAT_RESP_LSB = 34;
localparam VH_DAT_ERR_LSB = 37;
localparam VH_DAT_INVAL_BIT = 39;
localparam VH_DAT_PDIRTY_BIT = 40;
localparam VH_DAT_BEAT_BIT = 41;
localparam VH_DAT_BE_LSB = 42;
localparam VH_DAT_PSN_LSB = 74;
localparam VH_DAT_DATA_LSB = 78;
localparam VH_DAT_W = `VH_DAT_W;

// Request opcodes
localparam VH_REQ_RD_SHARED = 5'h00;
localparam VH_REQ_RD_UNIQUE = 5'h01;
localparam VH_REQ_UPGRADE = 5'h02;
localparam VH_REQ_WB_DIRTY = 5'h03;
localparam VH_REQ_WB_CLEAN = 5'h04;
localparam VH_REQ_EVICT = 5'h05;
localparam VH_REQ_CLEAN_SHARED = 5'h06;
localparam VH_REQ_MAKE_INVALID = 5'h07;
localparam VH_REQ_RD_NOSNP = 5'h08;
localparam VH_REQ_WR_NOSNP_FULL = 5'h09;
localparam VH_REQ_WR_NOSNP_PTL = 5'h0a;
localparam VH_REQ_EXCL_LOAD = 5'h0b;
localparam VH_REQ_EXCL_STORE = 5'h0c;
localparam VH_REQ_PREFETCH = 5'h0d;
localparam VH_REQ_ATOM_ADD = 5'h10;
localparam VH_REQ_ATOM_SWAP = 5'h11;
localparam VH_REQ_ATOM_CAS = 5'h12;
localparam VH_REQ_ATOM_SMIN = 5'h13;
localparam VH_REQ_ATOM_SMAX = 5'h14;
localparam VH_REQ_ATOM_UMIN = 5'h15;
localparam VH_REQ_ATOM_UMAX = 5'h16;

// Response opcodes; the first two only arrive, the rest only leave
localparam VH_RSP_SNP_RESP = 4'h1;
localparam VH_RSP_COMP_ACK = 4'h2;
localparam VH_RSP_COMP = 4'h3;
localparam VH_RSP_COMP_DBID = 4'h4;
localparam VH_RSP_DBID = 4'h5;
localparam VH_RSP_RETRY_ACK = 4'h6;
localparam VH_RSP_PCRD_GRANT = 4'h7;
localparam VH_RSP_DECLINED = 4'h8;

// Data opcodes
localparam VH_DAT_COMP_DATA = 3'h1;
localparam VH_DAT_WR_DATA = 3'h2;
localparam VH_DAT_SNP_DATA = 3'h3;

// Snoop opcodes
localparam VH_SNP_SHARED_FWD = 4'h1;
localparam VH_SNP_UNIQUE_FWD = 4'h2;
localparam VH_SNP_UNIQUE = 4'h3;
localparam VH_SNP_CLEAN_SHARED = 4'h4;
localparam VH_SNP_MAKE_INVALID = 4'h5;
localparam VH_SNP_ONCE = 4'h6;
localparam VH_SNP_CLEAN_INVALID = 4'h7;

// Cache states in resp fields
localparam VH_RESP_W = `VH_RESP_W;
localparam [VH_RESP_W-1:0] VH_ST_I = 3'd0;
localparam [VH_RESP_W-1:0] VH_ST_SC = 3'd1;
localparam [VH_RESP_W-1:0] VH_ST_UC = 3'd2;
localparam [VH_RESP_W-1:0] VH_ST_UD = 3'd3;
localparam [VH_RESP_W-1:0] VH_ST_SD = 3'd4;

// Error field
localparam VH_ERR_W = `VH_ERR_W;
localparam [VH_ERR_W-1:0] VH_ERR_OK = 2'd0;
localparam [VH_ERR_W-1:0] VH_ERR_EXOK = 2'd1;
localparam [VH_ERR_W-1:0] VH_ERR_EXFAIL = 2'd2;
localparam [VH_ERR_W-1:0] VH_ERR_DERR = 2'd3;

// Size field is log2 of the byte count
localparam VH_SIZE_LINE = 3'd6;
/* verilator lint_on UNUSEDPARAM */
