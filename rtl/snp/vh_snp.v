// Snoop engine. Every tracker and every back-invalidation entry owns one job slot, which
// holds two bits per core: unanswered, and sent (or, once answered, kept listed). We send
// one snoop per cycle, rotating over the slots that have one to send, fold each SnpResp
// into its slot, and report a job when nothing is unanswered or when its owner aborts it.
// The payload of every job, with its generation, lives in one RAM that is read when a snoop
// is picked.
`include "vh_widths.vh"

module vh_snp (
    input wire clk,
    input wire rst_n,

    input wire [`VH_NODE_W-1:0] strap_node_id,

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

    // Back-invalidation jobs
    input  wire                  sf_snp_job_valid,
    input  wire [  `VH_BI_W-1:0] sf_snp_job_bi,
    input  wire [ `VH_GEN_W-1:0] sf_snp_job_gen,
    input  wire [`VH_LINE_W-1:0] sf_snp_job_line,
    input  wire [`VH_CORE_N-1:0] sf_snp_job_vec,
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
    output reg                  snp_trk_done_valid,
    output reg [ `VH_TRK_W-1:0] snp_trk_done_trk,
    output reg [`VH_CORE_N-1:0] snp_trk_done_keep_vec,
    output reg                  snp_trk_done_owner_valid,
    output reg [`VH_CORE_W-1:0] snp_trk_done_owner,
    output reg                  snp_trk_done_owner_dirty,
    output reg                  snp_trk_done_fwd,
    output reg                  snp_trk_done_dhome,
    output reg                  snp_trk_done_pdirty,
    output reg [`VH_CORE_N-1:0] snp_trk_done_unanswered,

    // Back-invalidation completion
    output reg                  snp_sf_done_valid,
    output reg [  `VH_BI_W-1:0] snp_sf_done_bi,
    output reg                  snp_sf_done_dhome,
    output reg                  snp_sf_done_pdirty,
    output reg [`VH_CORE_N-1:0] snp_sf_done_unanswered,
    output reg [`VH_CORE_N-1:0] snp_sf_done_owed,

    // SnpResp naming a back-invalidation entry that no running job took
    output reg                  snp_sf_late_valid,
    output reg [  `VH_BI_W-1:0] snp_sf_late_bi,
    output reg [ `VH_GEN_W-1:0] snp_sf_late_gen,
    output reg [`VH_CORE_W-1:0] snp_sf_late_core,

    output wire [`VH_CORE_N-1:0] snp_wbpend_nz,

    // RAS event port
    output reg                      snp_ev_valid,
    output reg  [     `VH_EV_W-1:0] snp_ev_class,
    output wire [     `VH_PA_W-1:0] snp_ev_addr,
    output reg  [   `VH_NODE_W-1:0] snp_ev_node,
    output reg  [`VH_EV_INFO_W-1:0] snp_ev_info,
    output reg  [     `VH_EV_N-1:0] snp_ev_cnt,

    output reg snp_perf_sent
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam SLOT_N = VH_TRK_N + VH_BI_N;
  localparam SLOT_W = 7;
  localparam [SLOT_W-1:0] BI_BASE = VH_TRK_N[SLOT_W-1:0];
  localparam VEC_W = VH_CORE_N;
  localparam PAYLOAD_W = VH_SNP_OPC_W + VH_LINE_W + VH_NODE_W + VH_TXN_W + VH_GEN_W;
  localparam WBPEND_W = 4;
  localparam [WBPEND_W-1:0] WBPEND_MAX = {WBPEND_W{1'b1}};
  localparam [SLOT_N-1:0] TRK_SLOTS = {{VH_BI_N{1'b0}}, {VH_TRK_N{1'b1}}};

  // Slot state, flattened by slot
  reg [SLOT_N-1:0] slot_live;
  reg [SLOT_N-1:0] slot_aborted;
  // Some core still to be sent, kept beside the vectors so the pick needs no wide OR per slot
  reg [SLOT_N-1:0] slot_to_send;
  reg [SLOT_N*VH_GEN_W-1:0] slot_gen;
  // A core is to be sent when unanswered and not sent, awaited when unanswered and sent,
  // and kept listed when answered with the sent bit left set
  reg [SLOT_N*VEC_W-1:0] slot_unanswered;
  reg [SLOT_N*VEC_W-1:0] slot_sent;
  reg [SLOT_N-1:0] slot_owner_valid;
  reg [SLOT_N*VH_CORE_W-1:0] slot_owner;
  reg [SLOT_N-1:0] slot_owner_dirty;
  reg [SLOT_N-1:0] slot_fwd;
  reg [SLOT_N-1:0] slot_dhome;
  reg [SLOT_N-1:0] slot_pdirty;

  // Selected slot fields
  reg [VEC_W-1:0] rsp_wait;
  reg rsp_slot_match;
  reg [VEC_W-1:0] trk_report_unanswered;
  reg [VEC_W-1:0] trk_report_sent;
  reg [VH_CORE_W-1:0] trk_report_owner;
  reg [VEC_W-1:0] bi_report_unanswered;
  reg [VEC_W-1:0] bi_report_sent;

  wire [SLOT_N-1:0] slot_sendable;
  wire [SLOT_N-1:0] slot_done;

  // Job starts
  wire sf_job_take;

  wire [VH_BI_N-1:0] bi_live = slot_live[SLOT_N-1:VH_TRK_N];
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

  // Job payload, read when a snoop of the job is picked
  wire [PAYLOAD_W-1:0] payload_rdata;

  // Send pick
  wire                 s1_ready;
  wire                 send_take;
  wire [   SLOT_N-1:0] send_onehot;
  wire [   SLOT_W-1:0] send_slot;
  wire                 send_any;
  reg  [    VEC_W-1:0] send_vec;
  wire [    VEC_W-1:0] send_bit;
  wire [VH_CORE_W-1:0] send_target;

  reg                  s1_valid;
  reg  [   SLOT_W-1:0] s1_slot;
  reg  [VH_CORE_W-1:0] s1_target;

  vh_rr_arb #(
      .N (SLOT_N),
      .IW(SLOT_W)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (slot_sendable),
      .arb_take   (send_take),
      .arb_gnt    (send_onehot),
      .arb_gnt_idx(send_slot),
      .arb_any    (send_any)
  );

  assign s1_ready  = !s1_valid || egr_snp_ready;
  assign send_take = send_any && s1_ready;

  // The arbiter only offers slots with a snoop to send, so the vector is never empty
  /* verilator lint_off PINCONNECTEMPTY */
  vh_ffs #(
      .N (VEC_W),
      .IW(VH_CORE_W)
  ) u_send_ffs (
      .ffs_in    (send_vec),
      .ffs_onehot(send_bit),
      .ffs_idx   (send_target),
      .ffs_any   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [SLOT_W-1:0] payload_waddr = dir_p4_snp_valid ? {1'b0, dir_p4_snp_htid[VH_TRK_W-1:0]} :
      BI_BASE + {{(SLOT_W - VH_BI_W) {1'b0}}, sf_snp_job_bi};
  wire [PAYLOAD_W-1:0] payload_wdata = dir_p4_snp_valid ? {
    dir_p4_snp_opc,
    dir_p4_snp_line,
    dir_p4_snp_fwd_node,
    dir_p4_snp_fwd_txnid,
    dir_p4_snp_htid[VH_HTID_GEN_LSB+:VH_GEN_W]
  } : {
    VH_SNP_CLEAN_INVALID, sf_snp_job_line, {(VH_NODE_W + VH_TXN_W) {1'b0}}, sf_snp_job_gen
  };

  vh_ram_1r1w #(
      .DEPTH(SLOT_N),
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk      (clk),
      .ram_re   (send_take),
      .ram_raddr(send_slot),
      .ram_rdata(payload_rdata),
      .ram_we   (dir_p4_snp_valid || sf_job_take),
      .ram_waddr(payload_waddr),
      .ram_wdata(payload_wdata)
  );

  // Egress stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (s1_ready) s1_valid <= send_take;
  end

  always @(posedge clk) begin
    if (send_take) begin
      s1_slot   <= send_slot;
      s1_target <= send_target;
    end
  end

  wire                    s1_bi = s1_slot[SLOT_W-1];
  wire [VH_SNP_OPC_W-1:0] s1_opc;
  wire [   VH_LINE_W-1:0] s1_line;
  wire [   VH_NODE_W-1:0] s1_fwd_node;
  wire [    VH_TXN_W-1:0] s1_fwd_txnid;
  wire [    VH_GEN_W-1:0] s1_gen;
  wire [   VH_HTID_W-1:0] s1_htid;

  assign s1_opc = payload_rdata[PAYLOAD_W-1-:VH_SNP_OPC_W];
  assign s1_line = payload_rdata[VH_NODE_W+VH_TXN_W+VH_GEN_W+:VH_LINE_W];
  assign s1_fwd_node = payload_rdata[VH_TXN_W+VH_GEN_W+:VH_NODE_W];
  assign s1_fwd_txnid = payload_rdata[VH_GEN_W+:VH_TXN_W];
  assign s1_gen = payload_rdata[0+:VH_GEN_W];
  assign s1_htid = s1_bi ? {1'b1, s1_gen, 3'b000, s1_slot[VH_BI_W-1:0]} :
      {1'b0, s1_gen, s1_slot[VH_TRK_W-1:0]};

  assign snp_egr_valid = s1_valid;
  assign snp_egr_flit[VH_SNP_OPC_LSB+:VH_SNP_OPC_W] = s1_opc;
  assign snp_egr_flit[VH_SNP_SRC_LSB+:VH_NODE_W] = strap_node_id;
  assign snp_egr_flit[VH_SNP_TGT_LSB+:VH_NODE_W] = {{(VH_NODE_W - VH_CORE_W) {1'b0}}, s1_target};
  assign snp_egr_flit[VH_SNP_HTID_LSB+:VH_HTID_W] = s1_htid;
  assign snp_egr_flit[VH_SNP_LINE_LSB+:VH_LINE_W] = s1_line;
  assign snp_egr_flit[VH_SNP_FWDN_LSB+:VH_NODE_W] = s1_fwd_node;
  assign snp_egr_flit[VH_SNP_FWDT_LSB+:VH_TXN_W] = s1_fwd_txnid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_perf_sent <= 1'b0;
    else snp_perf_sent <= s1_valid && egr_snp_ready;
  end

  // Response decode
  wire [VH_RSP_OPC_W-1:0] rsp_opc = ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W];
  wire [VH_NODE_W-1:0] rsp_src = ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W];
  wire [VH_HTID_W-1:0] rsp_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire [2:0] rsp_state = ing_rsp_flit[VH_RSP_RESP_LSB+:3];
  wire rsp_fwd = ing_rsp_flit[VH_RSP_FWD_BIT];
  wire rsp_dhome = ing_rsp_flit[VH_RSP_DHOME_BIT];
  wire rsp_pdirty = ing_rsp_flit[VH_RSP_PDIRTY_BIT];
  wire rsp_wbpend = ing_rsp_flit[VH_RSP_WBPEND_BIT];

  wire rsp_snoop = ing_rsp_valid && rsp_opc == VH_RSP_SNP_RESP;
  wire rsp_is_bi = rsp_htid[VH_HTID_BI_BIT];
  wire [VH_GEN_W-1:0] rsp_gen = rsp_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
  wire rsp_idx_ok = !rsp_is_bi || rsp_htid[VH_TRK_W-1:VH_BI_W] == 3'b000;
  wire [      SLOT_W-1:0] rsp_slot = rsp_is_bi ? {1'b1, 3'b000, rsp_htid[VH_BI_W-1:0]} :
      {1'b0, rsp_htid[VH_TRK_W-1:0]};
  wire [SLOT_N-1:0] rsp_slot_onehot = {{(SLOT_N - 1) {1'b0}}, 1'b1} << rsp_slot;
  wire rsp_core = rsp_src[VH_NODE_W-1:VH_CORE_W] == 2'b00;
  wire [VEC_W-1:0] rsp_bit = {{(VEC_W - 1) {1'b0}}, 1'b1} << rsp_src[VH_CORE_W-1:0];

  wire rsp_job = rsp_idx_ok && rsp_slot_match;
  wire rsp_awaited = rsp_core && |(rsp_wait & rsp_bit);
  wire rsp_take = rsp_snoop && rsp_job && rsp_awaited;
  wire rsp_stray = rsp_snoop && !(rsp_job && rsp_awaited);
  wire rsp_late = rsp_stray && rsp_is_bi && rsp_idx_ok && rsp_core;

  wire rsp_keep = rsp_state != VH_ST_I || rsp_wbpend;
  wire rsp_owner = rsp_state == VH_ST_UC || rsp_state == VH_ST_UD || rsp_state == VH_ST_SD;
  wire rsp_owner_dirty = rsp_state == VH_ST_UD || rsp_state == VH_ST_SD;

  // Stray log
  assign snp_ev_addr = {VH_PA_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_ev_valid <= 1'b0;
      snp_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      snp_ev_valid <= rsp_stray;
      snp_ev_cnt   <= {{(VH_EV_N - 1) {1'b0}}, rsp_stray} << VH_EV_RSP_STRAY;
    end
  end

  always @(posedge clk) begin
    if (rsp_stray) begin
      snp_ev_class <= VH_EV_RSP_STRAY;
      snp_ev_node  <= rsp_src;
      snp_ev_info  <= {6'd0, rsp_job, rsp_htid};
    end
  end

  // Late answers to back-invalidations, so that the entry knows which cores still owe one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_sf_late_valid <= 1'b0;
    else snp_sf_late_valid <= rsp_late;
  end

  always @(posedge clk) begin
    if (rsp_late) begin
      snp_sf_late_bi   <= rsp_htid[VH_BI_W-1:0];
      snp_sf_late_gen  <= rsp_gen;
      snp_sf_late_core <= rsp_src[VH_CORE_W-1:0];
    end
  end

  // Completion pick
  wire trk_report_any;
  wire [VH_TRK_N-1:0] trk_report_onehot;
  wire [VH_TRK_W-1:0] trk_report_idx;
  wire bi_report_any;
  wire [VH_BI_N-1:0] bi_report_onehot;
  wire [VH_BI_W-1:0] bi_report_idx;
  wire [SLOT_N-1:0] slot_report = {
    bi_report_onehot & {VH_BI_N{bi_report_any}}, trk_report_onehot & {VH_TRK_N{trk_report_any}}
  };

  vh_rr_arb #(
      .N (VH_TRK_N),
      .IW(VH_TRK_W)
  ) u_trk_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (slot_done[VH_TRK_N-1:0]),
      .arb_take   (trk_report_any),
      .arb_gnt    (trk_report_onehot),
      .arb_gnt_idx(trk_report_idx),
      .arb_any    (trk_report_any)
  );

  vh_rr_arb #(
      .N (VH_BI_N),
      .IW(VH_BI_W)
  ) u_bi_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (slot_done[SLOT_N-1:VH_TRK_N]),
      .arb_take   (bi_report_any),
      .arb_gnt    (bi_report_onehot),
      .arb_gnt_idx(bi_report_idx),
      .arb_any    (bi_report_any)
  );


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_trk_done_valid <= 1'b0;
      snp_sf_done_valid  <= 1'b0;
    end else begin
      snp_trk_done_valid <= trk_report_any;
      snp_sf_done_valid  <= bi_report_any;
    end
  end

  always @(posedge clk) begin
    if (trk_report_any) begin
      snp_trk_done_trk         <= trk_report_idx;
      snp_trk_done_keep_vec    <= trk_report_unanswered | trk_report_sent;
      snp_trk_done_owner_valid <= |(slot_owner_valid & slot_report & TRK_SLOTS);
      snp_trk_done_owner       <= trk_report_owner;
      snp_trk_done_owner_dirty <= |(slot_owner_dirty & slot_report & TRK_SLOTS);
      snp_trk_done_fwd         <= |(slot_fwd & slot_report & TRK_SLOTS);
      snp_trk_done_dhome       <= |(slot_dhome & slot_report & TRK_SLOTS);
      snp_trk_done_pdirty      <= |(slot_pdirty & slot_report & TRK_SLOTS);
      snp_trk_done_unanswered  <= trk_report_unanswered;
    end
    if (bi_report_any) begin
      snp_sf_done_bi         <= bi_report_idx;
      snp_sf_done_dhome      <= |(slot_dhome & slot_report & ~TRK_SLOTS);
      snp_sf_done_pdirty     <= |(slot_pdirty & slot_report & ~TRK_SLOTS);
      snp_sf_done_unanswered <= bi_report_unanswered;
      snp_sf_done_owed       <= bi_report_unanswered & bi_report_sent;
    end
  end

  // Slot fields for the send pick, the response and the reports, as AND-OR muxes
  integer k;
  always @* begin
    send_vec = {VEC_W{1'b0}};
    rsp_wait = {VEC_W{1'b0}};
    rsp_slot_match = 1'b0;
    trk_report_unanswered = {VEC_W{1'b0}};
    trk_report_sent = {VEC_W{1'b0}};
    trk_report_owner = {VH_CORE_W{1'b0}};
    bi_report_unanswered = {VEC_W{1'b0}};
    bi_report_sent = {VEC_W{1'b0}};
    for (k = 0; k < SLOT_N; k = k + 1) begin
      send_vec = send_vec | (slot_unanswered[k*VEC_W+:VEC_W] & ~slot_sent[k*VEC_W+:VEC_W] &
          {VEC_W{send_onehot[k]}});
      rsp_wait = rsp_wait | (slot_unanswered[k*VEC_W+:VEC_W] & slot_sent[k*VEC_W+:VEC_W] &
          {VEC_W{rsp_slot_onehot[k]}});
      rsp_slot_match = rsp_slot_match | (rsp_slot_onehot[k] && slot_live[k] && !slot_aborted[k]
          && slot_gen[k*VH_GEN_W+:VH_GEN_W] == rsp_gen);
      if (k < VH_TRK_N) begin
        trk_report_unanswered = trk_report_unanswered | (slot_unanswered[k*VEC_W+:VEC_W] & {VEC_W{slot_report[k]}});
        trk_report_sent = trk_report_sent | (slot_sent[k*VEC_W+:VEC_W] & {VEC_W{slot_report[k]}});
        trk_report_owner = trk_report_owner |
            (slot_owner[k*VH_CORE_W+:VH_CORE_W] & {VH_CORE_W{slot_report[k]}});
      end else begin
        bi_report_unanswered = bi_report_unanswered | (slot_unanswered[k*VEC_W+:VEC_W] & {VEC_W{slot_report[k]}});
        bi_report_sent = bi_report_sent | (slot_sent[k*VEC_W+:VEC_W] & {VEC_W{slot_report[k]}});
      end
    end
  end

  // Whether a job has anything to send, at its start and after each pick
  wire sf_job_any = |sf_snp_job_vec;
  wire dir_job_any = |dir_p4_snp_vec;
  wire send_more = |(send_vec & ~send_bit);

  // Per-slot state
  genvar s;
  generate
    for (s = 0; s < SLOT_N; s = s + 1) begin : g_slot
      localparam IS_BI = (s >= VH_TRK_N);

      wire start;
      wire [VEC_W-1:0] job_vec;
      wire job_any;
      wire [VH_GEN_W-1:0] job_gen;
      wire abort;

      if (IS_BI) begin : g_bi
        assign start   = sf_job_take && sf_job_onehot[s-VH_TRK_N];
        assign job_vec = sf_snp_job_vec;
        assign job_any = sf_job_any;
        assign job_gen = sf_snp_job_gen;
        assign abort   = sf_abort_onehot[s-VH_TRK_N];
      end else begin : g_trk
        assign start   = dir_job_onehot[s];
        assign job_vec = dir_p4_snp_vec;
        assign job_any = dir_job_any;
        assign job_gen = dir_p4_snp_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
        assign abort   = trk_abort_onehot[s];
      end

      wire picked = send_take && send_onehot[s];
      wire answered = rsp_take && rsp_slot_onehot[s];
      wire [VEC_W-1:0] unanswered_q = slot_unanswered[s*VEC_W+:VEC_W];
      wire [VEC_W-1:0] sent_q = slot_sent[s*VEC_W+:VEC_W];
      wire [VEC_W-1:0] sent_set = picked ? send_bit : {VEC_W{1'b0}};
      wire [VEC_W-1:0] answer_bit = answered ? rsp_bit : {VEC_W{1'b0}};
      // An aborted back-invalidation still hears its cores until it reports, and a core heard
      // then owes nothing
      wire heard = IS_BI && rsp_late && rsp_slot_onehot[s] && slot_live[s] && slot_aborted[s] &&
          slot_gen[s*VH_GEN_W+:VH_GEN_W] == rsp_gen;
      wire [VEC_W-1:0] heard_bit = heard ? rsp_bit : {VEC_W{1'b0}};
      wire [VEC_W-1:0] sent_clr = (rsp_keep ? {VEC_W{1'b0}} : answer_bit) | heard_bit;

      assign slot_sendable[s] = slot_live[s] && !slot_aborted[s] && slot_to_send[s];
      assign slot_done[s] = slot_live[s] && (slot_aborted[s] || ~|unanswered_q);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_live[s] <= 1'b0;
          slot_aborted[s] <= 1'b0;
          slot_unanswered[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          slot_sent[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          slot_to_send[s] <= 1'b0;
        end else if (start) begin
          slot_live[s] <= 1'b1;
          slot_aborted[s] <= 1'b0;
          slot_unanswered[s*VEC_W+:VEC_W] <= job_vec;
          slot_sent[s*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
          slot_to_send[s] <= job_any;
        end else begin
          if (slot_report[s]) slot_live[s] <= 1'b0;
          if (abort && slot_live[s]) slot_aborted[s] <= 1'b1;
          if (picked) slot_to_send[s] <= send_more;
          slot_unanswered[s*VEC_W+:VEC_W] <= unanswered_q & ~answer_bit;
          slot_sent[s*VEC_W+:VEC_W] <= (sent_q | sent_set) & ~sent_clr;
        end
      end

      always @(posedge clk) begin
        if (start) begin
          slot_gen[s*VH_GEN_W+:VH_GEN_W] <= job_gen;
          slot_owner_valid[s] <= 1'b0;
          slot_owner_dirty[s] <= 1'b0;
          slot_fwd[s] <= 1'b0;
          slot_dhome[s] <= 1'b0;
          slot_pdirty[s] <= 1'b0;
        end else if (answered) begin
          if (rsp_owner) begin
            slot_owner_valid[s] <= 1'b1;
            slot_owner[s*VH_CORE_W+:VH_CORE_W] <= rsp_src[VH_CORE_W-1:0];
            slot_owner_dirty[s] <= rsp_owner_dirty;
          end
          if (rsp_fwd) slot_fwd[s] <= 1'b1;
          if (rsp_dhome) slot_dhome[s] <= 1'b1;
          if (rsp_pdirty) slot_pdirty[s] <= 1'b1;
        end
      end
    end
  endgenerate

  // Writeback-pending answers to back-invalidations, per core
  reg [VH_CORE_N*WBPEND_W-1:0] wbpend_count;

  genvar c;
  generate
    for (c = 0; c < VH_CORE_N; c = c + 1) begin : g_wbpend
      wire [WBPEND_W-1:0] count_q = wbpend_count[c*WBPEND_W+:WBPEND_W];
      wire increment = rsp_take && rsp_is_bi && rsp_wbpend && rsp_src[VH_CORE_W-1:0] == c;
      wire decrement = dir_p4_wbpend_dec_valid && dir_p4_wbpend_dec_node == c;

      assign snp_wbpend_nz[c] = |count_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) wbpend_count[c*WBPEND_W+:WBPEND_W] <= {WBPEND_W{1'b0}};
        else if (increment && !decrement && count_q != WBPEND_MAX)
          wbpend_count[c*WBPEND_W+:WBPEND_W] <= count_q + 1'b1;
        else if (decrement && !increment && count_q != {WBPEND_W{1'b0}})
          wbpend_count[c*WBPEND_W+:WBPEND_W] <= count_q - 1'b1;
      end
    end
  endgenerate

endmodule
