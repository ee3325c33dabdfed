// Snoop engine. Every tracker and every back-invalidation entry owns one job slot, which
// holds two bits per core: unanswered, and sent (or, once answered, kept listed). The slots
// sit in three job table banks (tracker slots 0 to 31 and 32 to 63, and the back-invalidation
// entries). We send one snoop per cycle over all banks, fold each SnpResp into its slot, and
// report a job when nothing is unanswered, or once its owner has aborted it and its last
// snoop has been picked. A tracker slot whose aborted job still waits for late SnpResps stays
// owed until they come, and its tracker is not given out meanwhile. A fenced core is never
// snooped, and the job table answers for it. This level decodes the job starts and aborts
// and ORs the bank reads together.
`include "vh_widths.vh"

module vh_snp (
    input wire clk,
    input wire rst_n,

    input wire [`VH_NODE_W-1:0] strap_node_id,

    // Fenced nodes, bit i for node i
    input wire [`VH_RQ_N-1:0] fence_nodes,

    // Tracker jobs at P4
    input wire                     dir_p4_snp_valid,
    // The back-invalidation bit of a tracker job is always 0
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `VH_HTID_W-1:0] dir_p4_snp_htid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_SNP_OPC_W-1:0] dir_p4_snp_opc,
    input wire [   `VH_LINE_W-1:0] dir_p4_snp_line,
    input wire [   `VH_CORE_N-1:0] dir_p4_snp_vec,
    input wire [   `VH_NODE_W-1:0] dir_p4_snp_fwd_node,
    input wire [    `VH_TXN_W-1:0] dir_p4_snp_fwd_txnid,
    input wire                     dir_p4_snp_owner_valid,
    input wire [   `VH_CORE_W-1:0] dir_p4_snp_owner,

    // Back-invalidation jobs
    input  wire                  sf_snp_job_valid,
    input  wire [  `VH_BI_W-1:0] sf_snp_job_bi,
    input  wire [ `VH_GEN_W-1:0] sf_snp_job_gen,
    input  wire [`VH_LINE_W-1:0] sf_snp_job_line,
    input  wire [`VH_CORE_N-1:0] sf_snp_job_vec,
    input  wire                  sf_snp_job_owner_valid,
    input  wire [`VH_CORE_W-1:0] sf_snp_job_owner,
    output wire                  snp_sf_job_ready,
    input  wire                  sf_snp_abort_valid,
    input  wire [  `VH_BI_W-1:0] sf_snp_abort_bi,

    // Responses
    input wire                 ing_rsp_valid,
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,

    // Tracker abort and writeback-pending release
    input wire                  trk_snp_abort_valid,
    input wire [ `VH_TRK_W-1:0] trk_snp_abort_trk,
    input wire                  dir_p4_wbpend_dec_valid,
    input wire [`VH_CORE_W-1:0] dir_p4_wbpend_dec_node,

    // Egress
    output wire                 snp_egr_valid,
    output wire [`VH_SNP_W-1:0] snp_egr_flit,
    input  wire                 egr_snp_ready,

    // Tracker completion
    output wire                  snp_trk_done_valid,
    output wire [ `VH_TRK_W-1:0] snp_trk_done_trk,
    output wire [`VH_CORE_N-1:0] snp_trk_done_keep_vec,
    // Tracker slots whose timed-out job still waits for late SnpResps
    output wire [ `VH_TRK_N-1:0] snp_trk_owed,
    // Cores that owe those SnpResps
    output wire [`VH_CORE_N-1:0] snp_fence_owed,
    // Tracker jobs with a snoop not yet picked for the egress register
    output wire [ `VH_TRK_N-1:0] snp_trk_unsent,
    output wire                  snp_trk_done_owner_valid,
    output wire [`VH_CORE_W-1:0] snp_trk_done_owner,
    output wire                  snp_trk_done_owner_dirty,
    output wire                  snp_trk_done_fwd,
    output wire                  snp_trk_done_dhome,
    output wire                  snp_trk_done_pdirty,
    output wire [`VH_CORE_N-1:0] snp_trk_done_unanswered,
    // The job's fenced owner was answered for, and its data will not come
    output wire                  snp_trk_done_lost,

    // Back-invalidation completion
    output wire                  snp_sf_done_valid,
    output wire [  `VH_BI_W-1:0] snp_sf_done_bi,
    output wire                  snp_sf_done_dhome,
    output wire                  snp_sf_done_pdirty,
    output wire [`VH_CORE_N-1:0] snp_sf_done_unanswered,
    output wire [`VH_CORE_N-1:0] snp_sf_done_owed,

    // SnpResp naming a back-invalidation entry that no running job took
    output wire                           snp_sf_late_valid,
    output wire [           `VH_BI_W-1:0] snp_sf_late_bi,
    output wire [          `VH_GEN_W-1:0] snp_sf_late_gen,
    output wire [         `VH_CORE_W-1:0] snp_sf_late_core,
    output wire                           snp_sf_late_dhome,
    output wire                           snp_sf_late_owed,
    input  wire [           `VH_BI_N-1:0] sf_snp_owed_open,
    input  wire [ `VH_BI_N*`VH_GEN_W-1:0] sf_snp_owed_gen,
    input  wire [`VH_BI_N*`VH_CORE_W-1:0] sf_snp_owed_core,

    output wire [`VH_CORE_N-1:0] snp_wbpend_nz,

    // RAS event port
    output wire                     snp_ev_valid,
    output wire [     `VH_EV_W-1:0] snp_ev_class,
    output wire [     `VH_PA_W-1:0] snp_ev_addr,
    output wire [   `VH_NODE_W-1:0] snp_ev_node,
    output wire [`VH_EV_INFO_W-1:0] snp_ev_info,
    output wire [     `VH_EV_N-1:0] snp_ev_cnt,

    // Line of a fenced-owner record, read from the tracker or the back-invalidation entry
    output wire [ `VH_TRK_W-1:0] snp_owner_ev_trk,
    output wire [  `VH_BI_W-1:0] snp_owner_ev_bi,
    input  wire [`VH_LINE_W-1:0] trk_owner_ev_line,
    input  wire [`VH_LINE_W-1:0] sf_owner_ev_line,

    output wire snp_perf_sent
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam SLOT_N = VH_TRK_N + VH_BI_N;
  localparam SLOT_W = 7;
  localparam VEC_W = VH_CORE_N;

  // Job table outputs
  wire [VH_BI_N-1:0] bi_live;
  wire [SLOT_N-1:0] slot_sendable;
  wire [SLOT_N-1:0] slot_done;
  wire [VEC_W-1:0] send_vec;
  wire [VEC_W-1:0] rsp_wait;
  wire rsp_slot_match;
  wire [VEC_W-1:0] trk_report_unanswered;
  wire [VEC_W-1:0] trk_report_sent;
  wire [VH_CORE_W-1:0] trk_report_owner;
  wire trk_report_owner_valid;
  wire trk_report_owner_dirty;
  wire trk_report_fwd;
  wire trk_report_dhome;
  wire trk_report_pdirty;
  wire [VEC_W-1:0] bi_report_unanswered;
  wire [VEC_W-1:0] bi_report_late;
  wire [VEC_W-1:0] bi_report_sent;
  wire bi_report_dhome;
  wire bi_report_pdirty;
  wire trk_report_lost;
  wire bi_report_lost;
  wire [VH_CORE_W-1:0] trk_report_sf_owner;
  wire [VH_CORE_W-1:0] bi_report_sf_owner;
  wire [SLOT_N-1:0] slot_lost;
  wire [VEC_W-1:0] fence_cores = fence_nodes[VEC_W-1:0];

  assign snp_trk_unsent = slot_sendable[VH_TRK_N-1:0];

  // Job starts
  wire sf_job_take;

  wire [VH_BI_N-1:0] sf_job_onehot = {{(VH_BI_N - 1) {1'b0}}, 1'b1} << sf_snp_job_bi;
  wire [VH_BI_N-1:0] sf_abort_onehot = {{(VH_BI_N - 1) {1'b0}}, sf_snp_abort_valid} <<
      sf_snp_abort_bi;
  wire [VH_TRK_N-1:0] dir_job_onehot = {{(VH_TRK_N - 1) {1'b0}}, dir_p4_snp_valid} <<
      dir_p4_snp_htid[VH_TRK_W-1:0];
  wire [VH_TRK_N-1:0] trk_abort_onehot = {{(VH_TRK_N - 1) {1'b0}}, trk_snp_abort_valid} <<
      trk_snp_abort_trk;

  // A tracker job takes the payload RAM write port first, and the back-invalidation job waits
  assign snp_sf_job_ready = !bi_live[sf_snp_job_bi] && !dir_p4_snp_valid;
  assign sf_job_take = sf_snp_job_valid && snp_sf_job_ready;

  // Send side
  wire send_take;
  wire [SLOT_N-1:0] send_onehot;
  wire [VEC_W-1:0] send_bit;
  wire send_more;

  vh_snp_send u_send (
      .clk                 (clk),
      .rst_n               (rst_n),
      .strap_node_id       (strap_node_id),
      .dir_p4_snp_valid    (dir_p4_snp_valid),
      .dir_p4_snp_htid     (dir_p4_snp_htid),
      .dir_p4_snp_opc      (dir_p4_snp_opc),
      .dir_p4_snp_line     (dir_p4_snp_line),
      .dir_p4_snp_fwd_node (dir_p4_snp_fwd_node),
      .dir_p4_snp_fwd_txnid(dir_p4_snp_fwd_txnid),
      .sf_job_take         (sf_job_take),
      .sf_snp_job_bi       (sf_snp_job_bi),
      .sf_snp_job_gen      (sf_snp_job_gen),
      .sf_snp_job_line     (sf_snp_job_line),
      .slot_sendable       (slot_sendable),
      .send_vec            (send_vec),
      .fence_nodes         (fence_nodes),
      .send_take           (send_take),
      .send_onehot         (send_onehot),
      .send_bit            (send_bit),
      .send_more           (send_more),
      .snp_egr_valid       (snp_egr_valid),
      .snp_egr_flit        (snp_egr_flit),
      .egr_snp_ready       (egr_snp_ready),
      .snp_perf_sent       (snp_perf_sent)
  );

  // SnpResp collection
  wire rsp_ev_valid;
  wire [VH_EV_W-1:0] rsp_ev_class;
  wire [VH_PA_W-1:0] rsp_ev_addr;
  wire [VH_NODE_W-1:0] rsp_ev_node;
  wire [VH_EV_INFO_W-1:0] rsp_ev_info;
  wire [VH_EV_N-1:0] rsp_ev_cnt;
  wire rsp_take;
  wire rsp_late;
  wire [SLOT_W-1:0] rsp_slot;
  wire [VH_GEN_W-1:0] rsp_gen;
  wire [VEC_W-1:0] rsp_bit;
  wire [VH_CORE_W-1:0] rsp_core;
  wire rsp_keep;
  wire rsp_owner;
  wire rsp_owner_dirty;
  wire rsp_fwd;
  wire rsp_dhome;
  wire rsp_pdirty;

  vh_snp_rsp u_rsp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ing_rsp_valid          (ing_rsp_valid),
      .ing_rsp_flit           (ing_rsp_flit),
      .rsp_wait               (rsp_wait),
      .rsp_slot_match         (rsp_slot_match),
      .rsp_take               (rsp_take),
      .rsp_late               (rsp_late),
      .rsp_slot               (rsp_slot),
      .rsp_gen                (rsp_gen),
      .rsp_bit                (rsp_bit),
      .rsp_core               (rsp_core),
      .rsp_keep               (rsp_keep),
      .rsp_owner              (rsp_owner),
      .rsp_owner_dirty        (rsp_owner_dirty),
      .rsp_fwd                (rsp_fwd),
      .rsp_dhome              (rsp_dhome),
      .rsp_pdirty             (rsp_pdirty),
      .dir_p4_wbpend_dec_valid(dir_p4_wbpend_dec_valid),
      .dir_p4_wbpend_dec_node (dir_p4_wbpend_dec_node),
      .snp_wbpend_nz          (snp_wbpend_nz),
      .snp_sf_late_valid      (snp_sf_late_valid),
      .snp_sf_late_bi         (snp_sf_late_bi),
      .snp_sf_late_gen        (snp_sf_late_gen),
      .snp_sf_late_core       (snp_sf_late_core),
      .snp_sf_late_dhome      (snp_sf_late_dhome),
      .snp_sf_late_owed       (snp_sf_late_owed),
      .sf_snp_owed_open       (sf_snp_owed_open),
      .sf_snp_owed_gen        (sf_snp_owed_gen),
      .sf_snp_owed_core       (sf_snp_owed_core),
      .snp_ev_valid           (rsp_ev_valid),
      .snp_ev_class           (rsp_ev_class),
      .snp_ev_addr            (rsp_ev_addr),
      .snp_ev_node            (rsp_ev_node),
      .snp_ev_info            (rsp_ev_info),
      .snp_ev_cnt             (rsp_ev_cnt)
  );

  wire [SLOT_N-1:0] rsp_slot_onehot = {{(SLOT_N - 1) {1'b0}}, 1'b1} << rsp_slot;

  // Job reports
  wire [SLOT_N-1:0] slot_report;
  wire report_ev_valid;
  wire [VH_NODE_W-1:0] report_ev_node;
  wire [VH_EV_INFO_W-1:0] report_ev_info;

  vh_snp_report u_report (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_done               (slot_done),
      .slot_report             (slot_report),
      .trk_report_unanswered   (trk_report_unanswered),
      .trk_report_sent         (trk_report_sent),
      .trk_report_owner        (trk_report_owner),
      .trk_report_owner_valid  (trk_report_owner_valid),
      .trk_report_owner_dirty  (trk_report_owner_dirty),
      .trk_report_fwd          (trk_report_fwd),
      .trk_report_dhome        (trk_report_dhome),
      .trk_report_pdirty       (trk_report_pdirty),
      .bi_report_unanswered    (bi_report_unanswered),
      .bi_report_late          (bi_report_late),
      .bi_report_sent          (bi_report_sent),
      .bi_report_dhome         (bi_report_dhome),
      .bi_report_pdirty        (bi_report_pdirty),
      .trk_report_lost         (trk_report_lost),
      .bi_report_lost          (bi_report_lost),
      .slot_lost               (slot_lost),
      .trk_report_sf_owner     (trk_report_sf_owner),
      .bi_report_sf_owner      (bi_report_sf_owner),
      .snp_trk_done_valid      (snp_trk_done_valid),
      .snp_trk_done_trk        (snp_trk_done_trk),
      .snp_trk_done_keep_vec   (snp_trk_done_keep_vec),
      .snp_trk_done_owner_valid(snp_trk_done_owner_valid),
      .snp_trk_done_owner      (snp_trk_done_owner),
      .snp_trk_done_owner_dirty(snp_trk_done_owner_dirty),
      .snp_trk_done_fwd        (snp_trk_done_fwd),
      .snp_trk_done_dhome      (snp_trk_done_dhome),
      .snp_trk_done_pdirty     (snp_trk_done_pdirty),
      .snp_trk_done_unanswered (snp_trk_done_unanswered),
      .snp_trk_done_lost       (snp_trk_done_lost),
      .snp_sf_done_valid       (snp_sf_done_valid),
      .snp_sf_done_bi          (snp_sf_done_bi),
      .snp_sf_done_dhome       (snp_sf_done_dhome),
      .snp_sf_done_pdirty      (snp_sf_done_pdirty),
      .snp_sf_done_unanswered  (snp_sf_done_unanswered),
      .snp_sf_done_owed        (snp_sf_done_owed),
      .report_ev_valid         (report_ev_valid),
      .report_ev_node          (report_ev_node),
      .report_ev_info          (report_ev_info)
  );

  // Fenced-owner line. The record carries the job's tracker or entry in its info, and both
  // still hold the line while the record is on offer.
  wire owner_ev_bi = report_ev_info[8];
  wire [VH_LINE_W-1:0] owner_ev_line = owner_ev_bi ? sf_owner_ev_line : trk_owner_ev_line;
  assign snp_owner_ev_trk = report_ev_info[VH_TRK_W-1:0];
  assign snp_owner_ev_bi = report_ev_info[VH_BI_W-1:0];

  // Events. Both sources are counted, and a stray takes the log offer first.
  assign snp_ev_valid = rsp_ev_valid || report_ev_valid;
  assign snp_ev_class = rsp_ev_valid ? rsp_ev_class : VH_EV_FENCED_OWNER;
  assign snp_ev_addr = rsp_ev_valid ? rsp_ev_addr : {owner_ev_line, {VH_LINE_LSB{1'b0}}};
  assign snp_ev_node = rsp_ev_valid ? rsp_ev_node : report_ev_node;
  assign snp_ev_info = rsp_ev_valid ? rsp_ev_info : report_ev_info;
  assign snp_ev_cnt = rsp_ev_cnt |
      ({{(VH_EV_N - 1) {1'b0}}, report_ev_valid} << VH_EV_FENCED_OWNER);

  // Job table banks. We split the tracker slots in two only to keep each bank small enough
  // for a layout of its own, and every pick still runs over all 72 slots.
  localparam HALF_N = VH_TRK_N / 2;

  /* verilator lint_off PINCONNECTEMPTY */

  wire [VEC_W-1:0] send_vec_low;
  wire [VEC_W-1:0] send_vec_high;
  wire [VEC_W-1:0] send_vec_bi;
  wire [VEC_W-1:0] rsp_wait_low;
  wire [VEC_W-1:0] rsp_wait_high;
  wire [VEC_W-1:0] rsp_wait_bi;
  wire rsp_slot_match_low;
  wire rsp_slot_match_high;
  wire rsp_slot_match_bi;
  wire [VEC_W-1:0] report_unanswered_low;
  wire [VEC_W-1:0] snp_owed_low;
  wire [VEC_W-1:0] snp_owed_high;
  wire [VEC_W-1:0] snp_owed_bi;
  wire [VEC_W-1:0] report_unanswered_high;
  wire [VEC_W-1:0] report_sent_low;
  wire [VEC_W-1:0] report_sent_high;
  wire [VH_CORE_W-1:0] report_owner_low;
  wire [VH_CORE_W-1:0] report_owner_high;
  wire [1:0] report_owner_valid;
  wire [1:0] report_owner_dirty;
  wire [1:0] report_fwd;
  wire [1:0] report_dhome;
  wire [1:0] report_pdirty;
  wire [1:0] report_lost;
  wire [VH_CORE_W-1:0] report_sf_owner_low;
  wire [VH_CORE_W-1:0] report_sf_owner_high;
  wire [SLOT_N-1:0] job_start = {sf_job_onehot & {VH_BI_N{sf_job_take}}, dir_job_onehot};
  wire [SLOT_N-1:0] job_abort = {sf_abort_onehot, trk_abort_onehot};
  wire [VH_GEN_W-1:0] dir_job_gen = dir_p4_snp_htid[VH_HTID_GEN_LSB+:VH_GEN_W];

  vh_snp_jobs #(
      .N        (HALF_N),
      .HOLD_OWED(1)
  ) u_jobs_low (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_start              (job_start[0+:HALF_N]),
      .job_vec                (dir_p4_snp_vec),
      .job_gen                (dir_job_gen),
      .job_abort              (job_abort[0+:HALF_N]),
      .job_owner_valid        (dir_p4_snp_owner_valid),
      .job_owner              (dir_p4_snp_owner),
      .jobs_fence             (fence_cores),
      .send_onehot            (send_onehot[0+:HALF_N]),
      .send_take              (send_take),
      .send_bit               (send_bit),
      .send_more              (send_more),
      .jobs_sendable          (slot_sendable[0+:HALF_N]),
      .jobs_send_vec          (send_vec_low),
      .rsp_select             (rsp_slot_onehot[0+:HALF_N]),
      .rsp_gen                (rsp_gen),
      .rsp_take               (rsp_take),
      .rsp_late               (rsp_late),
      .rsp_bit                (rsp_bit),
      .rsp_core               (rsp_core),
      .rsp_keep               (rsp_keep),
      .rsp_owner              (rsp_owner),
      .rsp_owner_dirty        (rsp_owner_dirty),
      .rsp_fwd                (rsp_fwd),
      .rsp_dhome              (rsp_dhome),
      .rsp_pdirty             (rsp_pdirty),
      .jobs_rsp_wait          (rsp_wait_low),
      .jobs_rsp_match         (rsp_slot_match_low),
      .report_select          (slot_report[0+:HALF_N]),
      .jobs_live              (),
      .jobs_owed              (snp_trk_owed[0+:HALF_N]),
      .jobs_done              (slot_done[0+:HALF_N]),
      .jobs_lost              (slot_lost[0+:HALF_N]),
      .jobs_report_unanswered (report_unanswered_low),
      .jobs_report_late       (),
      .jobs_report_sent       (report_sent_low),
      .jobs_report_owner      (report_owner_low),
      .jobs_report_owner_valid(report_owner_valid[0]),
      .jobs_report_owner_dirty(report_owner_dirty[0]),
      .jobs_report_fwd        (report_fwd[0]),
      .jobs_report_dhome      (report_dhome[0]),
      .jobs_report_pdirty     (report_pdirty[0]),
      .jobs_report_lost       (report_lost[0]),
      .jobs_report_sf_owner   (report_sf_owner_low),
      .jobs_owed_cores        (snp_owed_low)
  );

  vh_snp_jobs #(
      .N        (HALF_N),
      .HOLD_OWED(1)
  ) u_jobs_high (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_start              (job_start[HALF_N+:HALF_N]),
      .job_vec                (dir_p4_snp_vec),
      .job_gen                (dir_job_gen),
      .job_abort              (job_abort[HALF_N+:HALF_N]),
      .job_owner_valid        (dir_p4_snp_owner_valid),
      .job_owner              (dir_p4_snp_owner),
      .jobs_fence             (fence_cores),
      .send_onehot            (send_onehot[HALF_N+:HALF_N]),
      .send_take              (send_take),
      .send_bit               (send_bit),
      .send_more              (send_more),
      .jobs_sendable          (slot_sendable[HALF_N+:HALF_N]),
      .jobs_send_vec          (send_vec_high),
      .rsp_select             (rsp_slot_onehot[HALF_N+:HALF_N]),
      .rsp_gen                (rsp_gen),
      .rsp_take               (rsp_take),
      .rsp_late               (rsp_late),
      .rsp_bit                (rsp_bit),
      .rsp_core               (rsp_core),
      .rsp_keep               (rsp_keep),
      .rsp_owner              (rsp_owner),
      .rsp_owner_dirty        (rsp_owner_dirty),
      .rsp_fwd                (rsp_fwd),
      .rsp_dhome              (rsp_dhome),
      .rsp_pdirty             (rsp_pdirty),
      .jobs_rsp_wait          (rsp_wait_high),
      .jobs_rsp_match         (rsp_slot_match_high),
      .report_select          (slot_report[HALF_N+:HALF_N]),
      .jobs_live              (),
      .jobs_owed              (snp_trk_owed[HALF_N+:HALF_N]),
      .jobs_done              (slot_done[HALF_N+:HALF_N]),
      .jobs_lost              (slot_lost[HALF_N+:HALF_N]),
      .jobs_report_unanswered (report_unanswered_high),
      .jobs_report_late       (),
      .jobs_report_sent       (report_sent_high),
      .jobs_report_owner      (report_owner_high),
      .jobs_report_owner_valid(report_owner_valid[1]),
      .jobs_report_owner_dirty(report_owner_dirty[1]),
      .jobs_report_fwd        (report_fwd[1]),
      .jobs_report_dhome      (report_dhome[1]),
      .jobs_report_pdirty     (report_pdirty[1]),
      .jobs_report_lost       (report_lost[1]),
      .jobs_report_sf_owner   (report_sf_owner_high),
      .jobs_owed_cores        (snp_owed_high)
  );

  // Back-invalidation jobs never report an owner, so the bank keeps no owner fields. A core
  // heard late before the report still goes back into the SF, so the bank keeps it.
  vh_snp_jobs #(
      .N           (VH_BI_N),
      .OWNER_FIELDS(0),
      .LATE_CORES  (1)
  ) u_jobs_bi (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .job_start              (job_start[VH_TRK_N+:VH_BI_N]),
      .job_vec                (sf_snp_job_vec),
      .job_gen                (sf_snp_job_gen),
      .job_abort              (job_abort[VH_TRK_N+:VH_BI_N]),
      .job_owner_valid        (sf_snp_job_owner_valid),
      .job_owner              (sf_snp_job_owner),
      .jobs_fence             (fence_cores),
      .send_onehot            (send_onehot[VH_TRK_N+:VH_BI_N]),
      .send_take              (send_take),
      .send_bit               (send_bit),
      .send_more              (send_more),
      .jobs_sendable          (slot_sendable[VH_TRK_N+:VH_BI_N]),
      .jobs_send_vec          (send_vec_bi),
      .rsp_select             (rsp_slot_onehot[VH_TRK_N+:VH_BI_N]),
      .rsp_gen                (rsp_gen),
      .rsp_take               (rsp_take),
      .rsp_late               (rsp_late),
      .rsp_bit                (rsp_bit),
      .rsp_core               (rsp_core),
      .rsp_keep               (rsp_keep),
      .rsp_owner              (rsp_owner),
      .rsp_owner_dirty        (rsp_owner_dirty),
      .rsp_fwd                (rsp_fwd),
      .rsp_dhome              (rsp_dhome),
      .rsp_pdirty             (rsp_pdirty),
      .jobs_rsp_wait          (rsp_wait_bi),
      .jobs_rsp_match         (rsp_slot_match_bi),
      .report_select          (slot_report[VH_TRK_N+:VH_BI_N]),
      .jobs_live              (bi_live),
      .jobs_owed              (),
      .jobs_done              (slot_done[VH_TRK_N+:VH_BI_N]),
      .jobs_lost              (slot_lost[VH_TRK_N+:VH_BI_N]),
      .jobs_report_unanswered (bi_report_unanswered),
      .jobs_report_late       (bi_report_late),
      .jobs_report_sent       (bi_report_sent),
      .jobs_report_owner      (),
      .jobs_report_owner_valid(),
      .jobs_report_owner_dirty(),
      .jobs_report_fwd        (),
      .jobs_report_dhome      (bi_report_dhome),
      .jobs_report_pdirty     (bi_report_pdirty),
      .jobs_report_lost       (bi_report_lost),
      .jobs_report_sf_owner   (bi_report_sf_owner),
      .jobs_owed_cores        (snp_owed_bi)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign send_vec = send_vec_low | send_vec_high | send_vec_bi;
  assign snp_fence_owed = snp_owed_low | snp_owed_high | snp_owed_bi;

  // I/O agents are never snooped
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fence_io = |fence_nodes[VH_RQ_N-1:VH_CORE_N];
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_wait = rsp_wait_low | rsp_wait_high | rsp_wait_bi;
  assign rsp_slot_match = rsp_slot_match_low || rsp_slot_match_high || rsp_slot_match_bi;
  assign trk_report_unanswered = report_unanswered_low | report_unanswered_high;
  assign trk_report_sent = report_sent_low | report_sent_high;
  assign trk_report_owner = report_owner_low | report_owner_high;
  assign trk_report_owner_valid = |report_owner_valid;
  assign trk_report_owner_dirty = |report_owner_dirty;
  assign trk_report_fwd = |report_fwd;
  assign trk_report_dhome = |report_dhome;
  assign trk_report_pdirty = |report_pdirty;
  assign trk_report_lost = |report_lost;
  assign trk_report_sf_owner = report_sf_owner_low | report_sf_owner_high;

endmodule
