// Included inside module bodies, so it carries no include guard
// Every module includes all definitions and uses only some of them
/* verilator lint_off UNUSEDPARAM */
`include "vh_widths.vh"

// Nodes
localparam VH_NODE_W = `VH_NODE_W;
localparam VH_CORE_N = `VH_CORE_N;
localparam VH_IO_N = `VH_IO_N;
localparam VH_RQ_N = `VH_RQ_N;
localparam VH_RQ_W = `VH_RQ_W;
localparam VH_CORE_W = `VH_CORE_W;
localparam VH_IO_BASE = 32;
// Expected sender of a line buffer arm that names no single node. Ingress drops every flit
// from a node above 39, so neither code ever arrives as a source.
localparam [VH_NODE_W-1:0] VH_NODE_NONE = 7'h7f;
localparam [VH_NODE_W-1:0] VH_NODE_ANY = 7'h7e;

// Transaction identifiers
localparam VH_TXN_W = `VH_TXN_W;
localparam VH_TRK_N = `VH_TRK_N;
localparam VH_TRK_W = `VH_TRK_W;
localparam VH_GEN_W = `VH_GEN_W;
localparam VH_BI_N = `VH_BI_N;
localparam VH_BI_W = `VH_BI_W;
// Home ID is {bi, gen, idx}; bi marks a back-invalidation entry
localparam VH_HTID_W = `VH_HTID_W;
localparam VH_HTID_BI_BIT = 8;
localparam VH_HTID_GEN_LSB = 6;

// Line buffers: one per tracker, then one per back-invalidation entry
localparam VH_BUF_N = `VH_BUF_N;
localparam VH_BUF_W = `VH_BUF_W;
localparam VH_BUF_BI_BASE = 64;

// QoS
localparam VH_QOS_N = `VH_QOS_N;
localparam VH_QOS_W = `VH_QOS_W;

// Tracker pass steps, way pin commands and timeout fields
localparam VH_STEP_W = `VH_STEP_W;
localparam VH_PIN_OP_W = `VH_PIN_OP_W;
localparam VH_TICK_DIV_W = `VH_TICK_DIV_W;
localparam VH_TIMEOUT_W = `VH_TIMEOUT_W;

// Addresses
localparam VH_PA_W = `VH_PA_W;
localparam VH_LINE_W = `VH_LINE_W;
localparam VH_LINE_LSB = 6;
localparam VH_SLICE_W = `VH_SLICE_W;
// Slice-local line address PA[47:11]; PA[10:6] is rebuilt from the slice index
localparam VH_SLA_W = `VH_SLA_W;
localparam VH_SLA_LSB = 11;
// Byte offset within a line
localparam VH_OFFSET_W = `VH_OFFSET_W;
localparam VH_WAY_N = `VH_WAY_N;
localparam VH_WAY_W = `VH_WAY_W;
localparam VH_SET_W_FULL = 10;

// Data
localparam VH_BEAT_W = `VH_BEAT_W;
localparam VH_BE_W = `VH_BE_W;
localparam VH_CHUNK_N = `VH_CHUNK_N;
localparam VH_CHUNK_INDEX_W = `VH_CHUNK_INDEX_W;
localparam VH_CHUNK_W = `VH_CHUNK_W;
localparam VH_PSN_W = `VH_PSN_W;
localparam VH_ECC_W = `VH_ECC_W;
// 64 data + poison under one code
localparam VH_CHUNK_CW = `VH_CHUNK_CW;
// 64 data + poison + 8 strobes under one code
localparam VH_BCHUNK_CW = `VH_BCHUNK_CW;
localparam VH_BEAT_CW = `VH_BEAT_CW;
localparam VH_BBEAT_CW = `VH_BBEAT_CW;

// Memory interface
localparam VH_AXI_ID_W = `VH_AXI_ID_W;
localparam VH_AXI_RD_N = `VH_AXI_RD_N;
localparam VH_AXI_WR_N = `VH_AXI_WR_N;
localparam VH_AXI_USER_W = `VH_AXI_USER_W;
localparam VH_AXI_LEN_W = `VH_AXI_LEN_W;
localparam VH_AXI_SIZE_W = `VH_AXI_SIZE_W;
localparam VH_AXI_BURST_W = `VH_AXI_BURST_W;
localparam VH_AXI_RESP_W = `VH_AXI_RESP_W;
localparam VH_WQ_SLOT_N = `VH_WQ_SLOT_N;
localparam VH_WQ_SLOT_W = `VH_WQ_SLOT_W;
// Address rows: one per waiting read and one per read slot is enough
localparam VH_MEM_ROW_N = `VH_MEM_ROW_N;
localparam VH_MEM_ROW_W = `VH_MEM_ROW_W;

