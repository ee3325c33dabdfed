// Snoop job table for one bank of slots. Each slot holds two bits per core (unanswered, and
// sent or kept listed once answered), its generation and what the answers said about the
// owner and the data. We read the slot picked to send, the slot a SnpResp names and the slot
// picked for its report as AND-OR muxes, and the snoop engine ORs the banks together. A fenced
// core is answered here for every running job: as I without data, or as a silent owner whose
// data is lost when the SF named it owner. An aborted job still sends its unsent snoops and
// is done once the last one has been picked.
`include "vh_widths.vh"

module vh_snp_jobs #(
    parameter N = 32,
    // A slot whose job timed out stays owed until its silent cores answer
    parameter HOLD_OWED = 0,
    // Owner and forward fields; without them the owner reads are tied to 0
    parameter OWNER_FIELDS = 1,
    // Keep the cores heard late before the report, for the report
    parameter LATE_CORES = 0
) (
    input wire clk,
    input wire rst_n,

    // Job starts and aborts
    input wire [         N-1:0] job_start,
    input wire [`VH_CORE_N-1:0] job_vec,
    input wire [ `VH_GEN_W-1:0] job_gen,
    input wire [         N-1:0] job_abort,
    // SF owner of the line when the job was built
    input wire                  job_owner_valid,
    input wire [`VH_CORE_W-1:0] job_owner,
    input wire [`VH_CORE_N-1:0] jobs_fence,

    // Send pick
    input  wire [         N-1:0] send_onehot,
    input  wire                  send_take,
    input  wire [`VH_CORE_N-1:0] send_bit,
    input  wire                  send_more,
    output wire [         N-1:0] jobs_sendable,
    output reg  [`VH_CORE_N-1:0] jobs_send_vec,

    // SnpResp
    input  wire [         N-1:0] rsp_select,
    input  wire [ `VH_GEN_W-1:0] rsp_gen,
    input  wire                  rsp_take,
    input  wire                  rsp_late,
    input  wire [`VH_CORE_N-1:0] rsp_bit,
    input  wire [`VH_CORE_W-1:0] rsp_core,
    input  wire                  rsp_keep,
    input  wire                  rsp_owner,
    input  wire                  rsp_owner_dirty,
    input  wire                  rsp_fwd,
    input  wire                  rsp_dhome,
    input  wire                  rsp_pdirty,
    output reg  [`VH_CORE_N-1:0] jobs_rsp_wait,
    output reg                   jobs_rsp_match,

    // Report
    input  wire [         N-1:0] report_select,
    output wire [         N-1:0] jobs_live,
    output wire [         N-1:0] jobs_owed,
    output wire [         N-1:0] jobs_done,
    output wire [         N-1:0] jobs_lost,
    output reg  [`VH_CORE_N-1:0] jobs_report_unanswered,
    // Cores heard late before the report
    output reg  [`VH_CORE_N-1:0] jobs_report_late,
    output reg  [`VH_CORE_N-1:0] jobs_report_sent,
    output reg  [`VH_CORE_W-1:0] jobs_report_owner,
    output wire                  jobs_report_owner_valid,
    output wire                  jobs_report_owner_dirty,
    output wire                  jobs_report_fwd,
    output wire                  jobs_report_dhome,
    output wire                  jobs_report_pdirty,
    output wire                  jobs_report_lost,
    output reg  [`VH_CORE_W-1:0] jobs_report_sf_owner,

    // Cores that owe a late SnpResp; fenced cores owe nothing
    output reg [`VH_CORE_N-1:0] jobs_owed_cores
);

  `include "vh_params.vh"

  localparam VEC_W = VH_CORE_N;

  // Slot state, flattened by slot
  reg [N-1:0] slot_live;
  reg [N-1:0] slot_aborted;
  // Reported after a timeout with cores that were sent a snoop and never answered. The
  // unanswered and sent bits keep those cores until their late SnpResps come.
  reg [N-1:0] slot_owed;
  // Some core still to be sent, kept beside the vectors so the pick needs no wide OR per slot
  reg [N-1:0] slot_to_send;
  reg [N*VH_GEN_W-1:0] slot_gen;
  // A core is to be sent when unanswered and not sent, awaited when unanswered and sent,
  // and kept listed when answered with the sent bit left set
  reg [N*VEC_W-1:0] slot_unanswered;
  reg [N*VEC_W-1:0] slot_sent;
  wire [N-1:0] slot_owner_valid;
  wire [N*VH_CORE_W-1:0] slot_owner;
  wire [N-1:0] slot_owner_dirty;
  wire [N-1:0] slot_fwd;
  reg [N-1:0] slot_dhome;
  reg [N-1:0] slot_pdirty;
  // Fenced SF owner, answered for by the table
  reg [N-1:0] slot_lost;
  // Cores heard late, for the report
  wire [N*VEC_W-1:0] slot_late;
  reg [N-1:0] slot_sf_owner_valid;
  reg [N*VH_CORE_W-1:0] slot_sf_owner;

  assign jobs_live = slot_live;
  assign jobs_owed = slot_owed;
  assign jobs_report_owner_valid = |(slot_owner_valid & report_select);
  assign jobs_report_owner_dirty = |(slot_owner_dirty & report_select);
  assign jobs_report_fwd = |(slot_fwd & report_select);
  assign jobs_report_dhome = |(slot_dhome & report_select);
  assign jobs_report_pdirty = |(slot_pdirty & report_select);
  assign jobs_report_lost = |(slot_lost & report_select);
  assign jobs_lost = slot_lost;

  // Slot reads
  integer k;
  always @* begin
    jobs_send_vec = {VEC_W{1'b0}};
    jobs_rsp_wait = {VEC_W{1'b0}};
    jobs_rsp_match = 1'b0;
    jobs_report_unanswered = {VEC_W{1'b0}};
    jobs_report_late = {VEC_W{1'b0}};
    jobs_report_sent = {VEC_W{1'b0}};
    jobs_report_owner = {VH_CORE_W{1'b0}};
    jobs_report_sf_owner = {VH_CORE_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      jobs_send_vec = jobs_send_vec | (slot_unanswered[k*VEC_W+:VEC_W] &
          ~slot_sent[k*VEC_W+:VEC_W] & {VEC_W{send_onehot[k]}});
      jobs_rsp_wait = jobs_rsp_wait | (slot_unanswered[k*VEC_W+:VEC_W] &
          slot_sent[k*VEC_W+:VEC_W] & {VEC_W{rsp_select[k]}});
      jobs_rsp_match = jobs_rsp_match | (rsp_select[k] && slot_live[k] && !slot_aborted[k] &&
          !job_abort[k] && slot_gen[k*VH_GEN_W+:VH_GEN_W] == rsp_gen);
      jobs_report_unanswered = jobs_report_unanswered |
          (slot_unanswered[k*VEC_W+:VEC_W] & {VEC_W{report_select[k]}});
      jobs_report_late = jobs_report_late | (slot_late[k*VEC_W+:VEC_W] & {VEC_W{report_select[k]}});
      jobs_report_sent = jobs_report_sent | (slot_sent[k*VEC_W+:VEC_W] & {VEC_W{report_select[k]}});
      jobs_report_owner = jobs_report_owner |
          (slot_owner[k*VH_CORE_W+:VH_CORE_W] & {VH_CORE_W{report_select[k]}});
      jobs_report_sf_owner = jobs_report_sf_owner |
          (slot_sf_owner[k*VH_CORE_W+:VH_CORE_W] & {VH_CORE_W{report_select[k]}});
    end
  end

  // Fenced cores of a new job are answered at the start
  wire [VEC_W-1:0] job_owner_bit = job_owner_valid ?
      ({{(VEC_W - 1) {1'b0}}, 1'b1} << job_owner) : {VEC_W{1'b0}};
  wire [VEC_W-1:0] job_fenced = job_vec & jobs_fence;
  wire job_any = |(job_vec & ~jobs_fence);

  // Cores that owe a late SnpResp, from the abort of their job on. An aborted job reports
  // only after its last snoop has gone, so we count it before the report as well.
  integer m;
  always @* begin
    jobs_owed_cores = {VEC_W{1'b0}};
    for (m = 0; m < N; m = m + 1)
    jobs_owed_cores = jobs_owed_cores | (slot_unanswered[m*VEC_W+:VEC_W] &
        slot_sent[m*VEC_W+:VEC_W] & {VEC_W{slot_owed[m] || (slot_live[m] && slot_aborted[m])}});
    jobs_owed_cores = jobs_owed_cores & ~jobs_fence;
  end

  // Per-slot state
  genvar s;
  generate
    for (s = 0; s < N; s = s + 1) begin : g_slot
      wire picked = send_take && send_onehot[s];
      wire answered = rsp_take && rsp_select[s];
      wire [VEC_W-1:0] unanswered_q = slot_unanswered[s*VEC_W+:VEC_W];
      wire [VEC_W-1:0] sent_q = slot_sent[s*VEC_W+:VEC_W];
      wire [VEC_W-1:0] sent_set = picked ? send_bit : {VEC_W{1'b0}};
      wire [VEC_W-1:0] answer_bit = answered ? rsp_bit : {VEC_W{1'b0}};
      // An aborted job still hears its cores until it reports, and an owed slot after that.
      // A core heard then owes nothing and stays listed, and it is never snooped again for
      // the job, so it leaves the unanswered vector but keeps its sent bit. A SnpResp that comes
      // with the abort is already late, because the timeout was decided a cycle earlier
      // without it.
      wire heard = rsp_late && rsp_select[s] && ((slot_live[s] && (slot_aborted[s] ||
          job_abort[s])) || slot_owed[s]) && slot_gen[s*VH_GEN_W+:VH_GEN_W] == rsp_gen;
      wire [VEC_W-1:0] heard_bit = heard ? (rsp_bit & unanswered_q & sent_q) : {VEC_W{1'b0}};
      wire [VEC_W-1:0] sent_clr = rsp_keep ? {VEC_W{1'b0}} : answer_bit;
      wire owes = |(unanswered_q & sent_q & ~jobs_fence);

      // Fenced cores still awaited. The owner keeps its sent bit, so it stays listed like a
      // silent snoopee, and the others leave as if they had answered I.
      wire [VEC_W-1:0] owner_bit = slot_sf_owner_valid[s] ?
          ({{(VEC_W - 1) {1'b0}}, 1'b1} << slot_sf_owner[s*VH_CORE_W+:VH_CORE_W]) :
          {VEC_W{1'b0}};
      wire [VEC_W-1:0] fenced = (slot_live[s] && !slot_aborted[s]) ? (unanswered_q & jobs_fence) :
          {VEC_W{1'b0}};
      // An aborted job is left as it is, but its unsent snoops to a fenced core are marked
      // sent without going out, so the core counts as silent and owes nothing
      wire [VEC_W-1:0] fenced_unsent = (slot_live[s] && slot_aborted[s]) ?
          (unanswered_q & ~sent_q & jobs_fence) : {VEC_W{1'b0}};
      wire fence_hit = |{fenced, fenced_unsent};
      wire [VEC_W-1:0] sent_next = ((sent_q | sent_set) & ~sent_clr & ~(fenced & ~owner_bit)) |
          (fenced & owner_bit) | fenced_unsent;
      wire [VEC_W-1:0] unanswered_next = unanswered_q & ~answer_bit & ~fenced & ~heard_bit;

      assign jobs_sendable[s] = slot_live[s] && slot_to_send[s];
      assign jobs_done[s] = slot_live[s] && (slot_aborted[s] ? !slot_to_send[s] : ~|unanswered_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_live[s] <= 1'b0;
          slot_aborted[s] <= 1'b0;
          slot_owed[s] <= 1'b0;
          slot_unanswered[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          slot_sent[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          slot_to_send[s] <= 1'b0;
        end else if (job_start[s]) begin
          slot_live[s] <= 1'b1;
          slot_aborted[s] <= 1'b0;
          slot_owed[s] <= 1'b0;
          slot_unanswered[s*VEC_W+:VEC_W] <= job_vec & ~jobs_fence;
          slot_sent[s*VEC_W+:VEC_W] <= job_fenced & job_owner_bit;
          slot_to_send[s] <= job_any;
        end else begin
          if (report_select[s]) slot_live[s] <= 1'b0;

          // Owed from the report until the last silent core is heard
          if (report_select[s]) slot_owed[s] <= HOLD_OWED != 0 && owes;
          else if (!owes) slot_owed[s] <= 1'b0;
          if (job_abort[s] && slot_live[s]) slot_aborted[s] <= 1'b1;
          // A fenced core may be the last one left to send, so the flag is worked out again
          if (fence_hit) slot_to_send[s] <= |(unanswered_next & ~sent_next);
          else if (picked) slot_to_send[s] <= send_more;
          slot_unanswered[s*VEC_W+:VEC_W] <= unanswered_next;
          slot_sent[s*VEC_W+:VEC_W] <= sent_next;
        end
      end

      always @(posedge clk) begin
        if (job_start[s]) begin
          slot_gen[s*VH_GEN_W+:VH_GEN_W] <= job_gen;
          slot_dhome[s] <= 1'b0;
          slot_pdirty[s] <= 1'b0;
        end else if (answered) begin
          if (rsp_dhome) slot_dhome[s] <= 1'b1;
          if (rsp_pdirty) slot_pdirty[s] <= 1'b1;
        end
      end

      // Fenced owner
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_lost[s] <= 1'b0;
          slot_sf_owner_valid[s] <= 1'b0;
          slot_sf_owner[s*VH_CORE_W+:VH_CORE_W] <= {VH_CORE_W{1'b0}};
        end else if (job_start[s]) begin
          slot_lost[s] <= |(job_fenced & job_owner_bit);
          slot_sf_owner_valid[s] <= job_owner_valid;
          slot_sf_owner[s*VH_CORE_W+:VH_CORE_W] <= job_owner;
        end else if (|(fenced & owner_bit)) begin
          slot_lost[s] <= 1'b1;
        end
      end
    end

    // Cores heard late
    if (LATE_CORES != 0) begin : g_late
      reg [N*VEC_W-1:0] late_q;

      for (s = 0; s < N; s = s + 1) begin : g_slot
        wire heard = rsp_late && rsp_select[s] && slot_live[s] &&
            (slot_aborted[s] || job_abort[s]) && slot_gen[s*VH_GEN_W+:VH_GEN_W] == rsp_gen;
        wire [VEC_W-1:0] heard_bit = heard ?
            (rsp_bit & slot_unanswered[s*VEC_W+:VEC_W] & slot_sent[s*VEC_W+:VEC_W]) :
            {VEC_W{1'b0}};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) late_q[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          else if (job_start[s]) late_q[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          else late_q[s*VEC_W+:VEC_W] <= late_q[s*VEC_W+:VEC_W] | heard_bit;
        end
      end

      assign slot_late = late_q;
    end else begin : g_no_late
      assign slot_late = {(N * VEC_W) {1'b0}};
    end

    // Owner and forward fields
    if (OWNER_FIELDS != 0) begin : g_owner
      reg [N-1:0] owner_valid_q;
      reg [N*VH_CORE_W-1:0] owner_q;
      reg [N-1:0] owner_dirty_q;
      reg [N-1:0] fwd_q;

      for (s = 0; s < N; s = s + 1) begin : g_slot
        wire answered = rsp_take && rsp_select[s];

        always @(posedge clk) begin
          if (job_start[s]) begin
            owner_valid_q[s] <= 1'b0;
            owner_dirty_q[s] <= 1'b0;
            fwd_q[s] <= 1'b0;
          end else if (answered) begin
            if (rsp_owner) begin
              owner_valid_q[s] <= 1'b1;
              owner_q[s*VH_CORE_W+:VH_CORE_W] <= rsp_core;
              owner_dirty_q[s] <= rsp_owner_dirty;
            end
            if (rsp_fwd) fwd_q[s] <= 1'b1;
          end
        end
      end

      assign slot_owner_valid = owner_valid_q;
      assign slot_owner = owner_q;
      assign slot_owner_dirty = owner_dirty_q;
      assign slot_fwd = fwd_q;
    end else begin : g_no_owner
      assign slot_owner_valid = {N{1'b0}};
      assign slot_owner = {(N * VH_CORE_W) {1'b0}};
      assign slot_owner_dirty = {N{1'b0}};
      assign slot_fwd = {N{1'b0}};

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ok = &{1'b0, rsp_core, rsp_owner, rsp_owner_dirty, rsp_fwd, 1'b0};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
