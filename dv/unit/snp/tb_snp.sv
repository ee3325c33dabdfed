// Snoop engine unit test against a job-level model of the snoop protocol
module tb_snp;

  localparam SLOT_N = 72;
  localparam TRK_N = 64;
  localparam CYCLES = 20000;
  localparam [6:0] HOME_NODE = 7'd72;

  localparam [3:0] RSP_SNP_RESP = 4'h1;
  localparam [3:0] RSP_COMP_ACK = 4'h2;
  localparam [3:0] SNP_CLEAN_INVALID = 4'h7;
  localparam [4:0] EV_RSP_STRAY = 5'd7;
  localparam [4:0] EV_FENCED_OWNER = 5'd31;
  // Cores fenced at the two fence cycles
  localparam FENCE_AT_1 = 9000;
  localparam FENCE_AT_2 = 13000;
  localparam [39:0] FENCE_1 = 40'h00_0010_0080;
  localparam [39:0] FENCE_2 = 40'h00_0210_0080;
  localparam [2:0] ST_I = 3'd0, ST_SC = 3'd1, ST_UC = 3'd2, ST_UD = 3'd3, ST_SD = 3'd4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic        dir_p4_snp_valid = 1'b0;
  logic [ 8:0] dir_p4_snp_htid = '0;
  logic [ 3:0] dir_p4_snp_opc = '0;
  logic [41:0] dir_p4_snp_line = '0;
  logic [31:0] dir_p4_snp_vec = '0;
  logic [ 6:0] dir_p4_snp_fwd_node = '0;
  logic [ 7:0] dir_p4_snp_fwd_txnid = '0;
  logic        dir_p4_snp_owner_valid = 1'b0;
  logic [ 4:0] dir_p4_snp_owner = '0;
  logic [39:0] fence_nodes = '0;
  logic        sf_snp_job_valid = 1'b0;
  logic [ 2:0] sf_snp_job_bi = '0;
  logic [ 1:0] sf_snp_job_gen = '0;
  logic [41:0] sf_snp_job_line = '0;
  logic [31:0] sf_snp_job_vec = '0;
  logic        sf_snp_job_owner_valid = 1'b0;
  logic [ 4:0] sf_snp_job_owner = '0;
  logic        snp_sf_job_ready;
  logic        sf_snp_abort_valid = 1'b0;
  logic [ 2:0] sf_snp_abort_bi = '0;
  logic        ing_rsp_valid = 1'b0;
  logic [45:0] ing_rsp_flit = '0;
  logic        trk_snp_abort_valid = 1'b0;
  logic [ 5:0] trk_snp_abort_trk = '0;
  logic        dir_p4_wbpend_dec_valid = 1'b0;
  logic [ 4:0] dir_p4_wbpend_dec_node = '0;
  logic [ 7:0] sf_snp_owed_open = '0;
  logic [15:0] sf_snp_owed_gen = '0;
  logic [39:0] sf_snp_owed_core = '0;
  logic        snp_egr_valid;
  logic [83:0] snp_egr_flit;
  logic        egr_snp_ready = 1'b0;
  logic        snp_trk_done_valid;
  logic [ 5:0] snp_trk_done_trk;
  logic [31:0] snp_trk_done_keep_vec;
  logic        snp_trk_done_owner_valid;
  logic [ 4:0] snp_trk_done_owner;
  logic        snp_trk_done_owner_dirty;
  logic        snp_trk_done_fwd;
  logic        snp_trk_done_dhome;
  logic        snp_trk_done_pdirty;
  logic [31:0] snp_trk_done_unanswered;
  logic        snp_trk_done_lost;
  logic [63:0] snp_trk_owed;
  logic        snp_sf_done_valid;
  logic [ 2:0] snp_sf_done_bi;
  logic        snp_sf_done_dhome;
  logic        snp_sf_done_pdirty;
  logic [31:0] snp_sf_done_unanswered;
  logic [31:0] snp_sf_done_owed;
  logic [31:0] snp_wbpend_nz;
  logic        snp_sf_late_valid;
  logic        snp_sf_late_owed;
  logic        snp_ev_valid;
  logic [ 4:0] snp_ev_class;
  logic [47:0] snp_ev_addr;
  logic [ 6:0] snp_ev_node;
  logic [15:0] snp_ev_info;
  logic [31:0] snp_ev_cnt;
  logic        snp_perf_sent;
  logic [ 5:0] snp_owner_ev_trk;
  logic [ 2:0] snp_owner_ev_bi;

  // Lines the tracker and the back-invalidation entries hold, made up from the index
  wire  [41:0] trk_owner_ev_line = {36'h5a5_a5a5_5a, snp_owner_ev_trk};
  wire  [41:0] sf_owner_ev_line = {39'h3c_3c3c_3c3c, snp_owner_ev_bi};
  wire  [47:0] owner_want = snp_ev_info[8] ? {sf_owner_ev_line, 6'h00} : {trk_owner_ev_line, 6'h00};

  vh_snp u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_node_id           (HOME_NODE),
      .fence_nodes             (fence_nodes),
      .dir_p4_snp_valid        (dir_p4_snp_valid),
      .dir_p4_snp_htid         (dir_p4_snp_htid),
      .dir_p4_snp_opc          (dir_p4_snp_opc),
      .dir_p4_snp_line         (dir_p4_snp_line),
      .dir_p4_snp_vec          (dir_p4_snp_vec),
      .dir_p4_snp_fwd_node     (dir_p4_snp_fwd_node),
      .dir_p4_snp_fwd_txnid    (dir_p4_snp_fwd_txnid),
      .dir_p4_snp_owner_valid  (dir_p4_snp_owner_valid),
      .dir_p4_snp_owner        (dir_p4_snp_owner),
      .sf_snp_job_valid        (sf_snp_job_valid),
      .sf_snp_job_bi           (sf_snp_job_bi),
      .sf_snp_job_gen          (sf_snp_job_gen),
      .sf_snp_job_line         (sf_snp_job_line),
      .sf_snp_job_vec          (sf_snp_job_vec),
      .sf_snp_job_owner_valid  (sf_snp_job_owner_valid),
      .sf_snp_job_owner        (sf_snp_job_owner),
      .snp_sf_job_ready        (snp_sf_job_ready),
      .sf_snp_abort_valid      (sf_snp_abort_valid),
      .sf_snp_abort_bi         (sf_snp_abort_bi),
      .ing_rsp_valid           (ing_rsp_valid),
      .ing_rsp_flit            (ing_rsp_flit),
      .trk_snp_abort_valid     (trk_snp_abort_valid),
      .trk_snp_abort_trk       (trk_snp_abort_trk),
      .dir_p4_wbpend_dec_valid (dir_p4_wbpend_dec_valid),
      .dir_p4_wbpend_dec_node  (dir_p4_wbpend_dec_node),
      .snp_egr_valid           (snp_egr_valid),
      .snp_egr_flit            (snp_egr_flit),
      .egr_snp_ready           (egr_snp_ready),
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
      .snp_trk_owed            (snp_trk_owed),
      .snp_fence_owed          (),
      .snp_sf_done_valid       (snp_sf_done_valid),
      .snp_sf_done_bi          (snp_sf_done_bi),
      .snp_sf_done_dhome       (snp_sf_done_dhome),
      .snp_sf_done_pdirty      (snp_sf_done_pdirty),
      .snp_sf_done_unanswered  (snp_sf_done_unanswered),
      .snp_sf_done_owed        (snp_sf_done_owed),
      .snp_sf_late_valid       (snp_sf_late_valid),
      .snp_sf_late_bi          (),
      .snp_sf_late_gen         (),
      .snp_sf_late_core        (),
      .snp_sf_late_dhome       (),
      .snp_sf_late_owed        (snp_sf_late_owed),
      .sf_snp_owed_open        (sf_snp_owed_open),
      .sf_snp_owed_gen         (sf_snp_owed_gen),
      .sf_snp_owed_core        (sf_snp_owed_core),
      .snp_wbpend_nz           (snp_wbpend_nz),
      .snp_ev_valid            (snp_ev_valid),
      .snp_ev_class            (snp_ev_class),
      .snp_ev_addr             (snp_ev_addr),
      .snp_ev_node             (snp_ev_node),
      .snp_ev_info             (snp_ev_info),
      .snp_ev_cnt              (snp_ev_cnt),
      .snp_owner_ev_trk        (snp_owner_ev_trk),
      .snp_owner_ev_bi         (snp_owner_ev_bi),
      .trk_owner_ev_line       (trk_owner_ev_line),
      .sf_owner_ev_line        (sf_owner_ev_line),
      .snp_perf_sent           (snp_perf_sent)
  );

  // Job model, one per slot, plus the previous job of the slot for late snoops
  typedef struct {
    bit        open;            // started, not yet reported
    bit        finished;        // all answered or aborted
    bit        aborted;
    bit [1:0]  gen;
    bit [3:0]  opc;
    bit [41:0] line;
    bit [6:0]  fwd_node;
    bit [7:0]  fwd_txnid;
    bit [31:0] targets;
    bit [31:0] sent;
    bit [31:0] answered;
    bit [31:0] keep;
    int        owner_plan;
    bit        owner_valid;
    bit [4:0]  owner;
    bit        owner_dirty;
    bit        fwd;
    bit        dhome;
    bit        pdirty;
    // SF owner named with the job, and whether the engine answered for it as fenced
    bit        sf_owner_valid;
    bit [4:0]  sf_owner;
    bit        lost;
    bit [31:0] fenced;
    // Late answers heard before the report, and fenced cores an aborted job never snoops
    bit [31:0] heard;
    bit [31:0] skipped;
    // Heard at the last edge, which a report at that edge does not see yet
    bit [31:0] heard_new;
  } job_t;

  job_t job[SLOT_N];
  job_t prev[SLOT_N];
  int idle_until[SLOT_N];

  // Responses waiting to be delivered
  typedef struct {
    int        due;
    bit [45:0] flit;
  } rsp_t;
  rsp_t pending[$];

  int wbpend[32];
  int inc_core;
  int inc_core_last = -1;
  int dir_slot;
  bit sf_taken = 1'b0;
  int errors = 0;
  int cycle = 0;
  int stray_expected = 0;
  int stray_seen = 0;
  int counted = 0;
  int jobs_done = 0;
  int aborts = 0;
  int flits = 0;
  bit stray_now;
  bit stray_last = 1'b0;
  bit [6:0] stray_node_last;
  bit sent_last = 1'b0;
  bit lost_last = 1'b0;
  bit [31:0] fence_pre = '0;
  bit [31:0] fence_due[SLOT_N];
  int fenced_answers = 0;
  int lost_reports = 0;

  // Directed checks
  int fanout_first = -1;
  int fanout_last = -1;
  int fanout_count = 0;
  int alt_prev = -1;
  int alt_breaks = 0;
  int alt_count = 0;
  int phase = 0;

  // Directed credit hold: a tracker job and a back-invalidation job start while the mesh
  // holds SNP credit and are aborted with snoops unsent. Their cores that were snooped before
  // the hold answer between the abort and the report, one of the tracker job's in the abort
  // cycle itself, which is late. Every unsent snoop must still leave once credit returns, each
  // core exactly once, and neither job may report before then.
  localparam HOLD_SLOT = 20;
  localparam HOLD_BI = 2;
  localparam [31:0] HOLD_TRK_VEC = 32'h0000_001e;
  localparam [31:0] HOLD_BI_VEC = 32'h0000_01e0;
  localparam HOLD_START = 170;
  localparam HOLD_CREDIT_OFF = 175;
  localparam HOLD_ABORT = 300;
  localparam HOLD_ANSWER = 320;
  localparam HOLD_CREDIT_ON = 600;
  localparam HOLD_END = 900;
  bit [31:0] hold_trk_flits = '0;
  bit [31:0] hold_bi_flits = '0;
  int hold_trk_report = -1;
  int hold_bi_report = -1;
  int hold_late_flits = 0;
  int abort_race_sent = 0;
  int abort_race_heard = 0;

  // Directed reuse: a job of one tracker slot whose core stays silent until long after the
  // abort, then four more jobs of the slot to that core, the last with the silent HTID
  localparam REUSE_SLOT = 9;
  localparam REUSE_CORE = 3;
  localparam LATE_WAIT = 600;
  int reuse_jobs = 0;
  int reuse_abort_at = -1;
  int reuse_late_at = -1;
  int reuse_first_at = -1;
  bit [1:0] reuse_gen[$];
  bit reuse_silent = 1'b0;

  function automatic void fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic bit [8:0] htid_of(int s, bit [1:0] gen);
    if (s < TRK_N) return {1'b0, gen, 6'(s)};
    return {1'b1, gen, 3'b000, 3'(s - TRK_N)};
  endfunction

  function automatic bit [45:0] make_rsp(bit [3:0] opc, bit [6:0] src, bit [8:0] htid,
                                         bit [2:0] state, bit fwd, bit dhome, bit pdirty,
                                         bit wbpend);
    bit [45:0] f = '0;
    f[3:0] = opc;
    f[10:4] = src;
    f[17:11] = HOME_NODE;
    f[25:18] = 8'($urandom);
    f[34:26] = htid;
    f[37:35] = state;
    f[40] = fwd;
    f[41] = dhome;
    f[42] = pdirty;
    f[43] = wbpend;
    f[45:44] = 2'($urandom);
    return f;
  endfunction

  // Answer of one snoopee, respecting the single owner of the job
  function automatic bit [45:0] answer(int s, int node);
    bit [2:0] state;
    bit fwd, dhome, pdirty, wbpend;
    int r = $urandom_range(0, 99);
    if (node == job[s].owner_plan) begin
      state  = (r < 33) ? ST_UC : (r < 66) ? ST_UD : ST_SD;
      fwd    = $urandom_range(0, 1);
      pdirty = (state != ST_UC);
    end else begin
      state  = (r < 60) ? ST_I : ST_SC;
      fwd    = (r % 7) == 0;
      pdirty = (r % 5) == 0;
    end
    dhome  = $urandom_range(0, 3) == 0;
    wbpend = $urandom_range(0, 7) == 0;
    return make_rsp(
        RSP_SNP_RESP, 7'(node), htid_of(s, job[s].gen), state, fwd, dhome, pdirty, wbpend
    );
  endfunction

  // Abort of a running job at the next edge
  function automatic bit aborting(int s);
    if (!job[s].open || job[s].finished) return 1'b0;
    if (s < TRK_N) return trk_snp_abort_valid && trk_snp_abort_trk == s;
    return sf_snp_abort_valid && sf_snp_abort_bi == s - TRK_N;
  endfunction

  // Model of one response arriving at the next edge, returning 1 for a stray
  function automatic bit model_rsp(bit [45:0] f);
    bit [3:0] opc = f[3:0];
    bit [6:0] src = f[10:4];
    bit [8:0] htid = f[34:26];
    bit [2:0] state = f[37:35];
    bit abort_now;
    int s;
    if (opc != RSP_SNP_RESP) return 1'b0;
    if (htid[8]) begin
      if (htid[5:3] != 3'b000) return 1'b1;
      s = TRK_N + htid[2:0];
    end else s = htid[5:0];
    // An aborted job hears a late answer from a core it has snooped, and an answer that
    // comes with the abort is already late
    abort_now = aborting(s);
    if (job[s].open && (job[s].aborted || abort_now) && job[s].gen == htid[7:6] && src < 32 &&
        job[s].sent[src] && !job[s].answered[src] && !job[s].heard[src]) begin
      job[s].heard[src] = 1'b1;
      job[s].heard_new[src] = 1'b1;
      if (abort_now && s == HOLD_SLOT && phase == 4) abort_race_heard++;
    end
    if (!job[s].open || job[s].finished || abort_now || job[s].gen != htid[7:6]) return 1'b1;
    if (src >= 32) return 1'b1;
    if (!job[s].sent[src] || job[s].answered[src]) return 1'b1;
    job[s].answered[src] = 1'b1;
    if (state != ST_I || f[43]) job[s].keep[src] = 1'b1;
    if (state == ST_UC || state == ST_UD || state == ST_SD) begin
      job[s].owner_valid = 1'b1;
      job[s].owner = src[4:0];
      job[s].owner_dirty = (state != ST_UC);
    end
    job[s].fwd |= f[40];
    job[s].dhome |= f[41];
    job[s].pdirty |= f[42];
    if (s >= TRK_N && f[43]) inc_core = src;
    counted++;
    return 1'b0;
  endfunction

  // The engine answers for a fenced core that a running job still waits for
  function automatic void fence_answer(int s, bit [31:0] cores);
    for (int n = 0; n < 32; n++) begin
      if (!cores[n]) continue;
      job[s].answered[n] = 1'b1;
      job[s].fenced[n]   = 1'b1;
      fenced_answers++;
      if (job[s].sf_owner_valid && job[s].sf_owner == n) begin
        job[s].keep[n] = 1'b1;
        job[s].lost = 1'b1;
      end else job[s].keep[n] = 1'b0;
    end
  endfunction

  function automatic void model_finish_check(int s);
    if (job[s].open && !job[s].finished && job[s].answered == job[s].targets)
      job[s].finished = 1'b1;
  endfunction

  function automatic void start_job(int s, bit [31:0] vec);
    if ($test$plusargs("trace")) $display("%0d start %0d vec %h", cycle, s, vec);
    prev[s] = job[s];
    job[s] = '{default: 0};
    job[s].open = 1'b1;
    job[s].gen = prev[s].gen + 2'd1;
    job[s].targets = vec;
    job[s].line = {$urandom, $urandom};
    job[s].opc = (s < TRK_N) ? 4'($urandom_range(1, 6)) : SNP_CLEAN_INVALID;
    job[s].fwd_node = (s < TRK_N) ? 7'($urandom_range(0, 39)) : 7'd0;
    job[s].fwd_txnid = (s < TRK_N) ? 8'($urandom) : 8'd0;
    job[s].owner_plan = ($urandom_range(0, 2) == 0) ? -1 : $urandom_range(0, 31);
    job[s].sf_owner_valid = job[s].owner_plan >= 0;
    job[s].sf_owner = 5'(job[s].owner_plan);
    fence_answer(s, vec & fence_nodes[31:0]);
    job[s].finished = (job[s].answered == vec);
  endfunction

  function automatic bit [31:0] random_vec();
    int r = $urandom_range(0, 9);
    if (r == 0) return '0;
    if (r == 1) return 32'hffff_ffff;
    if (r < 5) return 32'(1) << $urandom_range(0, 31);
    return $urandom & $urandom;
  endfunction

  // Check a snoop leaving egress against the job that owns its home ID
  function automatic void check_flit(bit [83:0] f);
    bit [3:0] opc = f[3:0];
    bit [6:0] src = f[10:4];
    bit [6:0] tgt = f[17:11];
    bit [8:0] htid = f[26:18];
    int s;
    bit old;
    flits++;
    if ($test$plusargs("trace")) $display("%0d flit htid %h tgt %0d", cycle, htid, tgt);
    if (src != HOME_NODE) fail("snoop src is not the home");
    if (tgt >= 32) fail("snoop target is not a core");
    if (fence_nodes[tgt]) fail($sformatf("snoop to fenced core %0d", tgt));
    if (htid[8]) begin
      if (htid[5:3] != 0) fail("bad back-invalidation home ID");
      s = TRK_N + htid[2:0];
    end else s = htid[5:0];
    // A snoop picked before its job was aborted may leave after the report
    old = !(job[s].gen == htid[7:6] && (job[s].open || job[s].aborted));
    if (old) begin
      if (!(prev[s].aborted && prev[s].gen == htid[7:6] && prev[s].targets[tgt] &&
            !prev[s].sent[tgt]))
        fail($sformatf("snoop for no job: htid %h tgt %0d", htid, tgt));
      prev[s].sent[tgt] = 1'b1;
      late_answer(tgt, htid, 24);
      return;
    end
    if (!job[s].open && !job[s].aborted) fail("snoop after the report");
    if (!job[s].targets[tgt[4:0]]) fail($sformatf("snoop to untargeted node %0d", tgt));
    if (job[s].sent[tgt[4:0]]) fail($sformatf("second snoop to node %0d", tgt));
    if (opc != job[s].opc) fail("snoop opcode");
    if (f[68:27] != job[s].line) fail("snoop line");
    if (f[75:69] != job[s].fwd_node) fail("snoop fwd node");
    if (f[83:76] != job[s].fwd_txnid) fail("snoop fwd txnid");
    job[s].sent[tgt[4:0]] = 1'b1;
    if (s == HOLD_SLOT && phase == 4 || s == TRK_N + HOLD_BI && phase == 4) begin
      rsp_t r;
      if (s == HOLD_SLOT) hold_trk_flits[tgt[4:0]] = 1'b1;
      else hold_bi_flits[tgt[4:0]] = 1'b1;
      if (cycle >= HOLD_CREDIT_ON) hold_late_flits++;
      r.due  = (cycle < HOLD_ABORT) ? HOLD_ANSWER : cycle + $urandom_range(1, 24);
      r.flit = make_rsp(RSP_SNP_RESP, tgt, htid, ST_I, 0, 0, 0, 0);
      pending.push_back(r);
    end else if (s == REUSE_SLOT && reuse_silent) begin
      late_answer(tgt, htid, LATE_WAIT);
      reuse_abort_at = cycle + 2;
    end else if (!job[s].aborted) begin
      rsp_t r;
      r.due  = cycle + $urandom_range(1, 24);
      r.flit = answer(s, tgt);
      pending.push_back(r);
    end else late_answer(tgt, htid, 24);
    if (phase == 0 && s == 5) begin
      if (fanout_first < 0) fanout_first = cycle;
      fanout_last = cycle;
      fanout_count++;
    end
    if (phase == 1) begin
      if (alt_prev == s) alt_breaks++;
      alt_prev = s;
      alt_count++;
    end
  endfunction

  // A snoop of an aborted job is answered late, which the engine logs as a stray and never
  // counts as writeback-pending
  function automatic void late_answer(bit [6:0] tgt, bit [8:0] htid, int least);
    rsp_t r;
    r.due  = cycle + least + $urandom_range(0, 300);
    r.flit = make_rsp(RSP_SNP_RESP, tgt, htid, ST_I, 0, 0, 0, 1'($urandom_range(0, 1)));
    pending.push_back(r);
  endfunction

  // An aborted job reports only once every target has been picked. The last one may still
  // wait in the egress register.
  function automatic void check_all_picked(int s);
    bit [31:0] unsent = job[s].targets & ~job[s].sent & ~job[s].answered & ~job[s].fenced &
        ~job[s].skipped;
    bit [31:0] held = '0;
    if (snp_egr_valid && snp_egr_flit[26:18] == htid_of(s, job[s].gen))
      held = 32'd1 << snp_egr_flit[15:11];
    if ((unsent & ~held) != 0)
      fail($sformatf("slot %0d reported with snoops %h never sent", s, unsent & ~held));
  endfunction

  function automatic void check_trk_done();
    int s = snp_trk_done_trk;
    bit [31:0] unanswered;
    bit [31:0] heard;
    if ($test$plusargs("trace")) $display("%0d trk done %0d", cycle, s);
    if (!job[s].open || !job[s].finished) begin
      fail($sformatf("tracker %0d done before its job finished", s));
      return;
    end
    if (job[s].aborted) check_all_picked(s);
    if (s == HOLD_SLOT && phase == 4) hold_trk_report = cycle;
    // A core heard late is no longer unanswered, but it stays listed
    heard = job[s].heard & ~job[s].heard_new;
    unanswered = job[s].targets & ~job[s].answered & ~heard;
    if (snp_trk_done_unanswered != unanswered)
      fail($sformatf("trk %0d unanswered %h, expected %h", s, snp_trk_done_unanswered, unanswered));
    if (snp_trk_done_keep_vec != (job[s].keep | unanswered | heard))
      fail($sformatf("trk %0d keep", s));
    if (snp_trk_done_owner_valid != job[s].owner_valid) fail($sformatf("trk %0d owner valid", s));
    if (job[s].owner_valid && (snp_trk_done_owner != job[s].owner ||
                               snp_trk_done_owner_dirty != job[s].owner_dirty))
      fail($sformatf("trk %0d owner", s));
    if (snp_trk_done_fwd != job[s].fwd) fail($sformatf("trk %0d fwd", s));
    if (snp_trk_done_dhome != (job[s].dhome || job[s].lost)) fail($sformatf("trk %0d dhome", s));
    if (snp_trk_done_lost != job[s].lost) fail($sformatf("trk %0d lost", s));
    if (job[s].lost) lost_reports++;
    if (snp_trk_done_pdirty != job[s].pdirty) fail($sformatf("trk %0d pdirty", s));
    if (!job[s].aborted && (job[s].sent | job[s].fenced) != job[s].targets)
      fail("finished with unsent snoops");
    job[s].open   = 1'b0;
    idle_until[s] = cycle + $urandom_range(1, 30);
    jobs_done++;
  endfunction

  function automatic void check_sf_done();
    int s = TRK_N + snp_sf_done_bi;
    bit [31:0] unanswered;
    bit [31:0] heard;
    if (!job[s].open || !job[s].finished) begin
      fail($sformatf("bi %0d done before its job finished", snp_sf_done_bi));
      return;
    end
    if (job[s].aborted) check_all_picked(s);
    if (s == TRK_N + HOLD_BI && phase == 4) hold_bi_report = cycle;
    // A core heard late is still reported unanswered, but it owes nothing
    unanswered = job[s].targets & ~job[s].answered;
    if (snp_sf_done_unanswered != unanswered) fail("bi unanswered");
    heard = job[s].heard & ~job[s].heard_new;
    if (snp_sf_done_owed != (unanswered & ~heard))
      fail($sformatf("bi owed %h, expected %h", snp_sf_done_owed, unanswered & ~heard));
    if (snp_sf_done_dhome != (job[s].dhome || job[s].lost)) fail("bi dhome");
    if (job[s].lost) lost_reports++;
    if (snp_sf_done_pdirty != job[s].pdirty) fail("bi pdirty");
    job[s].open   = 1'b0;
    idle_until[s] = cycle + $urandom_range(1, 30);
    jobs_done++;
  endfunction

  // Directed data run after the drain. Entry DATA_RUN_BI waits for its silent owner, which
  // answers I from its writeback buffer with wbpend, dhome and pdirty. That answer pays the run,
  // so it is no stray and counts as writeback-pending. The same answer from another core, with
  // another generation, or once the run has closed is a stray and counts nothing.
  localparam DATA_RUN_BI = 3;
  localparam [4:0] DATA_RUN_OWNER = 5'd11;
  localparam [4:0] DATA_RUN_OTHER = 5'd12;

  task automatic data_run_answer(bit [4:0] core, bit [1:0] gen, bit stray, string what);
    ing_rsp_valid = 1'b1;
    ing_rsp_flit =
        make_rsp(RSP_SNP_RESP, 7'(core), htid_of(TRK_N + DATA_RUN_BI, gen), ST_I, 0, 1, 1, 1);
    @(negedge clk);
    ing_rsp_valid = 1'b0;
    if (snp_ev_valid != stray || (stray && snp_ev_class != EV_RSP_STRAY))
      fail($sformatf("data run: %s %s", what, stray ? "not logged as a stray" : "logged as a stray"
           ));
    if (!snp_sf_late_valid || snp_sf_late_owed != !stray)
      fail($sformatf(
           "data run: %s passed on as late %b, owed %b", what, snp_sf_late_valid, snp_sf_late_owed
           ));
    @(negedge clk);
  endtask

  task automatic data_run_check();
    bit [1:0] gen = job[TRK_N+DATA_RUN_BI].gen;
    ing_rsp_valid = 1'b0;
    trk_snp_abort_valid = 1'b0;
    sf_snp_abort_valid = 1'b0;
    dir_p4_snp_valid = 1'b0;
    egr_snp_ready = 1'b1;

    // Both counts to zero
    for (int i = 0; i < 32; i++) begin
      dir_p4_wbpend_dec_valid = 1'b1;
      dir_p4_wbpend_dec_node  = (i < 16) ? DATA_RUN_OWNER : DATA_RUN_OTHER;
      @(negedge clk);
    end
    dir_p4_wbpend_dec_valid = 1'b0;
    @(negedge clk);
    if (snp_wbpend_nz[DATA_RUN_OWNER] || snp_wbpend_nz[DATA_RUN_OTHER])
      fail("data run: counts not cleared");

    // Open run of the silent owner
    sf_snp_owed_open[DATA_RUN_BI] = 1'b1;
    sf_snp_owed_gen[DATA_RUN_BI*2+:2] = gen;
    sf_snp_owed_core[DATA_RUN_BI*5+:5] = DATA_RUN_OWNER;
    data_run_answer(DATA_RUN_OTHER, gen, 1'b1, "answer of a core that owes no run");
    data_run_answer(DATA_RUN_OWNER, gen + 2'd1, 1'b1, "answer with another generation");
    if (snp_wbpend_nz[DATA_RUN_OWNER] || snp_wbpend_nz[DATA_RUN_OTHER])
      fail("data run: a stray was counted as writeback-pending");
    data_run_answer(DATA_RUN_OWNER, gen, 1'b0, "owner answer");
    if (!snp_wbpend_nz[DATA_RUN_OWNER]) fail("data run: owner answer with wbpend not counted");

    // Closed run
    sf_snp_owed_open[DATA_RUN_BI] = 1'b0;
    data_run_answer(DATA_RUN_OWNER, gen, 1'b1, "owner answer after the run");
    dir_p4_wbpend_dec_valid = 1'b1;
    dir_p4_wbpend_dec_node  = DATA_RUN_OWNER;
    @(negedge clk);
    dir_p4_wbpend_dec_valid = 1'b0;
    if (snp_wbpend_nz[DATA_RUN_OWNER] || snp_wbpend_nz[DATA_RUN_OTHER])
      fail("data run: owner counted more than once");
  endtask

  // No valid output while in reset or before the first edge out of it
  function automatic void check_quiet(string when);
    if (snp_trk_done_valid || snp_sf_done_valid || snp_egr_valid || snp_ev_valid ||
        snp_ev_cnt != 0 || snp_perf_sent)
      fail($sformatf("valid output %s", when));
  endfunction

  // One stray of a random kind, or a CompAck that the engine must ignore
  function automatic bit [45:0] make_stray();
    // The reuse slot gets no strays, which could stand for its late answer
    int pick = $urandom_range(0, SLOT_N - 2);
    int s = (pick >= REUSE_SLOT) ? pick + 1 : pick;
    int kind = $urandom_range(0, 5);
    bit [31:0] outside = ~job[s].targets;
    bit [1:0] gen = job[s].gen;
    int node = $urandom_range(0, 31);
    case (kind)
      0: gen = gen + 2'd1 + 2'($urandom_range(0, 2));
      1: begin
        if (outside != 0) while (!outside[node]) node = $urandom_range(0, 31);
        else gen = gen + 2'd1;
      end
      2: node = $urandom_range(32, 127);
      3: begin
        if (job[s].answered != 0) while (!job[s].answered[node]) node = $urandom_range(0, 31);
        else gen = gen + 2'd2;
      end
      4:
      return make_rsp(
          RSP_SNP_RESP,
          7'(node),
          {
            1'b1, gen, 3'($urandom_range(1, 7)), 3'($urandom)
          },
          ST_I,
          0,
          0,
          0,
          0
      );
      default: return make_rsp(RSP_COMP_ACK, 7'(node), htid_of(s, gen), ST_I, 0, 0, 0, 0);
    endcase
    return make_rsp(
        RSP_SNP_RESP,
        7'(node),
        htid_of(
            s, gen
        ),
        3'($urandom_range(
            0, 4
        )),
        0,
        0,
        0,
        $urandom_range(
            0, 1)
    );
  endfunction

  initial begin
    for (int s = 0; s < SLOT_N; s++) begin
      job[s] = '{default: 0};
      prev[s] = '{default: 0};
      job[s].gen = 2'($urandom);
      idle_until[s] = 0;
    end
    for (int n = 0; n < 32; n++) wbpend[n] = 0;

    repeat (3) @(negedge clk) check_quiet("during reset");
    rst_n = 1'b1;
    // The first edge after reset samples the reset values
    #1 check_quiet("at the first edge after reset");

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Outputs of the last edge. A fenced owner is logged with its report, and a stray in
      // the same cycle takes the record.
      lost_last = 1'b0;
      if (snp_trk_done_valid) begin
        lost_last = job[snp_trk_done_trk].lost;
        check_trk_done();
      end
      if (snp_sf_done_valid) begin
        if (job[TRK_N+snp_sf_done_bi].lost) begin
          if (lost_last) fail("two fenced owner reports in one cycle");
          lost_last = 1'b1;
        end
        check_sf_done();
      end
      if (snp_ev_valid != (stray_last || lost_last)) fail("event missing or extra");
      if (snp_ev_valid && stray_last) begin
        stray_seen++;
        if (snp_ev_class != EV_RSP_STRAY || snp_ev_node != stray_node_last)
          fail("stray event fields");
      end else if (snp_ev_valid && snp_ev_class != EV_FENCED_OWNER) begin
        fail("fenced owner event class");
      end else if (snp_ev_valid) begin
        if (snp_ev_addr != owner_want)
          fail($sformatf("fenced owner record address %h, expected %h", snp_ev_addr, owner_want));
      end
      if (snp_ev_cnt != ((32'(stray_last) << EV_RSP_STRAY) | (32'(lost_last) << EV_FENCED_OWNER)))
        fail("event count pulse");
      if (snp_perf_sent != sent_last) fail("perf pulse");
      for (int n = 0; n < 32; n++)
      if (snp_wbpend_nz[n] != (wbpend[n] != 0)) fail($sformatf("wbpend nz of core %0d", n));

      // Phase control: fan-out, interleave, credit hold, then random traffic
      if (phase == 0 && cycle == 60) phase = 1;
      if (phase == 1 && cycle == 160) phase = 4;
      if (phase == 4 && cycle == HOLD_END) begin
        if (hold_trk_flits != HOLD_TRK_VEC || hold_bi_flits != HOLD_BI_VEC)
          fail($sformatf(
               "credit hold: snooped %h and %h, expected %h and %h",
               hold_trk_flits,
               hold_bi_flits,
               HOLD_TRK_VEC,
               HOLD_BI_VEC
               ));
        if (hold_late_flits == 0) fail("credit hold: no snoop was left unsent at the abort");
        if (abort_race_sent != 1 || abort_race_heard != 1)
          fail($sformatf(
               "credit hold: %0d answers sent with the abort, %0d heard late",
               abort_race_sent,
               abort_race_heard
               ));
        if (hold_trk_report < HOLD_CREDIT_ON || hold_bi_report < HOLD_CREDIT_ON)
          fail($sformatf(
               "credit hold: reports at %0d and %0d, before credit returned",
               hold_trk_report,
               hold_bi_report
               ));
        phase = 2;
      end
      if (phase == 2 && cycle == CYCLES - 1500) phase = 3;

      // Inputs for the next edge
      dir_p4_snp_valid = 1'b0;
      trk_snp_abort_valid = 1'b0;
      sf_snp_abort_valid = 1'b0;
      ing_rsp_valid = 1'b0;
      dir_p4_wbpend_dec_valid = 1'b0;
      egr_snp_ready = (phase == 2) ? ($urandom_range(0, 99) < 75) :
          !(phase == 4 && cycle >= HOLD_CREDIT_OFF && cycle < HOLD_CREDIT_ON);
      if (cycle == FENCE_AT_1) fence_nodes = FENCE_1;
      if (cycle == FENCE_AT_2) fence_nodes = FENCE_2;
      fence_pre = fence_nodes[31:0];

      dir_slot  = -1;
      if (phase == 0 && cycle == 2) begin
        dir_slot = 5;
        start_job(5, 32'h7fff_ffff);
        job[5].owner_plan = -1;
      end else if (phase == 1 && cycle == 62) begin
        dir_slot = 6;
        start_job(6, 32'h0000_ffff);
      end else if (phase == 4 && cycle == HOLD_START) begin
        dir_slot = HOLD_SLOT;
        start_job(HOLD_SLOT, HOLD_TRK_VEC);
        job[HOLD_SLOT].sf_owner_valid = 1'b0;
      end else if (phase == 2 && $urandom_range(0, 99) < 6) begin
        automatic int s = $urandom_range(0, TRK_N - 1);
        if (!job[s].open && cycle >= idle_until[s] && !snp_trk_owed[s] && s != REUSE_SLOT) begin
          dir_slot = s;
          start_job(s, random_vec());
        end
      end
      if (dir_slot < 0 && phase == 2 && reuse_jobs < 5 && !job[REUSE_SLOT].open &&
          cycle >= idle_until[REUSE_SLOT] && !snp_trk_owed[REUSE_SLOT]) begin
        dir_slot = REUSE_SLOT;
        start_job(REUSE_SLOT, 32'd1 << REUSE_CORE);
        reuse_silent = reuse_jobs == 0;
        if (reuse_jobs == 1) reuse_first_at = cycle;
        reuse_gen.push_back(job[REUSE_SLOT].gen);
        reuse_jobs++;
      end
      dir_p4_snp_valid = (dir_slot >= 0);
      if (dir_p4_snp_valid) begin
        dir_p4_snp_htid = htid_of(dir_slot, job[dir_slot].gen);
        dir_p4_snp_opc = job[dir_slot].opc;
        dir_p4_snp_line = job[dir_slot].line;
        dir_p4_snp_vec = job[dir_slot].targets;
        dir_p4_snp_fwd_node = job[dir_slot].fwd_node;
        dir_p4_snp_fwd_txnid = job[dir_slot].fwd_txnid;
        dir_p4_snp_owner_valid = job[dir_slot].sf_owner_valid;
        dir_p4_snp_owner = job[dir_slot].sf_owner;
      end

      // Back-invalidation job: held until accepted
      if (sf_taken) sf_snp_job_valid = 1'b0;
      sf_taken = 1'b0;
      if (!sf_snp_job_valid) begin
        automatic int b = -1;
        if (phase == 1 && cycle == 62) b = 1;
        else if (phase == 4 && cycle == HOLD_START) b = HOLD_BI;
        else if (phase == 2 && $urandom_range(0, 99) < 2) b = $urandom_range(0, 7);
        if (b >= 0 && !job[TRK_N+b].open && cycle >= idle_until[TRK_N+b]) begin
          sf_snp_job_valid = 1'b1;
          sf_snp_job_bi = 3'(b);
          sf_snp_job_gen = job[TRK_N+b].gen + 2'd1;
          sf_snp_job_line = {$urandom, $urandom};
          sf_snp_job_vec = (phase == 1) ? 32'hffff_0000 : (phase == 4) ? HOLD_BI_VEC : random_vec();
          sf_snp_job_owner_valid = (phase == 4) ? 1'b0 : 1'($urandom_range(0, 1));
          sf_snp_job_owner = 5'($urandom);
        end
      end

      // Aborts
      if (phase == 2 && $urandom_range(0, 99) < 3) begin
        automatic int s = $urandom_range(0, TRK_N - 1);
        trk_snp_abort_valid = (s != dir_slot) && (s != REUSE_SLOT);
        trk_snp_abort_trk   = 6'(s);
      end
      if (phase == 4 && cycle == HOLD_ABORT) begin
        trk_snp_abort_valid = 1'b1;
        trk_snp_abort_trk = 6'(HOLD_SLOT);
        sf_snp_abort_valid = 1'b1;
        sf_snp_abort_bi = 3'(HOLD_BI);
      end
      if (cycle == reuse_abort_at) begin
        trk_snp_abort_valid = 1'b1;
        trk_snp_abort_trk = 6'(REUSE_SLOT);
        reuse_silent = 1'b0;
      end
      if (phase == 2 && $urandom_range(0, 99) < 2) begin
        sf_snp_abort_bi = 3'($urandom);
        sf_snp_abort_valid = !(sf_snp_job_valid && sf_snp_job_bi == sf_snp_abort_bi);
      end
      if ($urandom_range(0, 99) < 10) begin
        dir_p4_wbpend_dec_valid = 1'b1;
        dir_p4_wbpend_dec_node  = 5'($urandom);
      end

      // One response: the oldest due answer, else sometimes a stray
      begin
        automatic int pick = -1;
        automatic bit race = 1'b0;
        for (int i = 0; i < pending.size(); i++)
        if (pending[i].due <= cycle) begin
          pick = i;
          break;
        end
        if (phase == 4 && cycle == HOLD_ABORT) begin
          for (int i = 0; i < pending.size(); i++)
          if (pending[i].flit[34:26] == htid_of(HOLD_SLOT, job[HOLD_SLOT].gen)) begin
            pick = i;
            race = 1'b1;
            abort_race_sent++;
            break;
          end
        end
        if (pick >= 0 && (race || $urandom_range(0, 99) < 85)) begin
          ing_rsp_valid = 1'b1;
          ing_rsp_flit  = pending[pick].flit;
          pending.delete(pick);
          if (reuse_jobs == 1 && reuse_late_at < 0 && ing_rsp_flit[34:26] == htid_of(
                  REUSE_SLOT, reuse_gen[0]
              ))
            reuse_late_at = cycle;
        end else if (phase == 2 && $urandom_range(0, 99) < 5) begin
          ing_rsp_valid = 1'b1;
          ing_rsp_flit  = make_stray();
        end else ing_rsp_flit = 46'($urandom);
      end

      #1;

      // Model of the coming edge: egress, job accept, response, then aborts
      sent_last = snp_egr_valid && egr_snp_ready;
      if (snp_egr_valid && egr_snp_ready) check_flit(snp_egr_flit);
      if (sf_snp_job_valid && snp_sf_job_ready) begin
        automatic int s = TRK_N + sf_snp_job_bi;
        start_job(s, 32'd0);
        job[s].targets = sf_snp_job_vec;
        job[s].gen = sf_snp_job_gen;
        job[s].line = sf_snp_job_line;
        job[s].sf_owner_valid = sf_snp_job_owner_valid;
        job[s].sf_owner = sf_snp_job_owner;
        fence_answer(s, sf_snp_job_vec & fence_pre);
        job[s].finished = (job[s].answered == job[s].targets);
        sf_taken = 1'b1;
      end
      stray_now = 1'b0;
      inc_core  = -1;
      for (int s = 0; s < SLOT_N; s++) job[s].heard_new = '0;
      // Cores that the fence answers at this edge, seen before the response
      for (int s = 0; s < SLOT_N; s++) begin
        fence_due[s] = '0;
        if (job[s].open && !job[s].finished && !job[s].aborted)
          fence_due[s] = job[s].targets & ~job[s].answered & fence_pre;
      end
      if (ing_rsp_valid) stray_now = model_rsp(ing_rsp_flit);
      for (int s = 0; s < SLOT_N; s++) if (fence_due[s] != 0) fence_answer(s, fence_due[s]);
      // An aborted job never snoops a fenced core that it has not snooped yet
      for (int s = 0; s < SLOT_N; s++)
      if (job[s].open && job[s].aborted)
        job[s].skipped |= job[s].targets & ~job[s].sent & ~job[s].answered & fence_pre;
      if (stray_now) stray_expected++;
      stray_last = stray_now;
      stray_node_last = ing_rsp_flit[10:4];
      for (int s = 0; s < SLOT_N; s++) model_finish_check(s);
      if (trk_snp_abort_valid) begin
        automatic int s = trk_snp_abort_trk;
        if (job[s].open && !job[s].finished) begin
          if ($test$plusargs("trace")) $display("%0d abort %0d", cycle, s);
          job[s].finished = 1'b1;
          job[s].aborted  = 1'b1;
          aborts++;
        end
      end
      if (sf_snp_abort_valid) begin
        automatic int s = TRK_N + sf_snp_abort_bi;
        if (job[s].open && !job[s].finished) begin
          if ($test$plusargs("trace")) $display("%0d abort %0d", cycle, s);
          job[s].finished = 1'b1;
          job[s].aborted  = 1'b1;
          aborts++;
        end
      end
      // The count takes an answer at the edge after it, and an increment and a decrement of one
      // core at the same edge cancel
      if (!(inc_core_last >= 0 && dir_p4_wbpend_dec_valid &&
            inc_core_last == dir_p4_wbpend_dec_node)) begin
        if (inc_core_last >= 0 && wbpend[inc_core_last] < 15) wbpend[inc_core_last]++;
        if (dir_p4_wbpend_dec_valid && wbpend[dir_p4_wbpend_dec_node] > 0)
          wbpend[dir_p4_wbpend_dec_node]--;
      end
      inc_core_last = inc_core;
    end

    // Drain: stop new work and deliver every answer
    @(negedge clk);
    if (fanout_count != 31 || fanout_last - fanout_first != 30)
      fail($sformatf(
           "fan-out of 31 snoops took %0d cycles for %0d flits",
           fanout_last - fanout_first + 1,
           fanout_count
           ));
    if (alt_count < 32 || alt_breaks != 0)
      fail($sformatf("interleave: %0d flits, %0d repeats", alt_count, alt_breaks));
    if (stray_seen != stray_expected) fail("stray totals");
    if (snp_trk_owed != 0)
      fail($sformatf("tracker slots %h still owed after the drain", snp_trk_owed));
    if (reuse_jobs != 5 || reuse_gen[4] != reuse_gen[0])
      fail($sformatf("reuse slot ran %0d jobs, generations %p", reuse_jobs, reuse_gen));
    if (reuse_late_at < 0 || reuse_first_at <= reuse_late_at)
      fail($sformatf(
           "reuse slot started again at %0d, its late answer came at %0d",
           reuse_first_at,
           reuse_late_at
           ));
    if (pending.size() != 0) fail("answers left undelivered");
    for (int s = 0; s < SLOT_N; s++) if (job[s].open) fail($sformatf("slot %0d never reported", s));
    if (sf_snp_job_valid) fail("back-invalidation job never accepted");
    data_run_check();

    $display("snoops %0d, responses counted %0d, strays %0d, jobs reported %0d, aborts %0d", flits,
             counted, stray_seen, jobs_done, aborts);
    $display("fence: %0d cores answered by the engine, %0d reports with a fenced owner",
             fenced_answers, lost_reports);
    if (fenced_answers < 20 || lost_reports < 3) fail("fence traffic too thin");
    if (errors == 0 && jobs_done > 500 && counted > 2000) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