// APB
localparam VH_APB_AW = `VH_APB_AW;
localparam VH_APB_DW = `VH_APB_DW;

// Configuration fields
localparam VH_PF_THRESH_W = `VH_PF_THRESH_W;
localparam VH_QOS_SHARE_W = `VH_QOS_SHARE_W;
localparam VH_GRANT_RECLAIM_W = `VH_GRANT_RECLAIM_W;
localparam VH_QOS_AGING_W = `VH_QOS_AGING_W;

// Link
localparam VH_ING_DEPTH = 8;
localparam VH_EGR_CRD_MAX = 15;

// Snoop filter states
localparam VH_SF_STATE_W = `VH_SF_STATE_W;
localparam [VH_SF_STATE_W-1:0] VH_SF_I = 2'd0;
localparam [VH_SF_STATE_W-1:0] VH_SF_S = 2'd1;
localparam [VH_SF_STATE_W-1:0] VH_SF_U = 2'd2;
localparam [VH_SF_STATE_W-1:0] VH_SF_O = 2'd3;

// Directory op kinds
localparam VH_OPK_W = `VH_OPK_W;
localparam VH_OPK_REQ = 3'd0;
localparam VH_OPK_BIA = 3'd1;
localparam VH_OPK_SCRUB = 3'd2;
localparam VH_OPK_INIT = 3'd3;
localparam VH_OPK_BERR = 3'd4;
localparam VH_OPK_BIR = 3'd5;

// Array write commands at P4
localparam VH_AOP_W = `VH_AOP_W;
localparam VH_AOP_NOP = 2'd0;
localparam VH_AOP_UPD = 2'd1;
localparam VH_AOP_ALLOC = 2'd2;
localparam VH_AOP_INV = 2'd3;

// Data destinations
localparam VH_DST_W = `VH_DST_W;
localparam VH_DST_EGR = 2'd0;
localparam VH_DST_BUF = 2'd1;
localparam VH_DST_WQ = 2'd2;

// RAS event classes
localparam VH_EV_W = `VH_EV_W;
localparam VH_EV_N = `VH_EV_N;
localparam VH_EV_UNKNOWN_OPC = 5'd0;
localparam VH_EV_BAD_SIZE = 5'd1;
localparam VH_EV_WRONG_SLICE = 5'd2;
localparam VH_EV_BAD_SRC_KIND = 5'd3;
localparam VH_EV_BAD_NODE = 5'd4;
localparam VH_EV_NO_CREDIT = 5'd5;
localparam VH_EV_SNP_IN = 5'd6;
localparam VH_EV_RSP_STRAY = 5'd7;
localparam VH_EV_ACK_STRAY = 5'd8;
localparam VH_EV_DAT_STRAY = 5'd9;
localparam VH_EV_TRK_TIMEOUT = 5'd10;
localparam VH_EV_WB_UNLISTED = 5'd11;
localparam VH_EV_LATE_GRANT = 5'd12;
localparam VH_EV_GRANT_RECLAIM = 5'd13;
localparam VH_EV_SF_CE = 5'd14;
localparam VH_EV_SF_UE_STATE = 5'd15;
localparam VH_EV_SF_UE_TAG = 5'd16;
localparam VH_EV_LLT_CE = 5'd17;
localparam VH_EV_LLT_UE = 5'd18;
localparam VH_EV_LLD_CE = 5'd19;
localparam VH_EV_LLD_UE = 5'd20;
localparam VH_EV_AXI_RERR = 5'd21;
localparam VH_EV_AXI_BERR = 5'd22;
localparam VH_EV_AXI_LATE = 5'd23;
localparam VH_EV_BUF_CE = 5'd24;
localparam VH_EV_BUF_UE = 5'd25;
localparam VH_EV_BI_TIMEOUT = 5'd26;
localparam VH_EV_WQ_ECC = 5'd27;
localparam VH_EV_REPL_ECC = 5'd28;
localparam VH_EV_UNCONTAINED = 5'd29;
localparam VH_EV_FENCED_OWNER = 5'd31;
localparam VH_EV_INFO_W = `VH_EV_INFO_W;

// Buffer arm kinds
localparam VH_ARM_KIND_W = `VH_ARM_KIND_W;
/* verilator lint_on UNUSEDPARAM */
