// RAS unit. Every source unit reports events on its own port. We register them, add the
// per-class pulses into saturating counters and sticky status bits, and keep the first
// logged event plus a log of the first eight after a clear. Only one log candidate per
// cycle is taken, by fixed priority (sf, llt, lld, mem, dbuf, trk, snp, arb, ing, fence). The
// scrubber asks the tracker's P0 for one SCRUB pass per set at the configured interval, waits
// until the LLC data array has read the ways of that set, and asks for a second pass of the
// same set when clean ways have to be dropped.
`include "vh_widths.vh"

module vh_ras #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Event ports
    input wire                     ing_ev_valid,
    input wire [     `VH_EV_W-1:0] ing_ev_class,
    input wire [     `VH_PA_W-1:0] ing_ev_addr,
    input wire [   `VH_NODE_W-1:0] ing_ev_node,
    input wire [`VH_EV_INFO_W-1:0] ing_ev_info,
    input wire [     `VH_EV_N-1:0] ing_ev_cnt,
    input wire                     arb_ev_valid,
    input wire [     `VH_EV_W-1:0] arb_ev_class,
    input wire [     `VH_PA_W-1:0] arb_ev_addr,
    input wire [   `VH_NODE_W-1:0] arb_ev_node,
    input wire [`VH_EV_INFO_W-1:0] arb_ev_info,
    input wire [     `VH_EV_N-1:0] arb_ev_cnt,
    input wire                     trk_ev_valid,
    input wire [     `VH_EV_W-1:0] trk_ev_class,
    input wire [     `VH_PA_W-1:0] trk_ev_addr,
    input wire [   `VH_NODE_W-1:0] trk_ev_node,
    input wire [`VH_EV_INFO_W-1:0] trk_ev_info,
    input wire [     `VH_EV_N-1:0] trk_ev_cnt,
    input wire                     sf_ev_valid,
    input wire [     `VH_EV_W-1:0] sf_ev_class,
    input wire [     `VH_PA_W-1:0] sf_ev_addr,
    input wire [   `VH_NODE_W-1:0] sf_ev_node,
    input wire [`VH_EV_INFO_W-1:0] sf_ev_info,
    input wire [     `VH_EV_N-1:0] sf_ev_cnt,
    input wire                     llt_ev_valid,
    input wire [     `VH_EV_W-1:0] llt_ev_class,
    input wire [     `VH_PA_W-1:0] llt_ev_addr,
    input wire [   `VH_NODE_W-1:0] llt_ev_node,
    input wire [`VH_EV_INFO_W-1:0] llt_ev_info,
    input wire [     `VH_EV_N-1:0] llt_ev_cnt,
    input wire                     snp_ev_valid,
    input wire [     `VH_EV_W-1:0] snp_ev_class,
    input wire [     `VH_PA_W-1:0] snp_ev_addr,
    input wire [   `VH_NODE_W-1:0] snp_ev_node,
    input wire [`VH_EV_INFO_W-1:0] snp_ev_info,
    input wire [     `VH_EV_N-1:0] snp_ev_cnt,
    input wire                     lld_ev_valid,
    input wire [     `VH_EV_W-1:0] lld_ev_class,
    input wire [     `VH_PA_W-1:0] lld_ev_addr,
    input wire [   `VH_NODE_W-1:0] lld_ev_node,
    input wire [`VH_EV_INFO_W-1:0] lld_ev_info,
    input wire [     `VH_EV_N-1:0] lld_ev_cnt,
    input wire                     mem_ev_valid,
    input wire [     `VH_EV_W-1:0] mem_ev_class,
    input wire [     `VH_PA_W-1:0] mem_ev_addr,
    input wire [   `VH_NODE_W-1:0] mem_ev_node,
    input wire [`VH_EV_INFO_W-1:0] mem_ev_info,
    input wire [     `VH_EV_N-1:0] mem_ev_cnt,
    input wire                     dbuf_ev_valid,
    input wire [     `VH_EV_W-1:0] dbuf_ev_class,
    input wire [     `VH_PA_W-1:0] dbuf_ev_addr,
    input wire [   `VH_NODE_W-1:0] dbuf_ev_node,
    input wire [`VH_EV_INFO_W-1:0] dbuf_ev_info,
    input wire [     `VH_EV_N-1:0] dbuf_ev_cnt,
    input wire                     fence_ev_valid,
    input wire [     `VH_EV_W-1:0] fence_ev_class,
    input wire [     `VH_PA_W-1:0] fence_ev_addr,
    input wire [   `VH_NODE_W-1:0] fence_ev_node,
    input wire [`VH_EV_INFO_W-1:0] fence_ev_info,
    input wire [     `VH_EV_N-1:0] fence_ev_cnt,

    // Scrubber
    input  wire                 dir_init_done,
    input  wire                 cfg_scrub_en,
    input  wire [         15:0] cfg_scrub_interval,
    output reg                  ras_p0_req_valid,
    output reg  [    SET_W-1:0] ras_p0_req_set,
    input  wire                 trk_ras_p0_gnt,
    output reg  [`VH_WAY_N-1:0] ras_llt_scrub_drop,
    input  wire                 lld_ras_scrub_done,
    input  wire [`VH_WAY_N-1:0] lld_ras_scrub_drop,

    // Register access from vh_regs
    input  wire                    reg_ras_valid,
    input  wire                    reg_ras_write,
    input  wire [  `VH_APB_AW-1:0] reg_ras_addr,
    input  wire [  `VH_APB_DW-1:0] reg_ras_wdata,
    input  wire [`VH_APB_DW/8-1:0] reg_ras_wstrb,
    output reg  [  `VH_APB_DW-1:0] ras_reg_rdata,
    output reg                     ras_reg_err,

    output reg irq
);

  `include "vh_params.vh"
  `include "vh_regmap.vh"

  localparam SRC_N = 10;
  localparam INC_W = 4;
  localparam CNT_W = 32;
  localparam LOG_N = 8;
  localparam LOG_W = 3;
  localparam REC_W = VH_EV_W + VH_NODE_W + VH_PA_W + VH_EV_INFO_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // Record layout {class, node, addr, info}
  localparam REC_INFO_LSB = 0;
  localparam REC_ADDR_LSB = VH_EV_INFO_W;
  localparam REC_NODE_LSB = REC_ADDR_LSB + VH_PA_W;
  localparam REC_CLASS_LSB = REC_NODE_LSB + VH_NODE_W;

  // Register fields
  localparam INFO_NODE_LSB = 8;
  localparam INFO_VALID_BIT = 31;
  localparam LOG_CTRL_OVF_BIT = 8;
  localparam LOG_CTRL_CLEAR_BIT = 31;

  // Sources in log priority order
  wire [SRC_N-1:0] src_valid = {
    fence_ev_valid,
    ing_ev_valid,
    arb_ev_valid,
    snp_ev_valid,
    trk_ev_valid,
    dbuf_ev_valid,
    mem_ev_valid,
    lld_ev_valid,
    llt_ev_valid,
    sf_ev_valid
  };
  wire [SRC_N*REC_W-1:0] src_rec = {
    {fence_ev_class, fence_ev_node, fence_ev_addr, fence_ev_info},
    {ing_ev_class, ing_ev_node, ing_ev_addr, ing_ev_info},
    {arb_ev_class, arb_ev_node, arb_ev_addr, arb_ev_info},
    {snp_ev_class, snp_ev_node, snp_ev_addr, snp_ev_info},
    {trk_ev_class, trk_ev_node, trk_ev_addr, trk_ev_info},
    {dbuf_ev_class, dbuf_ev_node, dbuf_ev_addr, dbuf_ev_info},
    {mem_ev_class, mem_ev_node, mem_ev_addr, mem_ev_info},
    {lld_ev_class, lld_ev_node, lld_ev_addr, lld_ev_info},
    {llt_ev_class, llt_ev_node, llt_ev_addr, llt_ev_info},
    {sf_ev_class, sf_ev_node, sf_ev_addr, sf_ev_info}
  };
  wire [SRC_N*VH_EV_N-1:0] src_cnt = {
    fence_ev_cnt,
    ing_ev_cnt,
    arb_ev_cnt,
    snp_ev_cnt,
    trk_ev_cnt,
    dbuf_ev_cnt,
    mem_ev_cnt,
    lld_ev_cnt,
    llt_ev_cnt,
    sf_ev_cnt
  };

  // Input stage: per-class pulse sums and the log candidate
  reg [VH_EV_N*INC_W-1:0] inc_q;
  reg cand_valid;
  reg [REC_W-1:0] cand_rec;

  wire [SRC_N-1:0] cand_onehot;
  wire cand_any;
  reg [REC_W-1:0] cand_pick;

  // The record is taken with an AND-OR mux on the one-hot, so the index is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  vh_ffs #(
      .N(SRC_N)
  ) u_cand_ffs (
      .ffs_in    (src_valid),
      .ffs_onehot(cand_onehot),
      .ffs_idx   (),
      .ffs_any   (cand_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [VH_EV_N*INC_W-1:0] inc_sum;
  integer c, u;
  always @* begin
    cand_pick = {REC_W{1'b0}};
    for (u = 0; u < SRC_N; u = u + 1)
    cand_pick = cand_pick | (src_rec[u*REC_W+:REC_W] & {REC_W{cand_onehot[u]}});
    inc_sum = {(VH_EV_N * INC_W) {1'b0}};
    for (c = 0; c < VH_EV_N; c = c + 1)
    for (u = 0; u < SRC_N; u = u + 1)
    inc_sum[c*INC_W+:INC_W] = inc_sum[c*INC_W+:INC_W] + {{(INC_W - 1) {1'b0}}, src_cnt[u*VH_EV_N+c]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q      <= {(VH_EV_N * INC_W) {1'b0}};
      cand_valid <= 1'b0;
    end else begin
      inc_q      <= inc_sum;
      cand_valid <= cand_any;
    end
  end

  always @(posedge clk) begin
    if (cand_any) cand_rec <= cand_pick;
  end

  // Register decode
  wire acc_write = reg_ras_valid && reg_ras_write;
  wire [31:0] wmask = {
    {8{reg_ras_wstrb[3]}}, {8{reg_ras_wstrb[2]}}, {8{reg_ras_wstrb[1]}}, {8{reg_ras_wstrb[0]}}
  };
  wire [31:0] wbits = reg_ras_wdata & wmask;

  wire hit_status = reg_ras_addr == VH_REG_RAS_STATUS;
  wire hit_irq_en = reg_ras_addr == VH_REG_RAS_IRQ_EN;
  wire hit_first_info = reg_ras_addr == VH_REG_RAS_FIRST_INFO;
  wire hit_first_lo = reg_ras_addr == VH_REG_RAS_FIRST_ADDR_LO;
  wire hit_first_hi = reg_ras_addr == VH_REG_RAS_FIRST_ADDR_HI;
  wire hit_first_syn = reg_ras_addr == VH_REG_RAS_FIRST_SYN;
  wire hit_log_ctrl = reg_ras_addr == VH_REG_RAS_LOG_CTRL;
  wire        hit_log = reg_ras_addr >= VH_REG_RAS_LOG_BASE &&
      reg_ras_addr < VH_REG_RAS_LOG_BASE + 16 * LOG_N && reg_ras_addr[1:0] == 2'b00;
  wire hit_cnt = reg_ras_addr[11:7] == VH_REG_ERR_CNT_BASE[11:7] && reg_ras_addr[1:0] == 2'b00;
  wire [LOG_W-1:0] log_sel = reg_ras_addr[6:4] - VH_REG_RAS_LOG_BASE[6:4];
  wire [1:0] log_word = reg_ras_addr[3:2];
  wire [VH_EV_W-1:0] cnt_sel = reg_ras_addr[6:2];
  wire hit_any = hit_status || hit_irq_en || hit_first_info || hit_first_lo || hit_first_hi ||
      hit_first_syn || hit_log_ctrl || hit_log || hit_cnt;

  wire [VH_EV_N-1:0] status_clear = (acc_write && hit_status) ? wbits : {VH_EV_N{1'b0}};
  wire log_clear = acc_write && hit_log_ctrl && wbits[LOG_CTRL_CLEAR_BIT];
  wire [VH_EV_N-1:0] cnt_clear = (acc_write && hit_cnt) ?
      ({{(VH_EV_N - 1) {1'b0}}, 1'b1} << cnt_sel) : {VH_EV_N{1'b0}};

  // Counters and status
  reg [VH_EV_N*CNT_W-1:0] err_cnt;
  reg [VH_EV_N-1:0] status;
  reg [VH_EV_N-1:0] irq_en;

  genvar k;
  generate
    for (k = 0; k < VH_EV_N; k = k + 1) begin : g_class
      wire [INC_W-1:0] inc = inc_q[k*INC_W+:INC_W];
      wire [CNT_W-1:0] base = cnt_clear[k] ? {CNT_W{1'b0}} : err_cnt[k*CNT_W+:CNT_W];
      wire [  CNT_W:0] sum = {1'b0, base} + {{(CNT_W + 1 - INC_W) {1'b0}}, inc};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          err_cnt[k*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
          status[k] <= 1'b0;
        end else begin
          err_cnt[k*CNT_W+:CNT_W] <= sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
          status[k] <= (status[k] && !status_clear[k]) || inc != {INC_W{1'b0}};
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en <= {VH_EV_N{1'b0}};
      irq    <= 1'b0;
    end else begin
      if (acc_write && hit_irq_en) irq_en <= (irq_en & ~wmask) | wbits;
      irq <= |(status & irq_en);
    end
  end

  // First error and log
  // A clear empties both before this cycle's candidate goes in, so that event is kept.
  reg                    first_valid;
  reg  [      REC_W-1:0] first_rec;
  reg  [        LOG_W:0] log_count;
  reg                    log_overflow;
  reg  [LOG_N*REC_W-1:0] log_rec;

  wire                   first_empty = log_clear || !first_valid;
  wire [        LOG_W:0] log_fill = log_clear ? {(LOG_W + 1) {1'b0}} : log_count;
  wire                   log_full = log_fill == LOG_N;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      log_count    <= {(LOG_W + 1) {1'b0}};
      log_overflow <= 1'b0;
    end else begin
      first_valid  <= !first_empty || cand_valid;
      log_count    <= (cand_valid && !log_full) ? log_fill + 1'b1 : log_fill;
      log_overflow <= (log_overflow && !log_clear) || (cand_valid && log_full);
    end
  end

  integer e;
  always @(posedge clk) begin
    if (cand_valid && first_empty) first_rec <= cand_rec;
    for (e = 0; e < LOG_N; e = e + 1)
    if (cand_valid && log_fill == e[LOG_W:0]) log_rec[e*REC_W+:REC_W] <= cand_rec;
  end

  // Read data
  function [31:0] info_word;
    input [VH_EV_W-1:0] class_id;
    input [VH_NODE_W-1:0] node;
    begin
      info_word = 32'd0;
      info_word[INFO_VALID_BIT] = 1'b1;
      info_word[INFO_NODE_LSB+:VH_NODE_W] = node;
      info_word[0+:VH_EV_W] = class_id;
    end
  endfunction

  reg [REC_W-1:0] log_pick;
  reg [CNT_W-1:0] cnt_pick;
  wire log_pick_valid = {1'b0, log_sel} < log_count;
  reg [31:0] rdata;
  reg [31:0] log_rdata;

  // Read selects as AND-OR muxes
  integer r;
  always @* begin
    log_pick = {REC_W{1'b0}};
    for (r = 0; r < LOG_N; r = r + 1)
    log_pick = log_pick | (log_rec[r*REC_W+:REC_W] & {REC_W{log_sel == r[LOG_W-1:0]}});
    cnt_pick = {CNT_W{1'b0}};
    for (r = 0; r < VH_EV_N; r = r + 1)
    cnt_pick = cnt_pick | (err_cnt[r*CNT_W+:CNT_W] & {CNT_W{cnt_sel == r[VH_EV_W-1:0]}});
  end

  always @* begin
    case (log_word)
      2'd0:
      log_rdata = info_word(log_pick[REC_CLASS_LSB+:VH_EV_W], log_pick[REC_NODE_LSB+:VH_NODE_W]);
      2'd1: log_rdata = log_pick[REC_ADDR_LSB+:32];
      2'd2: log_rdata = {16'd0, log_pick[REC_ADDR_LSB+32+:16]};
      default: log_rdata = {16'd0, log_pick[REC_INFO_LSB+:VH_EV_INFO_W]};
    endcase
    if (!log_pick_valid) log_rdata = 32'd0;

    rdata = 32'd0;
    if (hit_status) rdata = status;
    if (hit_irq_en) rdata = irq_en;
    if (hit_first_info)
      rdata = first_valid ? info_word(
        first_rec[REC_CLASS_LSB+:VH_EV_W], first_rec[REC_NODE_LSB+:VH_NODE_W]
      ) : 32'd0;
    if (hit_first_lo) rdata = first_valid ? first_rec[REC_ADDR_LSB+:32] : 32'd0;
    if (hit_first_hi) rdata = first_valid ? {16'd0, first_rec[REC_ADDR_LSB+32+:16]} : 32'd0;
    if (hit_first_syn) rdata = first_valid ? {16'd0, first_rec[REC_INFO_LSB+:VH_EV_INFO_W]} : 32'd0;
    if (hit_log_ctrl) begin
      rdata[LOG_W:0] = log_count;
      rdata[LOG_CTRL_OVF_BIT] = log_overflow;
    end
    if (hit_log) rdata = log_rdata;
    if (hit_cnt) rdata = cnt_pick;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ras_reg_err <= 1'b0;
    else ras_reg_err <= reg_ras_valid && !hit_any;
  end

  always @(posedge clk) begin
    if (reg_ras_valid) ras_reg_rdata <= (reg_ras_write || !hit_any) ? 32'd0 : rdata;
  end

  // Scrubber
  // A pass holds its set and drop mask from the request until the data array reports the end
  // of the pass. The interval timer runs from the grant of the first pass of a set.
  localparam [1:0] SCRUB_WAIT = 2'd0;
  localparam [1:0] SCRUB_ASK = 2'd1;
  localparam [1:0] SCRUB_DATA = 2'd2;

  reg [1:0] scrub_state;
  reg [15:0] scrub_timer;
  wire scrub_on = cfg_scrub_en && dir_init_done;
  wire scrub_first = ras_llt_scrub_drop == 16'd0;
  wire scrub_gnt = ras_p0_req_valid && trk_ras_p0_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer <= 16'd0;
    end else if (!scrub_on || (scrub_gnt && scrub_first)) begin
      scrub_timer <= cfg_scrub_interval;
    end else if (scrub_timer != 16'd0) begin
      scrub_timer <= scrub_timer - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state        <= SCRUB_WAIT;
      ras_p0_req_valid   <= 1'b0;
      ras_p0_req_set     <= {SET_W{1'b0}};
      ras_llt_scrub_drop <= 16'd0;
    end else begin
      case (scrub_state)
        SCRUB_ASK: begin
          if (scrub_gnt) begin
            scrub_state <= SCRUB_DATA;
            ras_p0_req_valid <= 1'b0;
          end else if (!scrub_on) begin
            // A drop pass not yet granted is given up, and the walk moves on
            scrub_state <= SCRUB_WAIT;
            ras_p0_req_valid <= 1'b0;
            if (!scrub_first) begin
              ras_p0_req_set <= ras_p0_req_set + 1'b1;
              ras_llt_scrub_drop <= 16'd0;
            end
          end
        end
        SCRUB_DATA: begin
          if (lld_ras_scrub_done) begin
            if (scrub_first && scrub_on && (lld_ras_scrub_drop != 16'd0)) begin
              scrub_state <= SCRUB_ASK;
              ras_p0_req_valid <= 1'b1;
              ras_llt_scrub_drop <= lld_ras_scrub_drop;
            end else begin
              scrub_state <= SCRUB_WAIT;
              ras_p0_req_set <= ras_p0_req_set + 1'b1;
              ras_llt_scrub_drop <= 16'd0;
            end
          end
        end
        default: begin
          if (scrub_on && (scrub_timer == 16'd0)) begin
            scrub_state <= SCRUB_ASK;
            ras_p0_req_valid <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
