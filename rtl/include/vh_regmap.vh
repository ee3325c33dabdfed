// Included inside module bodies, so it carries no include guard
// Every module includes all definitions and uses only some of them
/* verilator lint_off UNUSEDPARAM */
`include "vh_widths.vh"

localparam VH_REG_ID = 12'h000;
localparam VH_REG_STRAP = 12'h004;
localparam VH_REG_STATUS = 12'h008;
localparam VH_REG_TRK_TIMEOUT = 12'h010;
localparam VH_REG_PF_THRESH = 12'h014;
localparam VH_REG_QOS_SHARE = 12'h018;
localparam VH_REG_GRANT_RECLAIM = 12'h01c;
localparam VH_REG_QOS_AGING = 12'h020;
localparam VH_REG_SCRUB_CTRL = 12'h024;
localparam VH_REG_BI_TIMEOUT = 12'h028;
localparam VH_REG_FENCE_LIMIT = 12'h02c;
localparam VH_REG_FENCE_CORES = 12'h030;
localparam VH_REG_FENCE_IO = 12'h034;

localparam VH_REG_RAS_STATUS = 12'h100;
localparam VH_REG_RAS_IRQ_EN = 12'h104;
localparam VH_REG_RAS_FIRST_INFO = 12'h108;
localparam VH_REG_RAS_FIRST_ADDR_LO = 12'h10c;
localparam VH_REG_RAS_FIRST_ADDR_HI = 12'h110;
localparam VH_REG_RAS_FIRST_SYN = 12'h114;
localparam VH_REG_RAS_LOG_CTRL = 12'h118;
// Eight log entries of four words: info, address low, address high, syndrome
localparam VH_REG_RAS_LOG_BASE = 12'h120;
localparam VH_REG_ERR_CNT_BASE = 12'h200;
localparam VH_REG_PERF_BASE = 12'h300;

localparam [31:0] VH_ID_VALUE = 32'h5648_0001;

// Reset values
localparam [15:0] VH_RST_TICK_DIV = 16'h0400;
localparam [3:0] VH_RST_TIMEOUT = 4'hf;
localparam [`VH_PF_THRESH_W-1:0] VH_RST_PF_THRESH = 7'd8;
localparam [`VH_QOS_SHARE_W-1:0] VH_RST_QOS_SHARE = 7'd8;
localparam [`VH_GRANT_RECLAIM_W-1:0] VH_RST_GRANT_RECLAIM = 16'h1000;
localparam [`VH_QOS_AGING_W-1:0] VH_RST_QOS_AGING = 8'd1;
localparam [15:0] VH_RST_SCRUB_INTERVAL = 16'h0100;
localparam [3:0] VH_RST_BI_TIMEOUT = 4'hf;
localparam [`VH_FENCE_LIMIT_W-1:0] VH_RST_FENCE_LIMIT = 12'h400;

// Smallest values a write stores
localparam [`VH_GRANT_RECLAIM_W-1:0] VH_MIN_GRANT_RECLAIM = 16'h0100;
localparam [`VH_QOS_AGING_W-1:0] VH_MIN_QOS_AGING = 8'd1;
localparam [3:0] VH_MIN_BI_TIMEOUT = 4'd3;
localparam [`VH_FENCE_LIMIT_W-1:0] VH_MIN_FENCE_LIMIT = 12'h040;

// Performance counter indices
localparam VH_PERF_N = 12;
localparam VH_PERF_REQ_ACCEPT = 0;
localparam VH_PERF_RETRY = 1;
localparam VH_PERF_DECLINE = 2;
localparam VH_PERF_LLC_HIT = 3;
localparam VH_PERF_LLC_MISS = 4;
localparam VH_PERF_SNP_SENT = 5;
localparam VH_PERF_DAT_OUT = 6;
localparam VH_PERF_AXI_RD = 7;
localparam VH_PERF_AXI_WR = 8;
localparam VH_PERF_SF_EVICT = 9;
localparam VH_PERF_TRK_BUSY = 10;
localparam VH_PERF_CYCLES = 11;
/* verilator lint_on UNUSEDPARAM */
