// APB4 register file. Every transfer takes one wait state: the first access cycle performs
// the write or samples the read data, and PREADY rises in the next. Offsets 0x100 to 0x2ff
// belong to the RAS unit, which answers in that same second cycle. Unmapped or misaligned
// offsets return PSLVERR, and writes to read-only registers are ignored.
`include "vh_widths.vh"

module vh_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                    apb_psel,
    input  wire                    apb_penable,
    input  wire                    apb_pwrite,
    input  wire [  `VH_APB_AW-1:0] apb_paddr,
    input  wire [  `VH_APB_DW-1:0] apb_pwdata,
    input  wire [`VH_APB_DW/8-1:0] apb_pstrb,
    // Protection attributes do not change any access
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [  `VH_APB_DW-1:0] apb_prdata,
    output wire                    apb_pready,
    output wire                    apb_pslverr,

    input wire [ `VH_NODE_W-1:0] strap_node_id,
    input wire [`VH_SLICE_W-1:0] strap_slice_idx,
    input wire                   dir_init_done,
    input wire [   `VH_RQ_N-1:0] fence_nodes,

    // Performance pulses
    input wire               arb_perf_accept,
    input wire               arb_perf_retry,
    input wire               arb_perf_decline,
    input wire               trk_perf_llc_hit,
    input wire               trk_perf_llc_miss,
    input wire               snp_perf_sent,
    input wire               egr_perf_dat,
    input wire               mem_perf_rd,
    input wire               mem_perf_wr,
    input wire               sf_perf_evict,
    input wire [`VH_TRK_W:0] trk_perf_busy,

    // RAS register window
    output wire                    reg_ras_valid,
    output wire                    reg_ras_write,
    output wire [  `VH_APB_AW-1:0] reg_ras_addr,
    output wire [  `VH_APB_DW-1:0] reg_ras_wdata,
    output wire [`VH_APB_DW/8-1:0] reg_ras_wstrb,
    input  wire [  `VH_APB_DW-1:0] ras_reg_rdata,
    input  wire                    ras_reg_err,

    // Configuration
    output wire [           `VH_TICK_DIV_W-1:0] cfg_tick_div,
    output wire [            `VH_TIMEOUT_W-1:0] cfg_timeout,
    output wire [          `VH_PF_THRESH_W-1:0] cfg_pf_thresh,
    output wire [`VH_QOS_N*`VH_QOS_SHARE_W-1:0] cfg_qos_share,
    output wire [      `VH_GRANT_RECLAIM_W-1:0] cfg_grant_reclaim,
    output wire [          `VH_QOS_AGING_W-1:0] cfg_qos_aging,
    output wire                                 cfg_scrub_en,
    output wire [                         15:0] cfg_scrub_interval,
    output wire [            `VH_TIMEOUT_W-1:0] cfg_bi_timeout,
    output wire [        `VH_FENCE_LIMIT_W-1:0] cfg_fence_limit
);

  `include "vh_params.vh"
  `include "vh_regmap.vh"

  localparam COUNT_W = 32;
  localparam QOS_FIELD_W = 7;
  localparam QOS_LANE_W = 8;
  localparam [11:0] RAS_FIRST = 12'h100;
  localparam [11:0] RAS_LAST = 12'h2ff;

  // Field positions
  localparam TIMEOUT_LSB = 16;
  localparam SCRUB_INTERVAL_LSB = 16;
  localparam STRAP_SLICE_LSB = 8;

  // Access phase
  reg         apb_ack;
  reg         ack_ras;
  reg         ack_err;
  reg  [31:0] ack_rdata;

  wire        access = apb_psel && apb_penable && !apb_ack;
  wire        in_ras = apb_paddr >= RAS_FIRST && apb_paddr <= RAS_LAST;
  wire        write = access && apb_pwrite && !in_ras;
  wire [31:0] wmask = {{8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};

  assign reg_ras_valid = access && in_ras;
  assign reg_ras_write = apb_pwrite;
  assign reg_ras_addr  = apb_paddr;
  assign reg_ras_wdata = apb_pwdata;
  assign reg_ras_wstrb = apb_pstrb;

  assign apb_pready    = apb_ack;
  assign apb_prdata    = ack_ras ? ras_reg_rdata : ack_rdata;
  assign apb_pslverr   = apb_ack && (ack_ras ? ras_reg_err : ack_err);

  // Configuration registers
  reg [31:0] trk_timeout_reg;
  reg [31:0] pf_thresh_reg;
  reg [31:0] qos_share_reg;
  reg [31:0] grant_reclaim_reg;
  reg [31:0] qos_aging_reg;
  reg [31:0] scrub_ctrl_reg;
  reg [31:0] bi_timeout_reg;
  reg [31:0] fence_limit_reg;

  localparam [31:0] TRK_TIMEOUT_MASK = 32'h000f_ffff;
  localparam [31:0] PF_THRESH_MASK = 32'h0000_007f;
  localparam [31:0] QOS_SHARE_MASK = 32'h7f7f_7f7f;
  localparam [31:0] GRANT_RECLAIM_MASK = 32'h0000_ffff;
  localparam [31:0] QOS_AGING_MASK = 32'h0000_00ff;
  localparam [31:0] SCRUB_CTRL_MASK = 32'hffff_0001;
  localparam [31:0] BI_TIMEOUT_MASK = 32'h0000_000f;
  localparam [31:0] FENCE_LIMIT_MASK = 32'h0000_0fff;

  localparam [31:0] TRK_TIMEOUT_RESET = {12'd0, VH_RST_TIMEOUT, VH_RST_TICK_DIV};
  localparam [31:0] PF_THRESH_RESET = {25'd0, VH_RST_PF_THRESH};
  localparam [31:0] QOS_SHARE_RESET = {4{1'b0, VH_RST_QOS_SHARE}};
  localparam [31:0] GRANT_RECLAIM_RESET = {16'd0, VH_RST_GRANT_RECLAIM};
  localparam [31:0] QOS_AGING_RESET = {24'd0, VH_RST_QOS_AGING};
  localparam [31:0] SCRUB_CTRL_RESET = {VH_RST_SCRUB_INTERVAL, 16'd0};
  localparam [31:0] BI_TIMEOUT_RESET = {28'd0, VH_RST_BI_TIMEOUT};
  localparam [31:0] FENCE_LIMIT_RESET = {20'd0, VH_RST_FENCE_LIMIT};

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] strobe;
    input [31:0] field;
    begin
      merge = ((old & ~strobe) | (data & strobe)) & field;
    end
  endfunction

  // Clamps at write. An aging of 0 would let the highest class win every grant, and a grant
  // reclaimed before its requester can resend would be lost again on every retry. A
  // back-invalidation limit of one tick can end a job a cycle after it starts, and in a full set
  // every such timeout evicts another line through its reinstall. Three ticks give every job at
  // least two full ticks. The fence limit stays far above any legal answer time, because a fence
  // cannot be undone without a reset.
  localparam [31:0] GRANT_RECLAIM_MIN = {16'd0, VH_MIN_GRANT_RECLAIM};
  localparam [31:0] QOS_AGING_MIN = {24'd0, VH_MIN_QOS_AGING};
  localparam [31:0] BI_TIMEOUT_MIN = {28'd0, VH_MIN_BI_TIMEOUT};
  localparam [31:0] FENCE_LIMIT_MIN = {20'd0, VH_MIN_FENCE_LIMIT};

  wire [31:0] reclaim_merged = merge(grant_reclaim_reg, apb_pwdata, wmask, GRANT_RECLAIM_MASK);
  wire [31:0] aging_merged = merge(qos_aging_reg, apb_pwdata, wmask, QOS_AGING_MASK);
  wire [31:0] reclaim_write = (reclaim_merged < GRANT_RECLAIM_MIN) ? GRANT_RECLAIM_MIN : reclaim_merged;
  wire [31:0] aging_write = (aging_merged < QOS_AGING_MIN) ? QOS_AGING_MIN : aging_merged;
  wire [31:0] bi_merged = merge(bi_timeout_reg, apb_pwdata, wmask, BI_TIMEOUT_MASK);
  wire [31:0] bi_write = (bi_merged < BI_TIMEOUT_MIN) ? BI_TIMEOUT_MIN : bi_merged;
  wire [31:0] fence_merged = merge(fence_limit_reg, apb_pwdata, wmask, FENCE_LIMIT_MASK);
  wire [31:0] fence_write = (fence_merged < FENCE_LIMIT_MIN) ? FENCE_LIMIT_MIN : fence_merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_timeout_reg   <= TRK_TIMEOUT_RESET;
      pf_thresh_reg     <= PF_THRESH_RESET;
      qos_share_reg     <= QOS_SHARE_RESET;
      grant_reclaim_reg <= GRANT_RECLAIM_RESET;
      qos_aging_reg     <= QOS_AGING_RESET;
      scrub_ctrl_reg    <= SCRUB_CTRL_RESET;
      bi_timeout_reg    <= BI_TIMEOUT_RESET;
      fence_limit_reg   <= FENCE_LIMIT_RESET;
    end else if (write) begin
      case (apb_paddr)
        VH_REG_TRK_TIMEOUT:
        trk_timeout_reg <= merge(trk_timeout_reg, apb_pwdata, wmask, TRK_TIMEOUT_MASK);
        VH_REG_PF_THRESH: pf_thresh_reg <= merge(pf_thresh_reg, apb_pwdata, wmask, PF_THRESH_MASK);
        VH_REG_QOS_SHARE: qos_share_reg <= merge(qos_share_reg, apb_pwdata, wmask, QOS_SHARE_MASK);
        VH_REG_GRANT_RECLAIM: grant_reclaim_reg <= reclaim_write;
        VH_REG_QOS_AGING: qos_aging_reg <= aging_write;
        VH_REG_SCRUB_CTRL:
        scrub_ctrl_reg <= merge(scrub_ctrl_reg, apb_pwdata, wmask, SCRUB_CTRL_MASK);
        VH_REG_BI_TIMEOUT: bi_timeout_reg <= bi_write;
        VH_REG_FENCE_LIMIT: fence_limit_reg <= fence_write;
        default: ;
      endcase
    end
  end

  assign cfg_tick_div = trk_timeout_reg[15:0];
  assign cfg_timeout = trk_timeout_reg[TIMEOUT_LSB+:4];
  assign cfg_pf_thresh = pf_thresh_reg[QOS_FIELD_W-1:0];
  assign cfg_qos_share = {
    qos_share_reg[3*QOS_LANE_W+:QOS_FIELD_W],
    qos_share_reg[2*QOS_LANE_W+:QOS_FIELD_W],
    qos_share_reg[1*QOS_LANE_W+:QOS_FIELD_W],
    qos_share_reg[0+:QOS_FIELD_W]
  };
  assign cfg_grant_reclaim = grant_reclaim_reg[15:0];
  assign cfg_qos_aging = qos_aging_reg[7:0];
  assign cfg_scrub_en = scrub_ctrl_reg[0];
  assign cfg_scrub_interval = scrub_ctrl_reg[SCRUB_INTERVAL_LSB+:16];
  assign cfg_bi_timeout = bi_timeout_reg[3:0];
  assign cfg_fence_limit = fence_limit_reg[VH_FENCE_LIMIT_W-1:0];

  // Performance counters
  wire [VH_PERF_N*COUNT_W-1:0] perf_increment;
  reg  [VH_PERF_N*COUNT_W-1:0] perf_count;

  assign perf_increment[VH_PERF_REQ_ACCEPT*COUNT_W+:COUNT_W] = {31'd0, arb_perf_accept};
  assign perf_increment[VH_PERF_RETRY*COUNT_W+:COUNT_W] = {31'd0, arb_perf_retry};
  assign perf_increment[VH_PERF_DECLINE*COUNT_W+:COUNT_W] = {31'd0, arb_perf_decline};
  assign perf_increment[VH_PERF_LLC_HIT*COUNT_W+:COUNT_W] = {31'd0, trk_perf_llc_hit};
  assign perf_increment[VH_PERF_LLC_MISS*COUNT_W+:COUNT_W] = {31'd0, trk_perf_llc_miss};
  assign perf_increment[VH_PERF_SNP_SENT*COUNT_W+:COUNT_W] = {31'd0, snp_perf_sent};
  assign perf_increment[VH_PERF_DAT_OUT*COUNT_W+:COUNT_W] = {31'd0, egr_perf_dat};
  assign perf_increment[VH_PERF_AXI_RD*COUNT_W+:COUNT_W] = {31'd0, mem_perf_rd};
  assign perf_increment[VH_PERF_AXI_WR*COUNT_W+:COUNT_W] = {31'd0, mem_perf_wr};
  assign perf_increment[VH_PERF_SF_EVICT*COUNT_W+:COUNT_W] = {31'd0, sf_perf_evict};
  assign perf_increment[VH_PERF_TRK_BUSY*COUNT_W+:COUNT_W] = {25'd0, trk_perf_busy};
  assign perf_increment[VH_PERF_CYCLES*COUNT_W+:COUNT_W] = 32'd1;

  wire hit_perf = apb_paddr >= VH_REG_PERF_BASE &&
      apb_paddr < VH_REG_PERF_BASE + 4 * VH_PERF_N && apb_paddr[1:0] == 2'b00;
  wire [3:0] perf_sel = apb_paddr[5:2];

  // A write clears the counter, and the increment of that cycle still counts
  genvar p;
  generate
    for (p = 0; p < VH_PERF_N; p = p + 1) begin : g_perf
      wire clear = write && hit_perf && perf_sel == p;
      wire [COUNT_W-1:0] base = clear ? {COUNT_W{1'b0}} : perf_count[p*COUNT_W+:COUNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) perf_count[p*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        else perf_count[p*COUNT_W+:COUNT_W] <= base + perf_increment[p*COUNT_W+:COUNT_W];
      end
    end
  endgenerate

  // Read decode
  reg     [       31:0] rdata;
  reg                   mapped;
  reg     [COUNT_W-1:0] perf_pick;

  integer               r;
  always @* begin
    perf_pick = {COUNT_W{1'b0}};
    for (r = 0; r < VH_PERF_N; r = r + 1)
    perf_pick = perf_pick | (perf_count[r*COUNT_W+:COUNT_W] & {COUNT_W{perf_sel == r[3:0]}});
  end

  always @* begin
    rdata  = 32'd0;
    mapped = 1'b1;
    case (apb_paddr)
      VH_REG_ID: rdata = VH_ID_VALUE;
      VH_REG_STRAP: begin
        rdata[6:0] = strap_node_id;
        rdata[STRAP_SLICE_LSB+:5] = strap_slice_idx;
      end
      VH_REG_STATUS: rdata[0] = dir_init_done;
      VH_REG_TRK_TIMEOUT: rdata = trk_timeout_reg;
      VH_REG_PF_THRESH: rdata = pf_thresh_reg;
      VH_REG_QOS_SHARE: rdata = qos_share_reg;
      VH_REG_GRANT_RECLAIM: rdata = grant_reclaim_reg;
      VH_REG_QOS_AGING: rdata = qos_aging_reg;
      VH_REG_SCRUB_CTRL: rdata = scrub_ctrl_reg;
      VH_REG_BI_TIMEOUT: rdata = bi_timeout_reg;
      VH_REG_FENCE_LIMIT: rdata = fence_limit_reg;
      VH_REG_FENCE_CORES: rdata = fence_nodes[VH_CORE_N-1:0];
      VH_REG_FENCE_IO: rdata[VH_IO_N-1:0] = fence_nodes[VH_RQ_N-1:VH_CORE_N];
      default: begin
        mapped = hit_perf;
        if (hit_perf) rdata = perf_pick;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ack <= 1'b0;
      ack_ras <= 1'b0;
      ack_err <= 1'b0;
    end else begin
      apb_ack <= access;
      if (access) begin
        ack_ras <= in_ras;
        ack_err <= !in_ras && !mapped;
      end
    end
  end

  always @(posedge clk) begin
    if (access) ack_rdata <= (apb_pwrite || !mapped) ? 32'd0 : rdata;
  end

endmodule
