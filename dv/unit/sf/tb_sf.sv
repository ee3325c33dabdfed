// Snoop filter unit testbench
module tb_sf;

  `include "vh_params.vh"

  localparam SET_W = 4;
  localparam TAG_W = VH_SLA_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam WAYS = 16;
  localparam TAG_POOL = 24;
  localparam RANDOM_OPS = 5000;
  localparam [4:0] SLICE = 5'd9;
  // Cycles from a back-invalidation timeout to the free of an entry with nothing else to wait for
  localparam BI_FREE_BOUND = 32;

  function automatic int secded_cw(int dw);
    int r = 1;
    while ((1 << r) < dw + r + 1) r++;
    return r + 1;
  endfunction

  localparam TD_W = TAG_W + 1;
  localparam TW_W = TD_W + secded_cw(TD_W);
  localparam SD_W = 40;
  localparam SW_W = SD_W + secded_cw(SD_W);
  localparam PD_W = 15;

  // Snoop engine behaviour
  localparam MODE_ANSWER = 0;
  localparam MODE_HOLD = 1;
  localparam MODE_TIMEOUT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic             trk_tick;
  logic [      3:0] cfg_bi_timeout;
  logic             dir_p1_valid;
  logic [      2:0] dir_p1_kind;
  logic [     36:0] dir_p1_sla;
  logic [     15:0] dir_p2_pin_sf;
  wire              sf_p3_hit;
  wire  [      3:0] sf_p3_way;
  wire  [      1:0] sf_p3_state;
  wire  [      4:0] sf_p3_owner;
  wire  [     31:0] sf_p3_sharers;
  wire              sf_p3_unconfirmed;
  wire              sf_p3_alloc_ok;
  wire              sf_p3_victim_valid;
  wire              sf_p3_bi_hit;
  wire              sf_p3_bi_full;
  wire              sf_p3_replay;
  logic             dir_p4_valid;
  logic [      2:0] dir_p4_kind;
  logic [     36:0] dir_p4_sla;
  logic [      2:0] dir_p4_bi;
  logic [      1:0] dir_p4_sf_op;
  logic [      1:0] dir_p4_sf_state;
  logic [      4:0] dir_p4_sf_owner;
  logic [     31:0] dir_p4_sf_sharers;
  logic             dir_p4_sf_unconfirmed;
  wire  [TAG_W-1:0] sf_p4_re_tag;
  logic             llt_p4_re_dirty;
  wire              sf_snp_job_valid;
  wire  [      2:0] sf_snp_job_bi;
  wire  [      1:0] sf_snp_job_gen;
  wire  [     41:0] sf_snp_job_line;
  wire  [     31:0] sf_snp_job_vec;
  wire              sf_snp_job_owner_valid;
  wire  [      4:0] sf_snp_job_owner;
  logic             snp_sf_job_ready;
  wire              sf_snp_abort_valid;
  wire  [      2:0] sf_snp_abort_bi;
  logic             snp_sf_done_valid;
  logic [      2:0] snp_sf_done_bi;
  logic             snp_sf_done_dhome;
  logic             snp_sf_done_pdirty;
  logic [     31:0] snp_sf_done_unanswered;
  logic [     31:0] snp_sf_done_owed;
  logic             snp_sf_late_valid;
  logic [      2:0] snp_sf_late_bi;
  logic [      1:0] snp_sf_late_gen;
  logic [      4:0] snp_sf_late_core;
  logic             snp_sf_late_dhome;
  logic             snp_sf_late_owed;
  logic [      2:0] ing_rsp_resp = 3'd0;
  logic             ing_rsp_wbpend = 1'b0;
  wire  [      7:0] sf_snp_owed_open;
  wire  [     15:0] sf_snp_owed_gen;
  wire  [     39:0] sf_snp_owed_core;
  wire              sf_dbuf_arm_valid;
  wire  [      2:0] sf_dbuf_arm_bi;
  wire  [      1:0] sf_dbuf_arm_gen;
  wire              sf_dbuf_close_valid;
  wire  [      2:0] sf_dbuf_close_bi;
  logic             dbuf_sf_done_valid;
  logic [      2:0] dbuf_sf_done_bi;
  logic             dbuf_sf_done_pdirty;
  logic             dbuf_sf_done_closed;
  logic             lld_wr_done_valid;
  logic [      6:0] lld_wr_done_buf;
  wire              sf_p0_req_valid;
  wire  [      2:0] sf_p0_req_kind;
  wire  [      2:0] sf_p0_req_bi;
  wire  [     36:0] sf_p0_req_sla;
  logic             trk_sf_p0_gnt;
  wire              sf_ev_valid;
  wire  [      4:0] sf_ev_class;
  wire  [     47:0] sf_ev_addr;
  wire  [      6:0] sf_ev_node;
  wire  [     15:0] sf_ev_info;
  wire  [     31:0] sf_ev_cnt;
  wire              sf_perf_evict;

  vh_sf #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_slice_idx(SLICE),
      .trk_tick(trk_tick),
      .cfg_bi_timeout(cfg_bi_timeout),
      .fence_nodes({8'd0, fence_cores}),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_set_tag_a(dir_p1_sla[SET_W-1:0]),
      .dir_p1_set_tag_b(dir_p1_sla[SET_W-1:0]),
      .dir_p1_set_state(dir_p1_sla[SET_W-1:0]),
      .dir_p1_set_fwd(dir_p1_sla[SET_W-1:0]),
      .dir_p2_pin_sf(dir_p2_pin_sf),
      .sf_p3_hit(sf_p3_hit),
      .sf_p3_way(sf_p3_way),
      .sf_p3_state(sf_p3_state),
      .sf_p3_owner(sf_p3_owner),
      .sf_p3_sharers(sf_p3_sharers),
      .sf_p3_unconfirmed(sf_p3_unconfirmed),
      .sf_p3_alloc_ok(sf_p3_alloc_ok),
      .sf_p3_victim_valid(sf_p3_victim_valid),
      .sf_p3_bi_hit(sf_p3_bi_hit),
      .sf_p3_bi_full(sf_p3_bi_full),
      .sf_p3_replay(sf_p3_replay),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_bi(dir_p4_bi),
      .dir_p4_sf_op(dir_p4_sf_op),
      .dir_p4_sf_state(dir_p4_sf_state),
      .dir_p4_sf_owner(dir_p4_sf_owner),
      .dir_p4_sf_sharers(dir_p4_sf_sharers),
      .dir_p4_sf_unconfirmed(dir_p4_sf_unconfirmed),
      .sf_p4_re_tag(sf_p4_re_tag),
      .llt_p4_re_dirty(llt_p4_re_dirty),
      .sf_snp_job_valid(sf_snp_job_valid),
      .sf_snp_job_bi(sf_snp_job_bi),
      .sf_snp_job_gen(sf_snp_job_gen),
      .sf_snp_job_line(sf_snp_job_line),
      .sf_snp_job_vec(sf_snp_job_vec),
      .sf_snp_job_owner_valid(sf_snp_job_owner_valid),
      .sf_snp_job_owner(sf_snp_job_owner),
      .snp_sf_job_ready(snp_sf_job_ready),
      .sf_snp_abort_valid(sf_snp_abort_valid),
      .sf_snp_abort_bi(sf_snp_abort_bi),
      .snp_sf_done_valid(snp_sf_done_valid),
      .snp_sf_done_bi(snp_sf_done_bi),
      .snp_sf_done_dhome(snp_sf_done_dhome),
      .snp_sf_done_pdirty(snp_sf_done_pdirty),
      .snp_sf_done_unanswered(snp_sf_done_unanswered),
      .snp_sf_done_owed(snp_sf_done_owed),
      .snp_sf_late_valid(snp_sf_late_valid),
      .snp_sf_late_bi(snp_sf_late_bi),
      .snp_sf_late_gen(snp_sf_late_gen),
      .snp_sf_late_core(snp_sf_late_core),
      .snp_sf_late_dhome(snp_sf_late_dhome),
      .snp_sf_late_owed(snp_sf_late_owed),
      .ing_rsp_resp(ing_rsp_resp),
      .ing_rsp_wbpend(ing_rsp_wbpend),
      .sf_snp_owed_open(sf_snp_owed_open),
      .sf_snp_owed_gen(sf_snp_owed_gen),
      .sf_snp_owed_core(sf_snp_owed_core),
      .dbuf_sf_owed_use('0),
      .dbuf_sf_owed_core('0),
      .sf_fence_owed(),
      .sf_dbuf_arm_valid(sf_dbuf_arm_valid),
      .sf_dbuf_arm_bi(sf_dbuf_arm_bi),
      .sf_dbuf_arm_gen(sf_dbuf_arm_gen),
      .sf_dbuf_close_valid(sf_dbuf_close_valid),
      .sf_dbuf_close_bi(sf_dbuf_close_bi),
      .dbuf_sf_done_valid(dbuf_sf_done_valid),
      .dbuf_sf_done_bi(dbuf_sf_done_bi),
      .dbuf_sf_done_pdirty(dbuf_sf_done_pdirty),
      .dbuf_sf_done_closed(dbuf_sf_done_closed),
      .lld_wr_done_valid(lld_wr_done_valid),
      .lld_wr_done_buf(lld_wr_done_buf),
      .sf_p0_req_valid(sf_p0_req_valid),
      .sf_p0_req_kind(sf_p0_req_kind),
      .sf_p0_req_bi(sf_p0_req_bi),
      .sf_p0_req_sla(sf_p0_req_sla),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .sf_ev_valid(sf_ev_valid),
      .sf_ev_class(sf_ev_class),
      .sf_ev_addr(sf_ev_addr),
      .sf_ev_node(sf_ev_node),
      .sf_ev_info(sf_ev_info),
      .sf_ev_cnt(sf_ev_cnt),
      .sf_perf_evict(sf_perf_evict),
      .snp_owner_ev_bi(3'd0),
      .sf_owner_ev_line()
  );

  // Reference model of the filter
  bit             m_valid  [SETS] [WAYS];
  bit [TAG_W-1:0] m_tag    [SETS] [WAYS];
  bit [      1:0] m_state  [SETS] [WAYS];
  bit [      4:0] m_owner  [SETS] [WAYS];
  bit [     31:0] m_sharers[SETS] [WAYS];
  bit             m_unconf [SETS] [WAYS];
  bit [ PD_W-1:0] m_plru   [SETS];

  // Reference model of the back-invalidation buffer
  localparam PH_INSERTED = 0;
  localparam PH_SNOOPING = 1;
  localparam PH_DONE = 2;
  localparam PH_PASS = 3;
  localparam PH_FILL = 4;
  localparam PH_RETIRING = 5;
  localparam PH_HOLD = 6;
  localparam PH_REPASS = 7;

  typedef struct {
    bit [36:0] sla;
    bit [31:0] vec;
    int bi;
    int gen;
    int phase;
    bit snp_done;
    bit dhome;
    bit data_done;
    bit clean;
    bit dirty;
    bit reinstall;
    bit expired;
    // Line buffer armed for the owner, buffer still waited for, owner said late that it sent
    // nothing, owner still silent after the job end, and close sent
    bit named;
    bit wait_data;
    bit own_clear;
    bit silent;
    bit closed;
    bit [1:0] own_state;
    bit [4:0] owner;
    bit [31:0] keep;
    int retire_at;
    int mode;
    int ins_cyc;
  } bient_t;

  bient_t bim[$];

  // Cores that still owe the SnpResp of an ended job, by entry and generation, with the cycle of
  // the last late answer. The snoop engine model sends the late answers unless told not to.
  typedef struct {
    int at;
    int bi;
    int gen;
    int core;
    bit dhome;
  } late_t;

  bit [31:0] m_owed[VH_BI_N][4];
  int m_owed_heard[VH_BI_N][4];
  late_t late_q[$];
  bit late_answers = 1;
  // Late answer of a silent owner: its delay after the job end when nonzero, and whether it says
  // that nothing went home
  int owner_late_at = 0;
  bit owner_late_clear = 0;
  // Data runs of the entries two drives back, which the buffer holds for a late answer now, and
  // whether the SnpResp fields driven one drive back keep a core listed
  bit [VH_BI_N-1:0] run_seen;
  bit [VH_BI_N-1:0] run_snap;
  bit late_keep;

  // Lines the LLC holds dirty, as the LLC tag stage would report them
  bit llc_dirty[bit [36:0]];

  // Pipeline slots: index 1 is P1, 4 is P4
  typedef struct {
    bit valid;
    bit [2:0] kind;
    bit [36:0] sla;
    bit [15:0] pin;
    bit [2:0] bi;
    bit [1:0] op;
    bit [1:0] state;
    bit [4:0] owner;
    bit [31:0] sharers;
    bit unconf;
    bit replayed;
    bit exp_replay;
    bit check_replay;
    bit ins;
    bit [36:0] ins_sla;
    bit [31:0] ins_vec;
    bit [1:0] ins_state;
    bit [4:0] ins_owner;
    bit forced;
    bit [1:0] f_state;
    bit [4:0] f_owner;
    bit [31:0] f_sharers;
    int way;
    bit reinstall;
    int re_bi;
    bit re_own;
    bit quiet;
  } op_t;

  op_t slot[1:4];
  op_t pending[$];

  // Scheduled completions
  typedef struct {
    int at;
    int bi;
    bit dhome;
    bit [31:0] unanswered;
  } snp_done_t;
  typedef struct {
    int at;
    int bi;
  } simple_t;

  snp_done_t snp_q[$];
  simple_t dbuf_q[$];
  simple_t lld_q[$];
  simple_t close_q[$];

  int cyc = 0;
  int errors = 0;
  int checked = 0;
  int snp_mode = MODE_ANSWER;
  int data_pct = 50;
  bit [31:0] timeout_keep = 32'd0;
  // Fenced cores; a fenced sharer left unanswered is not put back
  bit [31:0] fence_cores = 32'd0;
  bit timeout_dhome = 0;
  bit timeout_no_data = 0;
  bit timeout_data_uncounted = 0;
  // Data of a silent owner that comes after the job end
  bit timeout_late_data = 0;
  // The job report of a fenced owner promises data that is not dirty yet
  bit report_lost = 0;
  // A closed buffer had taken one dirty beat, so its other half is poisoned
  bit close_dirty = 0;
  int tick_period = 0;
  int ev_count[32];
  int ev_expect[32];
  int hits = 0;
  int victims = 0;
  int class_picks[4];
  int bi_full_seen = 0;
  int bi_hit_seen = 0;
  int bia_passes = 0;
  int jobs = 0;
  int aborts = 0;
  int closes = 0;
  int reinstalls = 0;
  int reinstall_passes = 0;
  bit [36:0] watch_sla = 0;
  int watch_bia = 0;
  int abort_delay = 25;
  int clean_pct = 0;
  int clean_seen = 0;
  bit gnt_block = 0;
  bit [15:0] bir_pin = 16'd0;
  int bir_grants[$];
  bit [36:0] last_job_sla;
  bit [31:0] last_job_vec;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 10) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endtask

  // Holders counted with the owner
  function automatic bit [31:0] m_holders(int set, int way);
    bit [31:0] h = m_sharers[set][way];
    if (m_state[set][way] == VH_SF_U || m_state[set][way] == VH_SF_O) h[m_owner[set][way]] = 1'b1;
    return h;
  endfunction

  function automatic int m_class(int set, int way);
    int n = $countones(m_holders(set, way));
    if (n == 0) return 0;
    if (n == 1) return 1;
    if (n <= 3) return 2;
    return 3;
  endfunction

  function automatic int m_hit_way(bit [36:0] sla);
    int set = int'(sla[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) if (m_valid[set][w] && m_tag[set][w] == sla[36:SET_W]) return w;
    return -1;
  endfunction

  // Pseudo-LRU as a heap of nodes: 1 sends the victim search to the upper half
  function automatic int m_plru_walk(bit [PD_W-1:0] tree, bit [15:0] cand);
    int node = 0;
    int lo = 0;
    int size = 16;
    while (size > 1) begin
      int half = size / 2;
      bit upper = tree[node];
      bit [15:0] upper_mask = ((16'd1 << half) - 1) << (lo + half);
      bit [15:0] lower_mask = ((16'd1 << half) - 1) << lo;
      if (upper && (cand & upper_mask) == 0) upper = 0;
      else if (!upper && (cand & lower_mask) == 0) upper = 1;
      if (upper) begin
        lo   = lo + half;
        node = 2 * node + 2;
      end else node = 2 * node + 1;
      size = half;
    end
    return lo;
  endfunction

  function automatic bit [PD_W-1:0] m_plru_use(bit [PD_W-1:0] tree, int way);
    int node = 0;
    int lo = 0;
    int size = 16;
    while (size > 1) begin
      int half = size / 2;
      bit upper = way >= lo + half;
      tree[node] = !upper;
      if (upper) begin
        lo   = lo + half;
        node = 2 * node + 2;
      end else node = 2 * node + 1;
      size = half;
    end
    return tree;
  endfunction

  // While the buffer offers no generation that nobody owes, only ways whose holders miss the
  // owed cores of the offered entry, or of the own slot of a holding entry in the set, are
  // candidates. The DUT compared them in P2, and the job check below catches a wrong compare.
  // With no such way every unpinned way is a candidate again.
  function automatic int m_victim(int set, bit [15:0] pin);
    bit [15:0] cand = 0;
    bit [15:0] fits = dut.u_bi.u_slot.offer_clean ? 16'hffff :
        (dut.u_pipe.p3_fits | dut.u_pipe.p3_own_fits);
    for (int w = 0; w < WAYS; w++) if (!pin[w] && !m_valid[set][w]) return w;
    if (pin == 16'hffff) return -1;
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < WAYS; w++) cand[w] = !pin[w] && m_class(set, w) == c && fits[w];
      if (cand != 0) return m_plru_walk(m_plru[set], cand);
    end
    for (int c = 0; c < 4; c++) begin
      for (int w = 0; w < WAYS; w++) cand[w] = !pin[w] && m_class(set, w) == c;
      if (cand != 0) return m_plru_walk(m_plru[set], cand);
    end
    return -1;
  endfunction

  // Back-invalidation model queries
  function automatic int bim_live();
    int n = 0;
    foreach (bim[i]) if (bim[i].phase != PH_RETIRING) n++;
    return n;
  endfunction

  function automatic int bim_find_bi(int bi);
    foreach (bim[i]) if (bim[i].bi == bi && bim[i].phase != PH_RETIRING) return i;
    return -1;
  endfunction

  function automatic int bim_match(bit [36:0] sla, bit live_only);
    foreach (bim[i]) if (bim[i].sla == sla && (!live_only || bim[i].phase != PH_RETIRING)) return i;
    return -1;
  endfunction

  // Entry whose unanswered cores go back into the filter with the next op in its set
  // The lowest-numbered entry goes first
  function automatic int bim_reinstall(int set);
    int pick = -1;
    foreach (bim[i])
    if (bim[i].reinstall && int'(bim[i].sla[SET_W-1:0]) == set &&
          (bim[i].phase == PH_DONE || bim[i].phase == PH_PASS || bim[i].phase == PH_FILL ||
           bim_idle(
            i
        )) && (pick < 0 || bim[i].bi < bim[pick].bi))
      pick = i;
    return pick;
  endfunction

  // Only the reinstall is left
  function automatic bit bim_idle(int i);
    return bim[i].phase == PH_HOLD || bim[i].phase == PH_REPASS;
  endfunction

  // A holding entry gives its slot to its own victim only with a generation whose owed cores
  // the victim does not list, as the DUT compared them in P2
  function automatic bit bim_own_ok(int i, int way);
    return bim_idle(i) && dut.u_bi.own_valid && int'(dut.u_bi.own_idx) == bim[i].bi &&
        dut.u_pipe.p3_own_fits[way];
  endfunction

  // A generation counts as free of owed cores a few cycles after its last late answer, once the
  // entry's offer has seen it
  function automatic bit gen_clean(int b, int g);
    return m_owed[b][g] == 0 && cyc - m_owed_heard[b][g] > 4;
  endfunction

  // Free entries with a generation nobody owes, less the inserts whose entry is not yet known
  function automatic int bim_clean_free();
    int n = 0;
    for (int b = 0; b < VH_BI_N; b++) begin
      bit held = 0;
      bit clean = 0;
      foreach (bim[i]) if (bim[i].bi == b) held = 1;
      for (int g = 0; g < 4; g++) if (gen_clean(b, g)) clean = 1;
      if (!held && clean) n++;
    end
    foreach (bim[i]) if (bim[i].bi < 0) n--;
    return n;
  endfunction

  // Predicts a reinstall carried by this op; returns 1 when it happens
  function automatic bit plan_reinstall(inout op_t op, input int set);
    int ri = bim_reinstall(set);
    int vw = m_victim(set, op.pin);
    if (ri < 0 || vw < 0) return 0;
    if (m_valid[set][vw] && sf_p3_bi_full && !bim_own_ok(ri, vw)) return 0;
    op.reinstall = 1;
    op.re_bi = bim[ri].bi;
    op.way = vw;
    if (m_valid[set][vw]) begin
      op.ins = 1;
      op.ins_sla = {m_tag[set][vw], SET_W'(set)};
      op.ins_vec = m_holders(set, vw);
      op.ins_state = m_state[set][vw];
      op.ins_owner = m_owner[set][vw];
      op.re_own = bim_own_ok(ri, vw);
    end
    return 1;
  endfunction

  // Puts the unanswered cores back, every one in the sharer vector. The evicted line's owner keeps
  // its state only when it stayed silent and sent no data.
  task automatic do_reinstall(op_t op);
    int i = bim_find_bi(op.re_bi);
    int set = int'(op.sla[SET_W-1:0]);
    bit [31:0] keep;
    if (i < 0) begin
      fail("reinstall for an entry the model does not hold");
      return;
    end
    keep = bim[i].keep;
    m_valid[set][op.way] = 1;
    m_tag[set][op.way] = bim[i].sla[36:SET_W];
    if (bim[i].own_state == VH_SF_S) begin
      m_state[set][op.way]   = VH_SF_S;
      m_owner[set][op.way]   = 0;
      m_sharers[set][op.way] = keep;
    end else begin
      m_state[set][op.way]   = bim[i].own_state;
      m_owner[set][op.way]   = bim[i].owner;
      m_sharers[set][op.way] = keep;
    end
    m_unconf[set][op.way] = keep != 0;
    m_plru[set] = m_plru_use(m_plru[set], op.way);
    bim[i].reinstall = 0;
    reinstalls++;
    if (bim_idle(i)) bim_retire(i);
  endtask

  function automatic bient_t bim_new(bit [36:0] sla, bit [31:0] vec, bit [1:0] state,
                                     bit [4:0] owner);
    bient_t e = '{default: 0};
    e.sla = sla;
    e.vec = vec;
    e.own_state = (state == VH_SF_U || state == VH_SF_O) ? state : VH_SF_S;
    e.named = e.own_state != VH_SF_S;
    e.owner = owner;
    e.bi = -1;
    e.mode = snp_mode;
    e.phase = PH_INSERTED;
    e.ins_cyc = cyc;
    return e;
  endfunction

  function automatic bit [31:0] owner_bit_of(int i);
    if (!bim[i].named) return 32'd0;
    return 32'd1 << bim[i].owner;
  endfunction

  function automatic void bim_retire(int i);
    bim[i].phase = PH_RETIRING;
    bim[i].retire_at = cyc + 3;
  endfunction

  // Random new state for an update or allocation
  task automatic random_state(inout op_t op);
    int k;
    op.sharers = 0;
    op.owner   = 5'($urandom_range(0, 31));
    case ($urandom_range(
        0, 2
    ))
      0: op.state = VH_SF_S;
      1: op.state = VH_SF_U;
      default: op.state = VH_SF_O;
    endcase
    if (op.state != VH_SF_U) begin
      case ($urandom_range(
          0, 3
      ))
        0: k = 1;
        1: k = $urandom_range(1, 3);
        2: k = $urandom_range(2, 6);
        default: k = $urandom_range(1, 32);
      endcase
      for (int n = 0; n < k; n++) op.sharers[$urandom_range(0, 31)] = 1'b1;
      if (op.state == VH_SF_O) op.sharers[op.owner] = 1'b0;
    end
    // Taken from bits already drawn, so the random stream of the other checks stays as it was
    op.unconf = op.owner[1:0] == 2'd3;
  endtask

  // P3 check of a request and the tracker decision
  task automatic check_p3(inout op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    int hw = m_hit_way(op.sla);
    int vw = m_victim(set, op.pin);
    bit alloc_ok = op.pin != 16'hffff;
    bit victim_valid = hw < 0 && alloc_ok && m_valid[set][vw];
    bit p4_ins = slot[4].valid && slot[4].ins;
    bit p4_add = p4_ins && !slot[4].re_own;
    int live = bim_live() + (p4_add ? 1 : 0);
    int all = bim.size() + (p4_add ? 1 : 0);
    bit in_bi_live = bim_match(op.sla, 1) >= 0 || (p4_ins && slot[4].ins_sla == op.sla);
    bit in_bi_any = bim_match(op.sla, 0) >= 0 || (p4_ins && slot[4].ins_sla == op.sla);

    if (op.kind == VH_OPK_INIT) return;
    checked++;

    // Buffer flags are timing-loose while entries retire
    if (sf_p3_bi_full && bim_clean_free() - (p4_add ? 1 : 0) > 0)
      fail($sformatf(
           "bi_full with %0d entries and %0d free with a clean generation", all, bim_clean_free()));
    if (!sf_p3_bi_full && live >= VH_BI_N) fail("bi_full missing");
    if (sf_p3_bi_hit && !in_bi_any) fail("bi_hit for a line not in the buffer");
    if (!sf_p3_bi_hit && in_bi_live) fail("bi_hit missing");
    if (sf_p3_bi_full) bi_full_seen++;
    if (sf_p3_bi_hit) bi_hit_seen++;

    if (op.check_replay && sf_p3_replay !== op.exp_replay)
      fail($sformatf("replay %b expected %b", sf_p3_replay, op.exp_replay));
    op.replayed = sf_p3_replay;
    op.op = VH_AOP_NOP;
    if (plan_reinstall(op, set)) begin
      if (!sf_p3_replay) fail("request carrying a reinstall not replayed");
      return;
    end
    if (sf_p3_replay) return;

    if (sf_p3_hit !== (hw >= 0)) fail($sformatf("hit %b expected way %0d", sf_p3_hit, hw));
    if (sf_p3_alloc_ok !== alloc_ok) fail("alloc_ok");
    if (hw >= 0) begin
      if (sf_p3_way !== hw[3:0]) fail("hit way");
      if (sf_p3_state !== m_state[set][hw] || sf_p3_owner !== m_owner[set][hw] ||
          sf_p3_sharers !== m_sharers[set][hw] || sf_p3_unconfirmed !== m_unconf[set][hw])
        fail($sformatf(
             "hit state %0d/%0d/%h expected %0d/%0d/%h",
             sf_p3_state,
             sf_p3_owner,
             sf_p3_sharers,
             m_state[set][hw],
             m_owner[set][hw],
             m_sharers[set][hw]
             ));
      if (sf_p3_victim_valid) fail("victim on hit");
    end else if (alloc_ok) begin
      if (sf_p3_way !== vw[3:0])
        fail($sformatf("victim way %0d expected %0d set %0d", sf_p3_way, vw, set));
      if (sf_p3_victim_valid !== victim_valid) fail("victim valid");
    end else if (sf_p3_victim_valid) fail("victim with every way pinned");

    if (op.kind != VH_OPK_REQ) return;

    // Tracker decision
    if (sf_p3_bi_hit) return;
    if (hw >= 0) begin
      hits++;
      op.way = hw;
      if (op.forced) begin
        op.op = VH_AOP_UPD;
        op.state = op.f_state;
        op.owner = op.f_owner;
        op.sharers = op.f_sharers;
        return;
      end
      if (op.quiet) return;
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: op.op = VH_AOP_NOP;
        3: op.op = VH_AOP_INV;
        4: begin
          op.op = VH_AOP_UPD;
          op.state = VH_SF_I;
          op.owner = 0;
          op.sharers = 0;
        end
        default: begin
          op.op = VH_AOP_UPD;
          random_state(op);
        end
      endcase
    end else if (alloc_ok && (!victim_valid || !sf_p3_bi_full)) begin
      op.way = vw;
      op.op  = VH_AOP_ALLOC;
      random_state(op);
      if (victim_valid) begin
        victims++;
        class_picks[m_class(set, vw)]++;
        op.ins = 1;
        op.ins_sla = {m_tag[set][vw], SET_W'(set)};
        op.ins_vec = m_holders(set, vw);
        op.ins_state = m_state[set][vw];
        op.ins_owner = m_owner[set][vw];
      end
    end
  endtask

  // P3 check of a BIA pass
  task automatic check_bia(inout op_t op);
    int i = bim_find_bi(op.bi);
    int set = int'(op.sla[SET_W-1:0]);
    op.replayed = sf_p3_replay;
    if (i < 0) begin
      fail("BIA pass for an entry the model does not hold");
      return;
    end
    if (!sf_p3_bi_hit) fail("BIA pass line not seen in the buffer");
    if (sf_p3_replay) fail("BIA pass replayed");
    void'(plan_reinstall(op, set));
  endtask

  // P3 check of a reinstall pass, which may find its entry already done
  task automatic check_bir(inout op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    op.replayed = sf_p3_replay;
    if (sf_p3_replay) fail("reinstall pass replayed");
    void'(plan_reinstall(op, set));
  endtask

  // Model update at P4
  task automatic apply_p4(op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    int i;
    if (op.kind == VH_OPK_INIT) begin
      for (int w = 0; w < WAYS; w++) begin
        m_valid[set][w]   = 0;
        m_state[set][w]   = 0;
        m_owner[set][w]   = 0;
        m_sharers[set][w] = 0;
      end
      m_plru[set] = 0;
      return;
    end

    if (op.ins) bim.push_back(bim_new(op.ins_sla, op.ins_vec, op.ins_state, op.ins_owner));

    if (op.reinstall) do_reinstall(op);

    if (op.kind == VH_OPK_BIR) begin
      i = bim_find_bi(op.bi);
      if (i >= 0 && bim[i].phase == PH_REPASS) bim[i].phase = PH_HOLD;
      return;
    end

    if (op.kind == VH_OPK_BIA) begin
      bia_passes++;
      if (op.sla == watch_sla) watch_bia++;
      i = bim_find_bi(op.bi);
      if (i < 0) return;
      bim[i].phase = PH_FILL;
      lld_q.push_back('{at: cyc + $urandom_range(1, 6), bi: op.bi});
      return;
    end

    if (op.replayed) return;
    case (op.op)
      VH_AOP_NOP:
      if (op.way >= 0 && m_hit_way(op.sla) >= 0) m_plru[set] = m_plru_use(m_plru[set], op.way);
      VH_AOP_UPD: begin
        if (op.state == VH_SF_I) begin
          m_valid[set][op.way]   = 0;
          m_state[set][op.way]   = 0;
          m_owner[set][op.way]   = 0;
          m_sharers[set][op.way] = 0;
        end else begin
          m_state[set][op.way]   = op.state;
          m_owner[set][op.way]   = op.owner;
          m_sharers[set][op.way] = op.sharers;
          m_unconf[set][op.way]  = op.unconf;
        end
        m_plru[set] = m_plru_use(m_plru[set], op.way);
      end
      VH_AOP_INV: begin
        m_valid[set][op.way]   = 0;
        m_state[set][op.way]   = 0;
        m_owner[set][op.way]   = 0;
        m_sharers[set][op.way] = 0;
      end
      VH_AOP_ALLOC: begin
        m_valid[set][op.way] = 1;
        m_tag[set][op.way] = op.sla[36:SET_W];
        m_state[set][op.way] = op.state;
        m_owner[set][op.way] = op.owner;
        m_sharers[set][op.way] = op.sharers;
        m_unconf[set][op.way] = op.unconf;
        m_plru[set] = m_plru_use(m_plru[set], op.way);
      end
      default: ;
    endcase
  endtask

  // Snoop engine, line buffers and tracker side of the buffer
  task automatic drive_env();
    snp_sf_done_valid = 0;
    snp_sf_late_valid = 0;
    snp_sf_late_owed = 0;
    dbuf_sf_done_valid = 0;
    lld_wr_done_valid = 0;
    trk_sf_p0_gnt = 0;
    run_seen = run_snap;
    run_snap = '0;
    foreach (bim[i])
      if (bim[i].phase == PH_SNOOPING && bim[i].snp_done && bim[i].dhome && bim[i].wait_data &&
        !bim[i].data_done)
        run_snap[bim[i].bi] = 1'b1;
    late_keep = ing_rsp_resp != 3'd0 || ing_rsp_wbpend;
    ing_rsp_resp = $urandom_range(0, 3) == 0 ? 3'($urandom_range(1, 4)) : 3'd0;
    ing_rsp_wbpend = $urandom_range(0, 3) == 0;
    snp_sf_job_ready = ($urandom_range(0, 3) != 0);
    trk_tick = (tick_period > 0) && (cyc % tick_period == 0);

    foreach (snp_q[k]) begin
      if (snp_q[k].at <= cyc) begin
        int i = bim_find_bi(snp_q[k].bi);
        snp_sf_done_valid = 1;
        snp_sf_done_bi = 3'(snp_q[k].bi);
        snp_sf_done_dhome = snp_q[k].dhome;
        snp_sf_done_pdirty = snp_q[k].dhome && !(i >= 0 && bim[i].clean) && !report_lost;
        snp_sf_done_unanswered = snp_q[k].unanswered;
        snp_sf_done_owed = snp_q[k].unanswered;
        // An owner left unanswered, silent or fenced, counts as having promised its data. The
        // timeout stands only while a core other than a fenced owner is unanswered.
        if (i >= 0) begin
          automatic bit [31:0] obit = owner_bit_of(i);
          automatic bit silent = (snp_q[k].unanswered & obit) != 0 && !bim[i].own_clear;
          automatic
          bit
          timed_out = bim[i].expired && (snp_q[k].unanswered & ~(fence_cores & obit)) != 0;
          m_owed[bim[i].bi][bim[i].gen] |= snp_q[k].unanswered;
          if (late_answers)
            for (int c = 0; c < 32; c++)
            if (snp_q[k].unanswered[c])
              late_q.push_back('{
                               at:
                               (
                               obit[c] && owner_late_at > 0
                               ) ?
                               cyc + owner_late_at
                               :
                               cyc
                               + $urandom_range(
                                   1, 40
                               ),
                               bi: bim[i].bi, gen: bim[i].gen, core: c,
                               dhome: !(obit[c] && owner_late_clear)});
          bim[i].dirty |= snp_sf_done_pdirty;
          bim[i].snp_done = 1;
          bim[i].dhome = snp_q[k].dhome || silent;
          bim[i].expired = timed_out;
          bim[i].wait_data = bim[i].dhome || (timed_out && !bim[i].named);
          bim[i].keep = snp_q[k].unanswered & ~(fence_cores & ~obit);
          bim[i].reinstall = timed_out && bim[i].keep != 0;
          bim[i].silent = silent;
          if (!silent) bim[i].own_state = VH_SF_S;
        end
        snp_q.delete(k);
        break;
      end
    end

    foreach (late_q[k]) begin
      if (late_q[k].at <= cyc) begin
        snp_sf_late_valid = 1;
        snp_sf_late_bi = 3'(late_q[k].bi);
        snp_sf_late_gen = 2'(late_q[k].gen);
        snp_sf_late_core = 5'(late_q[k].core);
        snp_sf_late_dhome = late_q[k].dhome;
        m_owed[late_q[k].bi][late_q[k].gen][late_q[k].core] = 1'b0;
        // A silent owner answering in its data run is not put back, and its word that nothing
        // went home ends the wait for its data
        foreach (bim[j]) begin
          if (bim[j].bi == late_q[k].bi && bim[j].gen == late_q[k].gen && bim[j].named &&
              bim[j].phase == PH_SNOOPING && int'(bim[j].owner) == late_q[k].core) begin
            if (!bim[j].snp_done) begin
              if (!late_q[k].dhome) bim[j].own_clear = 1;
            end else if (bim[j].silent) begin
              snp_sf_late_owed = 1;
              bim[j].silent = 0;
              bim[j].own_state = VH_SF_S;
              bim[j].keep[late_q[k].core] = 1'b0;
              bim[j].reinstall = bim[j].reinstall && bim[j].keep != 0;
              if (!late_q[k].dhome && !bim[j].closed && !bim[j].data_done) bim[j].wait_data = 0;
            end
          end
        end
        // Any other core answering in the data run leaves, unless its answer keeps it listed
        if (!snp_sf_late_owed && run_seen[late_q[k].bi] && !late_keep)
          foreach (bim[j])
          if (bim[j].bi == late_q[k].bi && bim[j].gen == late_q[k].gen &&
              bim[j].phase == PH_SNOOPING) begin
            bim[j].keep[late_q[k].core] = 1'b0;
            bim[j].reinstall = bim[j].reinstall && bim[j].keep != 0;
          end
        m_owed_heard[late_q[k].bi][late_q[k].gen] = cyc;
        late_q.delete(k);
        break;
      end
    end

    foreach (dbuf_q[k]) begin
      if (dbuf_q[k].at <= cyc) begin
        int i = bim_find_bi(dbuf_q[k].bi);
        dbuf_sf_done_valid = 1;
        dbuf_sf_done_bi = 3'(dbuf_q[k].bi);
        dbuf_sf_done_pdirty = !(i >= 0 && bim[i].clean);
        dbuf_sf_done_closed = 0;
        if (i >= 0) begin
          bim[i].data_done = 1;
          bim[i].dirty |= dbuf_sf_done_pdirty;
          if (dbuf_sf_done_pdirty) bim[i].own_state = VH_SF_S;
        end
        dbuf_q.delete(k);
        break;
      end
    end

    // A closed buffer reports done with its missing chunks poisoned and no dirtiness of its own
    if (!dbuf_sf_done_valid) begin
      foreach (close_q[k]) begin
        if (close_q[k].at <= cyc) begin
          int i = bim_find_bi(close_q[k].bi);
          dbuf_sf_done_valid = 1;
          dbuf_sf_done_bi = 3'(close_q[k].bi);
          dbuf_sf_done_pdirty = close_dirty;
          dbuf_sf_done_closed = 1;
          if (i >= 0) begin
            bim[i].data_done = 1;
            bim[i].dirty |= close_dirty || bim[i].dhome;
            if (close_dirty) bim[i].own_state = VH_SF_S;
          end
          close_q.delete(k);
          break;
        end
      end
    end

    foreach (lld_q[k]) begin
      if (lld_q[k].at <= cyc) begin
        int i = bim_find_bi(lld_q[k].bi);
        lld_wr_done_valid = 1;
        lld_wr_done_buf   = 7'(VH_BUF_BI_BASE + lld_q[k].bi);
        if (i < 0) fail("fill done for an entry the model does not hold");
        else if (bim[i].reinstall) bim[i].phase = PH_HOLD;
        else bim_retire(i);
        lld_q.delete(k);
        break;
      end
    end

    // Completion seen: the entry either wants a pass for dirty data or retires
    foreach (bim[i]) begin
      if (bim[i].phase == PH_SNOOPING && bim[i].snp_done && (!bim[i].wait_data || bim[i].data_done))
      begin
        if (bim[i].data_done && bim[i].dirty) bim[i].phase = PH_DONE;
        else if (bim[i].reinstall) bim[i].phase = PH_HOLD;
        else bim_retire(i);
      end
    end

    if (sf_p0_req_valid && !gnt_block && $urandom_range(0, 1) == 1) trk_sf_p0_gnt = 1;
  endtask

  task automatic sample_env();
    int i;
    // Job accepted at this edge
    if (sf_snp_job_valid && snp_sf_job_ready) begin
      bit [36:0] sla = sf_snp_job_line[41:5];
      jobs++;
      i = bim_match(sla, 1);
      if (sf_snp_job_line[4:0] !== (SLICE ^ fold(sla))) fail("job line low bits");
      if (i < 0) fail($sformatf("job for line %h not in the model", sla));
      else begin
        if (bim[i].bi != int'(sf_snp_job_bi)) fail("job index");
        if (bim[i].gen != int'(sf_snp_job_gen)) fail("job generation");
        if ((m_owed[bim[i].bi][bim[i].gen] & sf_snp_job_vec) != 0)
          fail($sformatf(
               "job of entry %0d generation %0d snoops cores %h that owe it",
               bim[i].bi,
               bim[i].gen,
               m_owed[bim[i].bi][bim[i].gen] & sf_snp_job_vec
               ));
        if (bim[i].vec !== sf_snp_job_vec)
          fail($sformatf("job vec %h expected %h", sf_snp_job_vec, bim[i].vec));
        if (bim[i].phase != PH_INSERTED) fail("job twice");
        bim[i].phase = PH_SNOOPING;
        last_job_sla = sla;
        last_job_vec = sf_snp_job_vec;
        if (bim[i].mode == MODE_ANSWER) begin
          bit dhome = $urandom_range(0, 99) < data_pct;
          // While the timer ticks for a timeout case, the other jobs answer well inside one
          // tick, because the model does not expect them to time out
          int at = cyc + (tick_period > 0 ? $urandom_range(1, 3) : $urandom_range(1, 12));
          // Some cores send clean data home, which needs no pass
          bim[i].clean = dhome && (clean_pct > 0) && ($urandom_range(0, 99) < clean_pct);
          if (bim[i].clean) clean_seen++;
          snp_q.push_back('{at: at, bi: int'(sf_snp_job_bi), dhome: dhome, unanswered: 0});
          if (dhome)
            dbuf_q.push_back('{at: at + $urandom_range(0, 8) - 4, bi: int'(sf_snp_job_bi)});
        end
      end
    end

    // Abort after a timeout
    if (sf_snp_abort_valid) begin
      aborts++;
      i = bim_find_bi(int'(sf_snp_abort_bi));
      if (i < 0) fail("abort for an entry the model does not hold");
      else begin
        if (bim[i].mode != MODE_TIMEOUT) fail("abort for an entry that was answered");
        bim[i].expired = 1;
        snp_q.push_back('{at: cyc + abort_delay, bi: bim[i].bi, dhome: timeout_dhome,
                        unanswered: timeout_keep & bim[i].vec});
        if (timeout_dhome && !timeout_no_data)
          dbuf_q.push_back('{at: cyc + abort_delay + 1, bi: bim[i].bi});
        // Data from a core whose SnpResp never counts, in the buffer before the job ends
        if (timeout_data_uncounted) dbuf_q.push_back('{at: cyc + 1, bi: bim[i].bi});
        if (timeout_late_data) dbuf_q.push_back('{at: cyc + abort_delay + 8, bi: bim[i].bi});
      end
    end

    // Close of a buffer still missing data
    if (sf_dbuf_close_valid) begin
      closes++;
      i = bim_find_bi(int'(sf_dbuf_close_bi));
      if (i < 0) fail("close for an entry the model does not hold");
      else begin
        if (!bim[i].snp_done || !bim[i].wait_data || bim[i].data_done)
          fail("close for an entry not missing data");
        bim[i].closed = 1;
        foreach (dbuf_q[k]) if (dbuf_q[k].bi == bim[i].bi) fail("close with data on its way");
        close_q.push_back('{at: cyc + $urandom_range(1, 4), bi: bim[i].bi});
      end
    end

    // Arm names the entry of the previous insert
    if (sf_dbuf_arm_valid) begin
      int found = 0;
      foreach (bim[k]) begin
        if (bim[k].bi < 0 && bim[k].ins_cyc == cyc - 1) begin
          if (bim_find_bi(int'(sf_dbuf_arm_bi)) >= 0) fail("arm of a busy entry");
          bim[k].bi  = int'(sf_dbuf_arm_bi);
          bim[k].gen = int'(sf_dbuf_arm_gen);
          found++;
        end
      end
      if (found != 1) fail($sformatf("arm matched %0d inserts", found));
    end else begin
      foreach (bim[k]) if (bim[k].bi < 0 && bim[k].ins_cyc < cyc) fail("insert without arm");
    end

    // Pass granted: the tracker sends it straight down the pipeline
    if (sf_p0_req_valid && trk_sf_p0_gnt) begin
      op_t op = '{default: 0};
      i = bim_find_bi(int'(sf_p0_req_bi));
      if (sf_p0_req_kind == VH_OPK_BIR) begin
        // The entry may have been reinstalled by another op while its request waited
        reinstall_passes++;
        if (i >= 0 && bim[i].phase == PH_HOLD) begin
          if (bim[i].sla !== sf_p0_req_sla) fail("reinstall request line");
          bim[i].phase = PH_REPASS;
        end
      end else if (sf_p0_req_kind != VH_OPK_BIA) begin
        fail($sformatf("pass request of kind %0d", sf_p0_req_kind));
      end else if (i < 0) begin
        fail("pass request for an entry the model does not hold");
      end else begin
        if (bim[i].phase != PH_DONE) fail($sformatf("pass request in phase %0d", bim[i].phase));
        if (bim[i].sla !== sf_p0_req_sla) fail("pass request line");
        bim[i].phase = PH_PASS;
      end
      op.valid = 1;
      op.kind = sf_p0_req_kind;
      op.sla = sf_p0_req_sla;
      op.bi = sf_p0_req_bi;
      op.way = -1;
      if (sf_p0_req_kind == VH_OPK_BIR) begin
        op.pin = bir_pin;
        bir_grants.push_back(cyc);
      end
      pending.push_front(op);
    end

    // Retired entries leave the model
    for (int k = bim.size() - 1; k >= 0; k--)
      if (bim[k].phase == PH_RETIRING && bim[k].retire_at <= cyc) bim.delete(k);
  endtask

  function automatic bit [4:0] fold(bit [36:0] sla);
    bit [39:0] padded = {3'd0, sla};
    bit [ 4:0] f = 0;
    for (int k = 0; k < 8; k++) f ^= padded[k*5+:5];
    return f;
  endfunction

  // One clock of the pipeline and its environment, run from a single process
  bit running = 0;

  always @(posedge clk) begin
    if (running) begin
      #1;
      cycle();
    end
  end

  // Tests wait here while the clock process does the work
  task automatic step();
    @(posedge clk);
    #3;
  endtask

  task automatic cycle();
    op_t cur;
    cyc++;
    slot[4] = slot[3];
    slot[3] = slot[2];
    slot[2] = slot[1];
    slot[1] = '{default: 0};
    if (pending.size() > 0) begin
      bit [SET_W-1:0] s = pending[0].sla[SET_W-1:0];
      bit busy = 0;
      for (int i = 2; i <= 4; i++) if (slot[i].valid && slot[i].sla[SET_W-1:0] == s) busy = 1;
      if (!busy) slot[1] = pending.pop_front();
    end

    dir_p1_valid = slot[1].valid;
    dir_p1_kind = slot[1].kind;
    dir_p1_sla = slot[1].sla;
    dir_p2_pin_sf = slot[2].valid ? slot[2].pin : 16'd0;
    dir_p4_valid = slot[4].valid;
    dir_p4_kind = slot[4].kind;
    dir_p4_sla = slot[4].sla;
    dir_p4_bi = slot[4].bi;
    dir_p4_sf_op = slot[4].valid ? slot[4].op : VH_AOP_NOP;
    dir_p4_sf_state = slot[4].state;
    dir_p4_sf_owner = slot[4].owner;
    dir_p4_sf_sharers = slot[4].sharers;
    dir_p4_sf_unconfirmed = slot[4].unconf;
    llt_p4_re_dirty = slot[4].valid && llc_dirty.exists({sf_p4_re_tag, slot[4].sla[SET_W-1:0]});
    drive_env();
    #1;
    if (slot[3].valid) begin
      cur = slot[3];
      if (cur.kind == VH_OPK_BIA) check_bia(cur);
      else if (cur.kind == VH_OPK_BIR) check_bir(cur);
      else check_p3(cur);
      slot[3] = cur;
    end
    if (slot[4].valid) apply_p4(slot[4]);
    sample_env();
  endtask

  task automatic drain_pipe();
    while (pending.size() > 0 || slot[1].valid || slot[2].valid || slot[3].valid || slot[4].valid)
      step();
    repeat (3) step();
  endtask

  task automatic drain_all();
    int guard = 0;
    drain_pipe();
    while ((bim.size() > 0 || pending.size() > 0 || snp_q.size() > 0 || dbuf_q.size() > 0 ||
            lld_q.size() > 0 || close_q.size() > 0 || late_q.size() > 0) && guard < 3000) begin
      step();
      guard++;
    end
    drain_pipe();
    foreach (bim[k])
      $display(
          "left: sla %h vec %h bi %0d phase %0d snp %b dhome %b data %b re %b keep %h dut state %0d",
          bim[k].sla,
          bim[k].vec,
          bim[k].bi,
          bim[k].phase,
          bim[k].snp_done,
          bim[k].dhome,
          bim[k].data_done,
          bim[k].reinstall,
          bim[k].keep,
          dut.u_bi.ent_state[bim[k].bi]
      );
    if (bim.size() > 0) fail($sformatf("buffer did not drain, %0d entries left", bim.size()));
    if (dut.u_bi.ent_busy != 0) fail("DUT buffer still busy after drain");
  endtask

  function automatic op_t make_op(bit [2:0] kind, bit [36:0] sla, bit [15:0] pin);
    op_t op = '{default: 0};
    op.valid = 1;
    op.kind  = kind;
    op.sla   = sla;
    op.pin   = pin;
    op.way   = -1;
    return op;
  endfunction

  function automatic bit [36:0] pool_sla(int set, int idx);
    return {TAG_W'(idx * 104729 + 11), SET_W'(set)};
  endfunction

  task automatic expect_replay(bit [36:0] sla, bit replay);
    op_t op = make_op(VH_OPK_REQ, sla, 16'd0);
    op.check_replay = 1;
    op.exp_replay = replay;
    op.quiet = 1;
    pending.push_back(op);
    drain_pipe();
  endtask

  // Event monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 32; c++) if (sf_ev_cnt[c]) ev_count[c]++;
      if (sf_ev_valid && !sf_ev_cnt[sf_ev_class]) fail("logged class not counted");
    end
  end

  // Logged back-invalidation timeouts
  typedef struct {
    int bi;
    bit [47:0] addr;
  } bi_log_t;
  bi_log_t bi_logged[$];

  always @(posedge clk)
    if (rst_n && sf_ev_valid && sf_ev_class == VH_EV_BI_TIMEOUT)
      bi_logged.push_back('{bi: int'(sf_ev_info[2:0]), addr: sf_ev_addr});

  // A back-invalidation record carries the entry in info[2:0] and 0 above it
  always @(posedge clk)
    if (rst_n && sf_ev_valid && (sf_ev_class == VH_EV_BI_TIMEOUT ||
        sf_ev_class == VH_EV_UNCONTAINED) && sf_ev_info[15:3] != 13'd0)
      fail($sformatf("back-invalidation record %0d with info %h", sf_ev_class, sf_ev_info));

  // Cycle of the last logged back-invalidation timeout
  int last_timeout_cyc = 0;
  always @(posedge clk) if (rst_n && sf_ev_cnt[VH_EV_BI_TIMEOUT]) last_timeout_cyc = cyc;

  // Cycles in which some entry waits for a silent owner's late answer
  int owed_open_cycles = 0;
  always @(posedge clk) if (rst_n && sf_snp_owed_open != 8'd0) owed_open_cycles++;

  // Waits for a DUT entry to free and, when asked, checks the bound from its timeout
  // Waits for a DUT entry to free, or to be taken again by the victim of its own reinstall, and
  // when asked checks the bound from its timeout
  task automatic wait_free(int bi, bit bounded);
    int n = 0;
    bit [1:0] gen = dut.u_bi.ent_gen[bi];
    while (dut.u_bi.ent_gen[bi] == gen && n < 2000) begin
      step();
      n++;
    end
    if (dut.u_bi.ent_gen[bi] == gen) fail("entry never freed");
    else if (bounded && cyc - last_timeout_cyc > BI_FREE_BOUND)
      fail($sformatf("entry freed %0d cycles after its timeout", cyc - last_timeout_cyc));
    else if (bounded)
      $display("reinstall: entry freed %0d cycles after its timeout", cyc - last_timeout_cyc);
    drain_pipe();
  endtask

  // A reinstalled line lists the unanswered cores, as sharers with no owner unless one is given
  task automatic check_reinstalled(bit [36:0] line, bit [31:0] keep, string where,
                                   bit [1:0] state = VH_SF_S, bit [4:0] owner = 0);
    int set = int'(line[SET_W-1:0]);
    int hw = m_hit_way(line);
    if (hw < 0) fail($sformatf("%s: reinstalled line missing", where));
    else if (m_state[set][hw] != state || m_sharers[set][hw] !== keep ||
             (state != VH_SF_S && m_owner[set][hw] != owner))
      fail($sformatf(
           "%s: reinstalled as %0d/%0d/%h, expected %0d/%0d holding %h",
           where,
           m_state[set][hw],
           m_owner[set][hw],
           m_sharers[set][hw],
           state,
           owner,
           keep
           ));
  endtask

  task automatic check_events(string where);
    for (int c = 0; c < 32; c++)
      if (ev_count[c] != ev_expect[c])
        fail($sformatf(
             "%s: event class %0d seen %0d expected %0d", where, c, ev_count[c], ev_expect[c]));
  endtask

  // Error injection into the RAM models
  task automatic flip_tag(int copy, int set, int way, int bit_idx);
    int pos = (way % 8) * TW_W + bit_idx;
    case ({
      copy[0], way >= 8
    })
      2'b00:   dut.g_tag_bank[0].u_tag_a.mem[set][pos] = ~dut.g_tag_bank[0].u_tag_a.mem[set][pos];
      2'b01:   dut.g_tag_bank[1].u_tag_a.mem[set][pos] = ~dut.g_tag_bank[1].u_tag_a.mem[set][pos];
      2'b10:   dut.g_tag_bank[0].u_tag_b.mem[set][pos] = ~dut.g_tag_bank[0].u_tag_b.mem[set][pos];
      default: dut.g_tag_bank[1].u_tag_b.mem[set][pos] = ~dut.g_tag_bank[1].u_tag_b.mem[set][pos];
    endcase
  endtask

  function automatic bit [TW_W-1:0] read_tag(int copy, int set, int way);
    int pos = (way % 8) * TW_W;
    case ({
      copy[0], way >= 8
    })
      2'b00:   return dut.g_tag_bank[0].u_tag_a.mem[set][pos+:TW_W];
      2'b01:   return dut.g_tag_bank[1].u_tag_a.mem[set][pos+:TW_W];
      2'b10:   return dut.g_tag_bank[0].u_tag_b.mem[set][pos+:TW_W];
      default: return dut.g_tag_bank[1].u_tag_b.mem[set][pos+:TW_W];
    endcase
  endfunction

  task automatic flip_state(int set, int way, int bit_idx);
    int pos = (way % 4) * SW_W + bit_idx;
    case (way / 4)
      0: dut.g_state_bank[0].u_state.mem[set][pos] = ~dut.g_state_bank[0].u_state.mem[set][pos];
      1: dut.g_state_bank[1].u_state.mem[set][pos] = ~dut.g_state_bank[1].u_state.mem[set][pos];
      2: dut.g_state_bank[2].u_state.mem[set][pos] = ~dut.g_state_bank[2].u_state.mem[set][pos];
      default:
      dut.g_state_bank[3].u_state.mem[set][pos] = ~dut.g_state_bank[3].u_state.mem[set][pos];
    endcase
  endtask

  task automatic flip_plru(int set, int bit_idx);
    dut.u_plru.mem[set][bit_idx] = ~dut.u_plru.mem[set][bit_idx];
  endtask

  function automatic int valid_way(int set, int skip);
    for (int w = 0; w < WAYS; w++) if (m_valid[set][w] && w != skip) return w;
    return -1;
  endfunction

  function automatic bit [36:0] way_sla(int set, int way);
    return {m_tag[set][way], SET_W'(set)};
  endfunction

  // Miss into a full set, forcing a victim
  task automatic force_victim(int set, int salt, bit [15:0] pin = 16'd0);
    op_t op = make_op(VH_OPK_REQ, pool_sla(set, 5000 + salt), pin);
    pending.push_back(op);
    drain_pipe();
  endtask

  function automatic int valid_count(int set);
    int n = 0;
    for (int w = 0; w < WAYS; w++) n += int'(m_valid[set][w]);
    return n;
  endfunction

  task automatic fill_set(int set);
    int salt = 7000;
    while (valid_count(
        set
    ) < WAYS) begin
      op_t op = make_op(VH_OPK_REQ, pool_sla(set, salt++), 16'd0);
      pending.push_back(op);
      drain_pipe();
    end
  endtask

  // Every line of the set forced to one SF state, owner and sharers
  task automatic force_lines(int set, bit [1:0] state, bit [4:0] owner, bit [31:0] sharers);
    for (int w = 0; w < WAYS; w++) begin
      automatic op_t op = make_op(VH_OPK_REQ, {m_tag[set][w], SET_W'(set)}, 16'd0);
      op.forced = 1;
      op.f_state = state;
      op.f_owner = owner;
      op.f_sharers = sharers;
      pending.push_back(op);
    end
    drain_pipe();
  endtask

  // Forced victim whose snoops are answered from here on. With watch set, its LLC writes are
  // counted in watch_bia.
  task automatic take_victim(input int set, input int salt, input bit watch, output bit [36:0] line,
                             output bit [31:0] holders, output bit [1:0] state,
                             output bit [4:0] owner);
    force_victim(set, salt);
    snp_mode = MODE_ANSWER;
    line = bim[bim.size()-1].sla;
    if (watch) begin
      watch_sla = line;
      watch_bia = 0;
    end
    holders = bim[bim.size()-1].vec;
    state   = bim[bim.size()-1].own_state;
    owner   = bim[bim.size()-1].owner;
  endtask

  initial begin
    repeat (600000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    int set;
    int way;
    int w2;
    bit [TW_W-1:0] saved_word;
    bit [36:0] line;
    bit [31:0] holders;
    bit [1:0] ev_state;
    bit [4:0] ev_owner;
    int open_start;

    trk_tick = 0;
    cfg_bi_timeout = 4'hf;
    dir_p1_valid = 0;
    dir_p1_kind = 0;
    dir_p1_sla = 0;
    dir_p2_pin_sf = 0;
    dir_p4_valid = 0;
    dir_p4_kind = 0;
    dir_p4_sla = 0;
    dir_p4_bi = 0;
    dir_p4_sf_op = 0;
    dir_p4_sf_state = 0;
    dir_p4_sf_owner = 0;
    dir_p4_sf_sharers = 0;
    dir_p4_sf_unconfirmed = 0;
    llt_p4_re_dirty = 0;
    snp_sf_job_ready = 0;
    snp_sf_done_valid = 0;
    snp_sf_done_bi = 0;
    snp_sf_done_dhome = 0;
    snp_sf_done_pdirty = 0;
    snp_sf_done_unanswered = 0;
    snp_sf_done_owed = 0;
    snp_sf_late_valid = 0;
    snp_sf_late_bi = 0;
    snp_sf_late_gen = 0;
    snp_sf_late_core = 0;
    snp_sf_late_dhome = 1;
    snp_sf_late_owed = 0;
    dbuf_sf_done_valid = 0;
    dbuf_sf_done_bi = 0;
    dbuf_sf_done_pdirty = 0;
    dbuf_sf_done_closed = 0;
    lld_wr_done_valid = 0;
    lld_wr_done_buf = 0;
    trk_sf_p0_gnt = 0;
    for (int i = 1; i <= 4; i++) slot[i] = '{default: 0};
    void'($urandom(32'd4242));
    repeat (3) @(posedge clk);
    rst_n   = 1;
    running = 1;

    // Initialization
    for (int s = 0; s < SETS; s++)
    pending.push_back(make_op(VH_OPK_INIT, {TAG_W'(0), SET_W'(s)}, 0));
    drain_pipe();
    check_events("init");

    // Random traffic with pins, victims and back-invalidations
    for (int n = 0; n < RANDOM_OPS; n++) begin
      automatic int s = $urandom_range(0, SETS - 1);
      automatic bit [15:0] pin = 0;
      case ($urandom_range(
          0, 11
      ))
        0: pin = 16'hffff;
        1, 2, 3: for (int w = 0; w < WAYS; w++) pin[w] = ($urandom_range(0, 3) == 0);
        4: pin = 16'hffff & ~(16'd1 << $urandom_range(0, 15));
        default: pin = 0;
      endcase
      pending.push_back(make_op(VH_OPK_REQ, pool_sla(s, $urandom_range(0, TAG_POOL - 1)), pin));
      if ($urandom_range(0, 2) == 0) step();
    end
    drain_all();
    check_events("random");
    $display("random: %0d ops checked, %0d hits, %0d victims, classes %0d/%0d/%0d/%0d", checked,
             hits, victims, class_picks[0], class_picks[1], class_picks[2], class_picks[3]);
    $display("random: %0d jobs, %0d BIA passes, bi_full seen %0d, bi_hit seen %0d", jobs,
             bia_passes, bi_full_seen, bi_hit_seen);
    if (victims < 200 || class_picks[1] < 10 || class_picks[3] < 10 || bia_passes < 20 ||
        bi_full_seen < 5 || bi_hit_seen < 5)
      fail("random traffic too thin");

    // Eight held back-invalidations fill the buffer
    snp_mode = MODE_HOLD;
    fill_set(2);
    for (int k = 0; k < VH_BI_N; k++) force_victim(2, k);
    repeat (4) step();
    if (bim_live() != VH_BI_N) fail($sformatf("model holds %0d entries", bim_live()));
    pending.push_back(make_op(VH_OPK_REQ, pool_sla(2, 6000), 16'd0));
    drain_pipe();
    if (!dut.sf_p3_bi_full) fail("buffer not full");

    // A lost state word waits for a free entry
    set = 3;
    fill_set(set);
    way = valid_way(set, -1);
    line = way_sla(set, way);
    holders = m_holders(set, way);
    flip_state(set, way, 4);
    flip_state(set, way, 20);
    expect_replay(line, 1);
    check_events("state UE with a full buffer");

    // Release the held entries
    snp_mode = MODE_ANSWER;
    foreach (bim[k]) begin
      if (bim[k].phase == PH_SNOOPING && bim[k].mode == MODE_HOLD)
        snp_q.push_back('{at: cyc + k + 1, bi: bim[k].bi, dhome: 0, unanswered: 0});
      bim[k].mode = MODE_ANSWER;
    end
    drain_all();

    // Now the lost state word becomes an all-core back-invalidation and the way is freed
    begin
      automatic op_t op = make_op(VH_OPK_REQ, line, 16'd0);
      op.check_replay = 1;
      op.exp_replay = 1;
      op.ins = 1;
      op.ins_sla = line;
      op.ins_vec = 32'hffff_ffff;
      op.ins_state = VH_SF_S;
      pending.push_back(op);
      drain_pipe();
    end
    ev_expect[VH_EV_SF_UE_STATE]++;
    check_events("state UE recovered");
    repeat (4) step();
    if (last_job_sla !== line || last_job_vec !== 32'hffff_ffff) fail("all-core job missing");
    m_valid[set][way]   = 0;
    m_state[set][way]   = 0;
    m_owner[set][way]   = 0;
    m_sharers[set][way] = 0;
    drain_all();
    pending.push_back(make_op(VH_OPK_REQ, line, 16'd0));
    drain_all();

    // Correctable tag error in copy A
    set = 4;
    fill_set(set);
    way = valid_way(set, -1);
    saved_word = read_tag(0, set, way);
    flip_tag(0, set, way, 3);
    expect_replay(way_sla(set, way), 0);
    ev_expect[VH_EV_SF_CE]++;
    check_events("tag CE");
    if (read_tag(0, set, way) !== saved_word) fail("tag CE not written back");

    // Copy A lost, rebuilt from copy B
    flip_tag(0, set, way, 1);
    flip_tag(0, set, way, 6);
    expect_replay(way_sla(set, way), 0);
    ev_expect[VH_EV_SF_CE]++;
    check_events("tag copy rebuilt");
    if (read_tag(0, set, way) !== saved_word) fail("tag copy not rebuilt");

    // Both copies lost: the way is invalidated and the error is uncontained
    w2 = valid_way(set, way);
    flip_tag(0, set, w2, 2);
    flip_tag(0, set, w2, 9);
    flip_tag(1, set, w2, 4);
    flip_tag(1, set, w2, 11);
    expect_replay(way_sla(set, way), 1);
    ev_expect[VH_EV_SF_UE_TAG]++;
    ev_expect[VH_EV_UNCONTAINED]++;
    check_events("tag UE");
    m_valid[set][w2]   = 0;
    m_state[set][w2]   = 0;
    m_owner[set][w2]   = 0;
    m_sharers[set][w2] = 0;
    expect_replay(way_sla(set, way), 0);

    // Correctable state word and pseudo-LRU errors
    flip_state(set, way, 33);
    expect_replay(way_sla(set, way), 0);
    ev_expect[VH_EV_SF_CE]++;
    check_events("state CE");
    flip_plru(set, 2);
    expect_replay(way_sla(set, way), 0);
    ev_expect[VH_EV_REPL_ECC]++;
    check_events("plru CE");
    drain_all();

    // Timed-out back-invalidation without data, set otherwise idle, at the smallest limit a write
    // stores: the entry puts the unanswered cores back with a pass of its own and frees within
    // the bound
    cfg_bi_timeout = 4'd3;
    tick_period = 10;
    snp_mode = MODE_TIMEOUT;
    set = 5;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h0000_0611);
    timeout_dhome = 0;
    timeout_keep = 32'hffff_ffff;
    aborts = 0;
    abort_delay = 2;
    take_victim(set, 100, 0, line, holders, ev_state, ev_owner);
    wait_free(bim[bim.size()-1].bi, 1);
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("timeout without data");
    if (aborts != 1) fail("no abort after timeout");
    if (reinstall_passes == 0) fail("no reinstall pass");
    if (m_hit_way(line) < 0) fail("reinstalled line missing from the model");
    else if (m_holders(set, m_hit_way(line)) !== holders) fail("reinstalled holders");
    expect_replay(line, 0);
    check_reinstalled(line, holders, "nothing home, line not in the LLC");
    drain_all();

    // A fenced sharer that did not answer stays out, and the other silent sharer goes back
    snp_mode = MODE_TIMEOUT;
    set = 9;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h0000_0300);
    take_victim(set, 120, 0, line, holders, ev_state, ev_owner);
    fence_cores = 32'h0000_0100;
    wait_free(bim[bim.size()-1].bi, 1);
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("timeout with a fenced sharer");
    if (holders !== 32'h0000_0300) fail("victim of the fenced-sharer case has other holders");
    else if (m_hit_way(line) < 0) fail("reinstalled line with a fenced sharer missing");
    else if (m_holders(set, m_hit_way(line)) !== 32'h0000_0200) fail("fenced sharer put back");
    expect_replay(line, 0);
    fence_cores = 32'd0;
    drain_all();

    // A timeout with the LLC holding the line dirty: the cores go back as sharers with no owner
    snp_mode = MODE_TIMEOUT;
    set = 8;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h0010_0040);
    take_victim(set, 150, 0, line, holders, ev_state, ev_owner);
    llc_dirty[line] = 1;
    wait_free(bim[bim.size()-1].bi, 1);
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("timeout beside a dirty LLC copy");
    expect_replay(line, 0);
    check_reinstalled(line, holders, "nothing home, line dirty in the LLC");
    drain_all();

    // The same with the pass held back: a request in the set carries the reinstall and is
    // replayed, and the pass that follows finds nothing left to do
    snp_mode = MODE_TIMEOUT;
    set = 10;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h8000_0001);
    gnt_block = 1;
    take_victim(set, 400, 0, line, holders, ev_state, ev_owner);
    way = bim[bim.size()-1].bi;
    for (int n = 0; n < 400 && !(sf_p0_req_valid && sf_p0_req_kind == VH_OPK_BIR); n++) step();
    if (!sf_p0_req_valid) fail("no reinstall request");
    expect_replay(line, 1);
    if (dut.u_bi.ent_busy[way] || !sf_p0_req_valid) fail("entry not freed under its request");
    gnt_block = 0;
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("reinstall by a request");
    if (m_hit_way(line) < 0 || m_holders(set, m_hit_way(line)) !== holders)
      fail("reinstall by a request");
    expect_replay(line, 0);
    check_reinstalled(line, holders, "reinstall by a request");

    // A request for another line of the set carries a reinstall beside a dirty LLC copy
    snp_mode = MODE_TIMEOUT;
    set = 1;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h0000_0003);
    gnt_block = 1;
    take_victim(set, 450, 0, line, holders, ev_state, ev_owner);
    way = bim[bim.size()-1].bi;
    llc_dirty[line] = 1;
    for (int n = 0; n < 400 && !(sf_p0_req_valid && sf_p0_req_kind == VH_OPK_BIR); n++) step();
    if (!sf_p0_req_valid) fail("no reinstall request");
    expect_replay(pool_sla(set, 7000), 1);
    if (dut.u_bi.ent_busy[way]) fail("entry not freed under its request");
    gnt_block = 0;
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("reinstall beside a dirty LLC copy by a request");
    expect_replay(line, 0);
    check_reinstalled(line, holders, "reinstall beside a dirty LLC copy by a request");

    // A holding entry in a full buffer hands its own slot to the victim of its reinstall
    snp_mode = MODE_TIMEOUT;
    set = 11;
    fill_set(set);
    force_lines(set, VH_SF_S, 5'd0, 32'h0000_4000);
    gnt_block = 1;
    take_victim(set, 500, 0, line, holders, ev_state, ev_owner);
    way = bim[bim.size()-1].bi;
    for (int n = 0; n < 400 && !(sf_p0_req_valid && sf_p0_req_kind == VH_OPK_BIR); n++) step();
    tick_period = 0;
    snp_mode = MODE_HOLD;
    fill_set(12);
    for (int k = 0; k < VH_BI_N - 1; k++) force_victim(12, 600 + k);
    repeat (4) step();
    if (dut.u_bi.ent_busy != 8'hff) fail("buffer not full for the own-slot case");
    snp_mode  = MODE_ANSWER;
    gnt_block = 0;
    for (int n = 0; n < 40 && (bim_find_bi(way) < 0 || bim[bim_find_bi(way)].sla == line); n++)
    step();
    if (bim_find_bi(way) < 0 || bim[bim_find_bi(way)].sla == line)
      fail("victim did not take the holding entry");
    if (m_hit_way(line) < 0 || m_holders(set, m_hit_way(line)) !== holders)
      fail("reinstall into a full buffer");
    foreach (bim[k]) begin
      if (bim[k].phase == PH_SNOOPING && bim[k].mode == MODE_HOLD)
        snp_q.push_back('{at: cyc + k + 1, bi: bim[k].bi, dhome: 0, unanswered: 0});
      bim[k].mode = MODE_ANSWER;
    end
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("reinstall into a full buffer");
    tick_period = 10;

    // Timed-out back-invalidation with dirty data from one core and another core silent: the
    // BIA pass that fills the LLC also carries the reinstall
    snp_mode = MODE_TIMEOUT;
    set = 6;
    fill_set(set);
    timeout_dhome = 1;
    aborts = 0;
    take_victim(set, 200, 0, line, holders, ev_state, ev_owner);
    timeout_keep = holders & ~(holders - 32'd1);
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("timeout with data");
    if (aborts != 1) fail("no abort after timeout");
    tick_period = 0;
    if (m_hit_way(line) < 0) fail("reinstalled line missing from the model");
    else if (m_holders(set, m_hit_way(line)) !== timeout_keep) fail("reinstalled holders");
    expect_replay(line, 0);
    check_reinstalled(line, timeout_keep, "dirty data home");
    drain_all();

    // Data promised home never arrives: the second timeout closes the line buffer, which fills the
    // missing chunks poisoned, and the line goes to the LLC before the reinstall
    tick_period = 10;
    snp_mode = MODE_TIMEOUT;
    set = 7;
    fill_set(set);
    timeout_dhome = 1;
    timeout_no_data = 1;
    timeout_keep = 32'hffff_ffff;
    aborts = 0;
    closes = 0;
    owner_late_at = 200;
    take_victim(set, 300, 1, line, holders, ev_state, ev_owner);
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    ev_expect[VH_EV_UNCONTAINED]++;
    check_events("timeout with lost data");
    if (closes != 1) fail($sformatf("%0d closes for one lost line", closes));
    if (watch_bia != 1) fail($sformatf("closed line written to the LLC %0d times", watch_bia));
    if (m_hit_way(line) < 0 || m_holders(set, m_hit_way(line)) !== holders)
      fail("reinstall after lost data");
    expect_replay(line, 0);
    check_reinstalled(line, holders, "data promised home and lost", ev_state, ev_owner);
    owner_late_at = 0;
    tick_period = 0;
    timeout_no_data = 0;
    abort_delay = 25;

    // Silent owner in O with a silent sharer. The owner counts as having promised its data, and
    // the entry waits once more for it. It never comes, so the close fills the line with poison,
    // the line goes into the LLC, and the owner goes back as owner beside the sharer.
    tick_period = 10;
    set = 2;
    fill_set(set);
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    timeout_dhome = 0;
    timeout_keep = 32'hffff_ffff;
    abort_delay = 2;
    closes = 0;
    owner_late_at = 200;
    take_victim(set, 1000, 1, line, holders, ev_state, ev_owner);
    if (holders !== ((32'd1 << 20) | (32'd1 << 3)) || bim[bim.size()-1].own_state != VH_SF_O)
      fail("victim is not the forced O line");
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    ev_expect[VH_EV_UNCONTAINED]++;
    check_events("silent owner, data never comes");
    if (closes != 1) fail($sformatf("%0d closes for a silent owner's lost data", closes));
    if (watch_bia != 1)
      fail($sformatf("silent owner's line written to the LLC %0d times", watch_bia));
    expect_replay(line, 0);
    check_reinstalled(line, holders, "silent owner, data never comes", VH_SF_O, 5'd20);
    owner_late_at = 0;

    // The silent owner's data comes after the job end: the line goes into the LLC unpoisoned
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    timeout_late_data = 1;
    closes = 0;
    take_victim(set, 1001, 1, line, holders, ev_state, ev_owner);
    drain_all();
    timeout_late_data = 0;
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("silent owner, late data");
    if (closes != 0) fail($sformatf("%0d closes before a silent owner's late data", closes));
    if (watch_bia != 1) fail($sformatf("silent owner's late data written %0d times", watch_bia));
    expect_replay(line, 0);
    check_reinstalled(line, holders, "silent owner, late data");

    // The silent owner answers late that it sent nothing home: the wait ends without a close,
    // and only the sharer goes back
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    owner_late_at = 6;
    owner_late_clear = 1;
    closes = 0;
    take_victim(set, 1002, 1, line, holders, ev_state, ev_owner);
    wait_free(bim[bim.size()-1].bi, 1);
    drain_all();
    owner_late_at = 0;
    owner_late_clear = 0;
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("silent owner, late answer without data");
    if (closes != 0) fail($sformatf("%0d closes after the owner said no data", closes));
    if (watch_bia != 0) fail("line written to the LLC after the owner said no data");
    expect_replay(line, 0);
    check_reinstalled(line, 32'd1 << 3, "silent owner, late answer without data");

    // The silent owner answers late with data in its run. The entry waits for the owner's
    // answer only while the run is open, the data goes into the LLC, and only the sharer goes
    // back.
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    timeout_late_data = 1;
    owner_late_at = 4;
    closes = 0;
    take_victim(set, 1007, 1, line, holders, ev_state, ev_owner);
    open_start = owed_open_cycles;
    drain_all();
    timeout_late_data = 0;
    owner_late_at = 0;
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("silent owner, late answer and data");
    if (owed_open_cycles - open_start < 4 || owed_open_cycles - open_start > 6)
      fail($sformatf(
           "owner's run shown open %0d cycles for an answer 4 cycles after the job end",
           owed_open_cycles - open_start
           ));
    if (closes != 0) fail($sformatf("%0d closes before a silent owner's late data", closes));
    if (watch_bia != 1) fail($sformatf("silent owner's late data written %0d times", watch_bia));
    expect_replay(line, 0);
    check_reinstalled(line, 32'd1 << 3, "silent owner, late answer and data");

    // The owner answers in time without data and the sharer is silent: nothing is owed by the
    // owner, so the buffer is neither waited for nor closed
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    timeout_keep = 32'd1 << 3;
    closes = 0;
    take_victim(set, 1003, 1, line, holders, ev_state, ev_owner);
    wait_free(bim[bim.size()-1].bi, 1);
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("owner answered, sharer silent");
    if (closes != 0) fail($sformatf("%0d closes of a buffer the owner owes nothing to", closes));
    if (watch_bia != 0) fail("line written to the LLC without data");
    expect_replay(line, 0);
    check_reinstalled(line, 32'd1 << 3, "owner answered, sharer silent");

    // Every core answers after the timer ran out but before the abort reached the job: the
    // answers cancel the timeout, so nothing is logged, closed or put back
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    snp_mode = MODE_TIMEOUT;
    timeout_keep = 32'd0;
    closes = 0;
    aborts = 0;
    take_victim(set, 1004, 0, line, holders, ev_state, ev_owner);
    drain_all();
    check_events("answers taken before the abort");
    if (aborts != 1) fail("no abort for the late job");
    if (closes != 0) fail($sformatf("%0d closes after every core answered", closes));
    if (m_hit_way(line) >= 0) fail("line put back after every core answered");

    // The owner is fenced while the job waits. It counts as having promised its data, the close
    // fills the line with poison and the line goes into the LLC, without the owner put back.
    force_lines(set, VH_SF_O, 5'd20, 32'd1 << 3);
    tick_period = 0;
    snp_mode = MODE_HOLD;
    closes = 0;
    take_victim(set, 1005, 1, line, holders, ev_state, ev_owner);
    for (int n = 0; n < 100 && bim[bim.size()-1].phase != PH_SNOOPING; n++) step();
    fence_cores = 32'd1 << 20;
    report_lost = 1;
    bim[bim.size()-1].mode = MODE_ANSWER;
    snp_q.push_back('{at: cyc + 2, bi: bim[bim.size()-1].bi, dhome: 1, unanswered: 32'd1 << 20
                    });
    tick_period = 10;
    drain_all();
    report_lost = 0;
    fence_cores = 32'd0;
    ev_expect[VH_EV_BI_TIMEOUT]++;
    ev_expect[VH_EV_UNCONTAINED]++;
    check_events("fenced owner");
    if (closes != 1) fail($sformatf("%0d closes for a fenced owner's line", closes));
    if (watch_bia != 1)
      fail($sformatf("fenced owner's line written to the LLC %0d times", watch_bia));
    if (m_hit_way(line) >= 0) fail("fenced owner put back");

    // A limit lowered below the ticks that a job has counted ends the job at the next tick
    begin
      automatic int lowered;
      force_lines(set, VH_SF_S, 5'd0, 32'd1 << 3);
      cfg_bi_timeout = 4'hf;
      snp_mode = MODE_TIMEOUT;
      timeout_keep = 32'hffff_ffff;
      aborts = 0;
      force_victim(set, 1006);
      snp_mode = MODE_ANSWER;
      for (int n = 0; n < 100 && bim[bim.size()-1].phase != PH_SNOOPING; n++) step();
      repeat (8 * 10) step();
      if (aborts != 0) fail("job aborted before the limit was lowered");
      cfg_bi_timeout = 4'd3;
      lowered = cyc;
      for (int n = 0; n < 400 && aborts == 0; n++) step();
      if (aborts == 0 || cyc - lowered > 10 + 4)
        fail($sformatf("lowered limit ended the job %0d cycles later", cyc - lowered));
      drain_all();
      ev_expect[VH_EV_BI_TIMEOUT]++;
      check_events("limit lowered");
    end
    abort_delay = 25;
    timeout_keep = 32'hffff_ffff;

    // Data home from a core whose SnpResp never counts: after the timeout the data still fills
    // the LLC, and the silent cores go back as sharers
    snp_mode = MODE_TIMEOUT;
    set = 3;
    fill_set(set);
    timeout_dhome = 0;
    timeout_data_uncounted = 1;
    timeout_keep = 32'hffff_ffff;
    closes = 0;
    abort_delay = 25;
    take_victim(set, 1100, 1, line, holders, ev_state, ev_owner);
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    check_events("data home without a counted SnpResp");
    if (closes != 0) fail($sformatf("%0d closes of a buffer whose data had come", closes));
    if (watch_bia != 1) fail($sformatf("uncounted data written to the LLC %0d times", watch_bia));
    expect_replay(line, 0);
    check_reinstalled(line, holders, "data home without a counted SnpResp");
    tick_period = 0;
    timeout_data_uncounted = 0;

    // Half the data from a core whose SnpResp never counts: the close poisons the missing half,
    // the line still fills the LLC, and the poison is logged uncontained
    tick_period = 10;
    snp_mode = MODE_TIMEOUT;
    set = 12;
    fill_set(set);
    force_lines(set, VH_SF_O, 5'd9, 32'd1 << 4);
    timeout_dhome = 0;
    timeout_keep = 32'hffff_ffff;
    close_dirty = 1;
    closes = 0;
    owner_late_at = 200;
    take_victim(set, 1200, 1, line, holders, ev_state, ev_owner);
    drain_all();
    ev_expect[VH_EV_BI_TIMEOUT]++;
    ev_expect[VH_EV_UNCONTAINED]++;
    check_events("half the data from a core whose SnpResp never counts");
    if (closes != 1) fail($sformatf("%0d closes for a half-filled buffer", closes));
    if (watch_bia != 1) fail($sformatf("half-filled line written to the LLC %0d times", watch_bia));
    expect_replay(line, 0);
    check_reinstalled(line, holders, "half the data without a SnpResp");
    owner_late_at = 0;
    tick_period   = 0;
    close_dirty   = 0;

    // Three back-invalidations time out on the same tick: each is counted and logged with its own
    // entry and line
    begin
      automatic int want[$];
      automatic bit [36:0] want_sla[$];
      automatic int snooping = 0;
      snp_mode = MODE_TIMEOUT;
      timeout_dhome = 0;
      timeout_keep = 32'hffff_ffff;
      abort_delay = 2;
      for (int k = 0; k < 3; k++) fill_set(13 + k);
      for (int k = 0; k < 3; k++) force_lines(13 + k, VH_SF_S, 5'd0, 32'd1 << (k + 1));
      for (int k = 0; k < 3; k++)
      pending.push_back(make_op(VH_OPK_REQ, pool_sla(13 + k, 800 + k), 16'd0));
      drain_pipe();
      snp_mode = MODE_ANSWER;
      for (int n = 0; n < 200 && snooping < 3; n++) begin
        step();
        snooping = 0;
        foreach (bim[i]) if (bim[i].mode == MODE_TIMEOUT && bim[i].phase == PH_SNOOPING) snooping++;
      end
      if (snooping != 3) fail($sformatf("%0d of 3 timing-out jobs sent", snooping));
      foreach (bim[i]) begin
        if (bim[i].mode == MODE_TIMEOUT) begin
          want.push_back(bim[i].bi);
          want_sla.push_back(bim[i].sla);
        end
      end
      bi_logged.delete();
      tick_period = 10;
      drain_all();
      tick_period = 0;
      ev_expect[VH_EV_BI_TIMEOUT] += 3;
      check_events("three timeouts on one tick");
      if (bi_logged.size() != 3) fail($sformatf("%0d timeouts logged for 3", bi_logged.size()));
      foreach (want[k]) begin
        automatic int found = 0;
        automatic bit [47:0] addr = {want_sla[k], SLICE ^ fold(want_sla[k]), 6'd0};
        foreach (bi_logged[j]) if (bi_logged[j].bi == want[k] && bi_logged[j].addr == addr) found++;
        if (found != 1) fail($sformatf("entry %0d logged %0d times", want[k], found));
      end
    end
    abort_delay = 25;

    // A reinstall pass that finds every way of its set pinned backs off before the entry asks
    // again: at least 16, 32 and 64 cycles, then 128 cycles every time
    begin
      automatic int bi;
      snp_mode = MODE_TIMEOUT;
      set = 9;
      fill_set(set);
      force_lines(set, VH_SF_S, 5'd0, 32'h0000_0300);
      timeout_dhome = 0;
      timeout_keep = 32'hffff_ffff;
      abort_delay = 2;
      tick_period = 10;
      bir_pin = 16'hffff;
      take_victim(set, 900, 0, line, holders, ev_state, ev_owner);
      bi = bim[bim.size()-1].bi;
      bir_grants.delete();
      for (int n = 0; n < 400 && bir_grants.size() == 0; n++) step();
      if (bir_grants.size() == 0) fail("no reinstall pass");
      repeat (1000) step();
      $display("pinned set: %0d reinstall passes in 1000 cycles", bir_grants.size() - 1);
      if (bir_grants.size() > 13)
        fail($sformatf("%0d reinstall passes in 1000 cycles", bir_grants.size() - 1));
      for (int k = 1; k < bir_grants.size(); k++) begin
        automatic int gap = bir_grants[k] - bir_grants[k-1];
        automatic int least = k < 4 ? (8 << k) : 128;
        if (gap < least)
          fail($sformatf("reinstall pass %0d came %0d cycles after the last", k, gap));
      end
      bir_pin = 16'd0;
      wait_free(bi, 0);
      tick_period = 0;
      ev_expect[VH_EV_BI_TIMEOUT]++;
      check_events("reinstall into a pinned set");
      if (m_hit_way(line) < 0 || m_holders(set, m_hit_way(line)) !== holders)
        fail("reinstall after the pins cleared");
      expect_replay(line, 0);
      drain_all();
    end
    abort_delay = 25;

    // The silent cores of a timed-out job may still answer it, with the htid that a later job
    // of the same entry and generation would carry. Such a job never snoops them, however long
    // they take, and a victim that none of them holds may still use the generation.
    begin
      automatic int bi;
      automatic int gen;
      automatic int used;
      automatic int size;
      automatic bit [31:0] owed;
      automatic bit all_owed;
      automatic int timeouts = 0;
      late_answers = 0;
      cfg_bi_timeout = 4'd3;
      tick_period = 10;
      timeout_dhome = 0;
      timeout_keep = 32'd1 << 5;
      abort_delay = 2;
      set = 14;
      fill_set(set);
      force_lines(set, VH_SF_S, 5'd0, 32'd1 << 5);
      snp_mode = MODE_TIMEOUT;
      force_victim(set, 1300);
      snp_mode = MODE_ANSWER;
      bi = bim[bim.size()-1].bi;
      gen = bim[bim.size()-1].gen;
      owed = bim[bim.size()-1].vec;
      if (owed !== 32'd1 << 5) fail("victim does not hold core 5 alone");
      for (int n = 0; n < 400 && m_owed[bi][gen] == 0; n++) step();
      if (m_owed[bi][gen] != owed) fail("timed-out job left no owed cores");
      drain_all();
      ev_expect[VH_EV_BI_TIMEOUT]++;
      check_events("timeout before the late answers");

      // Many ticks later the core still owes, and the entry's later uses skip the generation
      repeat (20 * 10) step();
      if (dut.u_bi.u_slot.use_owed[bi*4+gen] !== owed) fail("owed core dropped without its answer");
      for (int k = 0; k < 6; k++) begin
        force_lines(set, VH_SF_S, 5'd0, 32'd1 << 5);
        force_victim(set, 1310 + k);
        used = bim[bim.size()-1].bi;
        if (used == bi && bim[bim.size()-1].gen == gen)
          fail($sformatf("entry %0d reused with generation %0d while core 5 owes it", bi, gen));
        drain_all();
      end

      // Time out once on every entry and generation, so that core 5 owes each of them
      for (int k = 0; k < 40; k++) begin
        all_owed = 1;
        for (int b = 0; b < VH_BI_N; b++)
        for (int g = 0; g < 4; g++) if (m_owed[b][g] == 0) all_owed = 0;
        if (all_owed) break;
        force_lines(set, VH_SF_S, 5'd0, 32'd1 << 5);
        snp_mode = MODE_TIMEOUT;
        force_victim(set, 1320 + k);
        snp_mode = MODE_ANSWER;
        drain_all();
        ev_expect[VH_EV_BI_TIMEOUT]++;
        timeouts++;
      end
      check_events("core 5 silent on every generation");
      $display("owed: core 5 owes every generation of every entry after %0d more timeouts",
               timeouts);
      if (!all_owed) fail("core 5 does not owe every generation");

      // A victim held by core 6 alone still finds an entry
      force_lines(set, VH_SF_S, 5'd0, 32'd1 << 6);
      size = bim.size();
      for (int k = 0; k < 4 && bim.size() == size; k++) force_victim(set, 1370 + k);
      if (bim.size() == size) fail("victim held by core 6 found no entry");
      else if (bim[bim.size()-1].vec !== 32'd1 << 6) fail("victim does not hold core 6 alone");
      else
        $display(
            "owed: victim of core 6 took entry %0d generation %0d, which core 5 owes",
            bim[bim.size()-1].bi,
            bim[bim.size()-1].gen
        );
      drain_all();

      // A victim held by core 5 replays until core 5 answers one of its jobs
      force_lines(set, VH_SF_S, 5'd0, 32'd1 << 5);
      size = bim.size();
      used = bi_full_seen;
      for (int k = 0; k < 8; k++) force_victim(set, 1380 + k);
      if (bim.size() != size) fail("victim held by core 5 took an entry that core 5 owes");
      if (bi_full_seen == used) fail("victim held by core 5 not turned away");
      $display("owed: victim of core 5 turned away %0d times", bi_full_seen - used);

      // Pins beside a victim that nobody can take. We pin the way the tree points at, which an
      // empty candidate vector would walk to.
      for (int k = 0; k < 8; k++) begin
        automatic int tree_way = m_plru_walk(m_plru[set], 16'd0);
        automatic bit [15:0] spare = 16'(1 << ((tree_way + 1) % WAYS));
        automatic bit [15:0] pin = 16'(1 << tree_way) | (16'($urandom()) & ~spare);
        force_victim(set, 1440 + k, pin);
      end
      if (bim.size() != size) fail("pinned victim held by core 5 took an entry that core 5 owes");
      late_q.push_back('{at: cyc + 1, bi: 6, gen: 2, core: 5, dhome: 1});
      drain_all();
      for (int k = 0; k < 40 && bim.size() == size; k++) force_victim(set, 1390 + k);
      if (bim.size() == size) fail("victim held by core 5 found no entry after the late answer");
      else if (bim[bim.size()-1].bi != 6 || bim[bim.size()-1].gen != 2)
        fail($sformatf(
             "victim held by core 5 took entry %0d generation %0d, expected 6 and 2",
             bim[bim.size()-1].bi,
             bim[bim.size()-1].gen
             ));
      drain_all();

      // Every late answer clears its core
      for (int b = 0; b < VH_BI_N; b++)
      for (int g = 0; g < 4; g++)
      if (m_owed[b][g][5])
        late_q.push_back('{at: cyc + 1 + b * 4 + g, bi: b, gen: g, core: 5, dhome: 1});
      drain_all();
      if (dut.u_bi.u_slot.use_owed_any != 0) fail("owed cores left after every late answer");
      tick_period  = 0;
      late_answers = 1;
    end
    abort_delay = 25;

    // More traffic after the errors, with some clean data sent home
    clean_pct   = 30;
    clean_seen  = 0;
    for (int n = 0; n < 1500; n++) begin
      pending.push_back(
          make_op(
          VH_OPK_REQ, pool_sla($urandom_range(0, SETS - 1), $urandom_range(0, TAG_POOL - 1)), 16'd0
          ));
      if ($urandom_range(0, 1) == 0) step();
    end
    drain_all();
    check_events("final");
    if (clean_seen < 20) fail($sformatf("only %0d clean lines sent home", clean_seen));

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
