// Snoop jobs, pass requests, aborts, closes, arms and events of the back-invalidation buffer.
// Each kind picks the lowest entry that wants it and holds its request until taken.
`include "vh_widths.vh"

module vh_sf_bi_send (
    input wire clk,
    input wire rst_n,

    input wire [`VH_SLICE_W-1:0] strap_slice_idx,

    // Entries
    input wire [ `VH_BI_N*`VH_GEN_W-1:0] ent_gen_flat,
    input wire [ `VH_BI_N*`VH_SLA_W-1:0] ent_sla_flat,
    input wire [`VH_BI_N*`VH_CORE_N-1:0] ent_vec_flat,
    input wire [           `VH_BI_N-1:0] ent_send,
    input wire [           `VH_BI_N-1:0] ent_req,
    input wire [           `VH_BI_N-1:0] ent_hold,
    input wire [           `VH_BI_N-1:0] ent_waiting,
    input wire [           `VH_BI_N-1:0] ent_reinstall_match,
    input wire [           `VH_BI_N-1:0] ent_abort_pend,
    input wire [           `VH_BI_N-1:0] ent_close_pend,
    input wire [           `VH_BI_N-1:0] ent_ev_first,
    input wire [           `VH_BI_N-1:0] ent_ev_lost,
    input wire [           `VH_BI_N-1:0] ent_ev_pend,

    // P4 insert and reinstall
    input wire                  bi_ins_valid,
    input wire [  `VH_BI_W-1:0] bi_ins_idx,
    input wire [ `VH_GEN_W-1:0] bi_ins_gen,
    input wire [`VH_NODE_W-1:0] bi_ins_node,
    input wire                  bi_re_done,
    input wire [  `VH_BI_W-1:0] bi_re_idx,

    // Snoop engine
    output wire                  sf_snp_job_valid,
    output wire [  `VH_BI_W-1:0] sf_snp_job_bi,
    output wire [ `VH_GEN_W-1:0] sf_snp_job_gen,
    output wire [`VH_LINE_W-1:0] sf_snp_job_line,
    output wire [`VH_CORE_N-1:0] sf_snp_job_vec,
    input  wire                  snp_sf_job_ready,
    output reg                   sf_snp_abort_valid,
    output reg  [  `VH_BI_W-1:0] sf_snp_abort_bi,

    // Line buffers
    output reg                  sf_dbuf_arm_valid,
    output reg [  `VH_BI_W-1:0] sf_dbuf_arm_bi,
    output reg [ `VH_GEN_W-1:0] sf_dbuf_arm_gen,
    output reg [`VH_NODE_W-1:0] sf_dbuf_arm_node,
    output reg                  sf_dbuf_close_valid,
    output reg [  `VH_BI_W-1:0] sf_dbuf_close_bi,

    // Pipeline pass requests
    output wire                 sf_p0_req_valid,
    output reg  [`VH_OPK_W-1:0] sf_p0_req_kind,
    output wire [ `VH_BI_W-1:0] sf_p0_req_bi,
    output wire [`VH_SLA_W-1:0] sf_p0_req_sla,
    input  wire                 trk_sf_p0_gnt,

    // Timeout and uncontained events
    input  wire                  bi_ev_ready,
    output wire                  bi_ev_timeout,
    output wire                  bi_ev_uncontained,
    output wire [  `VH_BI_W-1:0] bi_ev_idx,
    output wire [`VH_LINE_W-1:0] bi_ev_line,

    // Picks taken by the entries
    output reg  [`VH_BI_W-1:0] job_idx,
    output wire                job_take,
    output reg                 req_lock,
    output reg  [`VH_BI_W-1:0] req_idx,
    output wire                req_take,
    output wire                abort_any,
    output wire [`VH_BI_W-1:0] abort_idx,
    output wire                close_any,
    output wire [`VH_BI_W-1:0] close_idx,
    output wire                ev_take,
    output wire [`VH_BI_W-1:0] ev_idx
);

  // The shared include files define names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_func.vh"
  /* verilator lint_on UNUSEDPARAM */

  function [2:0] first_of8;
    input [7:0] vec;
    integer n;
    begin
      first_of8 = 3'd0;
      for (n = 7; n >= 0; n = n - 1) if (vec[n]) first_of8 = n[2:0];
    end
  endfunction

  wire [ VH_GEN_W-1:0] ent_gen[0:VH_BI_N-1];
  wire [ VH_SLA_W-1:0] ent_sla[0:VH_BI_N-1];
  wire [VH_CORE_N-1:0] ent_vec[0:VH_BI_N-1];

  genvar gi;
  generate
    for (gi = 0; gi < VH_BI_N; gi = gi + 1) begin : g_entry
      assign ent_gen[gi] = ent_gen_flat[gi*VH_GEN_W+:VH_GEN_W];
      assign ent_sla[gi] = ent_sla_flat[gi*VH_SLA_W+:VH_SLA_W];
      assign ent_vec[gi] = ent_vec_flat[gi*VH_CORE_N+:VH_CORE_N];
    end
  endgenerate

  // Snoop job, held until taken
  reg                job_lock;

  wire [VH_BI_N-1:0] send_cand = ent_send & ~(job_lock ? (8'd1 << job_idx) : 8'd0);
  wire [        2:0] send_idx = first_of8(send_cand);
  wire               send_any = |send_cand;

  assign job_take = job_lock && snp_sf_job_ready;

  assign sf_snp_job_valid = job_lock;
  assign sf_snp_job_bi = job_idx;
  assign sf_snp_job_gen = ent_gen[job_idx];
  assign sf_snp_job_line = vh_line_of_sla(ent_sla[job_idx], strap_slice_idx);
  assign sf_snp_job_vec = ent_vec[job_idx];

  // The entry is only locked once its vector is known to be nonzero, so an empty job never
  // reaches the snoop engine.
  wire send_pick = send_any && (ent_vec[send_idx] != {VH_CORE_N{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_lock <= 1'b0;
      job_idx  <= 3'd0;
    end else if (!job_lock || job_take) begin
      job_lock <= send_pick;
      job_idx  <= send_idx;
    end
  end

  // Pass request, held until granted. An entry with data home asks for a BIA pass that fills the
  // LLC, a holding entry for a reinstall pass. Data passes go first, and a holding entry whose
  // last pass found every way pinned waits out its backoff, so a reinstall that keeps failing
  // neither holds them up nor takes many P0 slots. A holding entry is not picked while an op in
  // P3 may carry its reinstall or P4 does it. The P3 check saw the entry unlocked, so P4 could
  // give the entry's own slot to the victim and change its line under the new request.
  wire req_data = |ent_req;
  wire [VH_BI_N-1:0] re_now = bi_re_done ? (8'd1 << bi_re_idx) : 8'd0;
  wire [VH_BI_N-1:0] req_cand = req_data ? ent_req :
      (ent_hold & ~ent_waiting & ~ent_reinstall_match & ~re_now);
  wire [2:0] req_pick_idx;
  wire req_any;

  assign req_pick_idx = first_of8(req_cand);
  assign req_any = |(req_cand);

  assign req_take = req_lock && trk_sf_p0_gnt;

  assign sf_p0_req_valid = req_lock;
  assign sf_p0_req_bi = req_idx;
  assign sf_p0_req_sla = ent_sla[req_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_lock <= 1'b0;
      req_idx <= 3'd0;
      sf_p0_req_kind <= VH_OPK_BIA;
    end else if (req_take) begin
      req_lock <= 1'b0;
    end else if (!req_lock && req_any) begin
      req_lock <= 1'b1;
      req_idx <= req_pick_idx;
      sf_p0_req_kind <= req_data ? VH_OPK_BIA : VH_OPK_BIR;
    end
  end

  // Abort, one per cycle
  assign abort_idx = first_of8(ent_abort_pend);
  assign abort_any = |(ent_abort_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_snp_abort_valid <= 1'b0;
      sf_snp_abort_bi <= 3'd0;
    end else begin
      sf_snp_abort_valid <= abort_any;
      sf_snp_abort_bi <= abort_idx;
    end
  end

  // Close of a line buffer still missing data, one per cycle
  assign close_idx = first_of8(ent_close_pend);
  assign close_any = |(ent_close_pend);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_dbuf_close_valid <= 1'b0;
      sf_dbuf_close_bi <= 3'd0;
    end else begin
      sf_dbuf_close_valid <= close_any;
      sf_dbuf_close_bi <= close_idx;
    end
  end

  // Line buffer arm, the cycle after the insert
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_dbuf_arm_valid <= 1'b0;
      sf_dbuf_arm_bi <= 3'd0;
      sf_dbuf_arm_gen <= 2'd0;
      sf_dbuf_arm_node <= VH_NODE_NONE;
    end else begin
      sf_dbuf_arm_valid <= bi_ins_valid;
      sf_dbuf_arm_bi <= bi_ins_idx;
      sf_dbuf_arm_gen <= bi_ins_gen;
      sf_dbuf_arm_node <= bi_ins_node;
    end
  end

  // Events, one per cycle in entry order. An entry logs its first timeout, then its second, then
  // its uncontained record. Data is lost when the snoopee promised it home and it never came.
  wire ev_any;

  assign ev_idx  = first_of8(ent_ev_pend);
  assign ev_any  = |(ent_ev_pend);

  assign ev_take = ev_any && bi_ev_ready;
  wire ev_is_timeout = ent_ev_first[ev_idx] || ent_ev_lost[ev_idx];

  assign bi_ev_timeout = ev_take && ev_is_timeout;
  assign bi_ev_uncontained = ev_take && !ev_is_timeout;
  assign bi_ev_idx = ev_idx;

  // Event line through a one-hot select of lines folded per entry. It reads as zero when no
  // event is waiting.
  wire [VH_BI_N-1:0] ev_onehot = ent_ev_pend & ~(ent_ev_pend - 8'd1);
  reg [VH_SLA_W-1:0] ev_sla;
  reg [VH_SLICE_W-1:0] ev_fold;

  integer e;
  always @* begin
    ev_sla  = {VH_SLA_W{1'b0}};
    ev_fold = {VH_SLICE_W{1'b0}};
    for (e = 0; e < VH_BI_N; e = e + 1) begin
      if (ev_onehot[e]) begin
        ev_sla  = ev_sla | ent_sla[e];
        ev_fold = ev_fold | vh_fold_sla(ent_sla[e]);
      end
    end
  end

  assign bi_ev_line = {ev_sla, strap_slice_idx ^ ev_fold};

endmodule
