// Sizes as macros, for port lists where the localparams of vh_params.vh are not in scope
`ifndef VH_WIDTHS_VH
`define VH_WIDTHS_VH

// Nodes
`define VH_NODE_W 7
`define VH_CORE_N 32
`define VH_CORE_W 5
`define VH_IO_N 8
`define VH_RQ_N 40
`define VH_RQ_W 6

// Transactions and buffers
`define VH_TXN_W 8
`define VH_TRK_N 64
`define VH_TRK_W 6
`define VH_GEN_W 2
`define VH_BI_N 8
`define VH_BI_W 3
// Back-invalidation entry and generation pairs
`define VH_BI_USE_N 32
`define VH_HTID_W 9
`define VH_BUF_N 72
`define VH_BUF_W 7
`define VH_QOS_N 4
`define VH_QOS_W 2
// Tracker pass steps, way pin commands and timeout fields
`define VH_STEP_W 2
`define VH_PIN_OP_W 2
`define VH_TICK_DIV_W 16
`define VH_TIMEOUT_W 4

// Addresses
`define VH_PA_W 48
`define VH_LINE_W 42
`define VH_SLICE_W 5
`define VH_SLA_W 37
`define VH_OFFSET_W 6
`define VH_WAY_N 16
`define VH_WAY_W 4

// Data
`define VH_BEAT_W 256
`define VH_BE_W 32
`define VH_CHUNK_N 4
`define VH_CHUNK_INDEX_W 2
`define VH_CHUNK_W 64
`define VH_PSN_W 4
`define VH_ECC_W 8
`define VH_CHUNK_CW 73
`define VH_BCHUNK_CW 81
`define VH_BEAT_CW 292
`define VH_BBEAT_CW 324

// Memory and register ports
`define VH_AXI_ID_W 6
`define VH_AXI_RD_N 48
`define VH_AXI_WR_N 32
`define VH_AXI_USER_W 4
`define VH_AXI_LEN_W 8
`define VH_AXI_SIZE_W 3
`define VH_AXI_BURST_W 2
`define VH_AXI_RESP_W 2
`define VH_APB_AW 12
`define VH_APB_DW 32

// Memory write queue, one slot per AXI write ID
`define VH_WQ_SLOT_N `VH_AXI_WR_N
`define VH_WQ_SLOT_W 5
// Address rows of the memory reads
`define VH_MEM_ROW_N 128
`define VH_MEM_ROW_W 7

// Configuration fields
`define VH_PF_THRESH_W 7
`define VH_QOS_SHARE_W 7
`define VH_GRANT_RECLAIM_W 16
`define VH_QOS_AGING_W 8
`define VH_FENCE_LIMIT_W 12

// Directory ops, data destinations and events
`define VH_OPK_W 3
`define VH_AOP_W 2
`define VH_DST_W 2
`define VH_EV_W 5
`define VH_EV_N 32
`define VH_EV_INFO_W 16
// Buffer arm kinds
`define VH_ARM_KIND_W 2

// Snoop filter state
`define VH_SF_STATE_W 2

// Flits
`define VH_REQ_OPC_W 5
`define VH_REQ_SIZE_W 3
`define VH_REQ_W 81
`define VH_RSP_OPC_W 4
`define VH_RSP_W 46
`define VH_SNP_OPC_W 4
`define VH_SNP_W 84
`define VH_DAT_OPC_W 3
`define VH_DAT_W 334
// Cache state and error fields of RSP and DAT flits
`define VH_RESP_W 3
`define VH_ERR_W 2

`endif
