// LLC tag pipeline unit testbench
module tb_llt;

  `include "vh_params.vh"

  localparam SET_W = 4;
  localparam TAG_W = VH_SLA_W - SET_W;
  localparam SETS = 1 << SET_W;
  localparam WAYS = 16;
  localparam TAG_POOL = 28;
  localparam RANDOM_OPS = 6000;

  function automatic int secded_cw(int dw);
    int r = 1;
    while ((1 << r) < dw + r + 1) r++;
    return r + 1;
  endfunction

  localparam TD_W = TAG_W + 2;
  localparam TW_W = TD_W + secded_cw(TD_W);
  localparam RD_W = 2 * WAYS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic             dir_p1_valid;
  logic [      2:0] dir_p1_kind;
  logic [     36:0] dir_p1_sla;
  logic [     15:0] dir_p2_pin_llt;
  logic             dir_p4_valid;
  logic [      2:0] dir_p4_kind;
  logic [     36:0] dir_p4_sla;
  logic [      1:0] dir_p4_llt_op;
  logic             dir_p4_llt_dirty;
  logic [TAG_W-1:0] sf_p4_re_tag = '0;
  wire              llt_p4_re_dirty;
  wire              llt_p3_hit;
  wire  [      3:0] llt_p3_way;
  wire              llt_p3_dirty;
  wire              llt_p3_alloc_ok;
  wire              llt_p3_victim_valid;
  wire              llt_p3_victim_dirty;
  wire  [     36:0] llt_p3_victim_sla;
  wire              llt_p3_replay;
  wire              llt_ev_valid;
  wire  [      4:0] llt_ev_class;
  wire  [     47:0] llt_ev_addr;
  wire  [      6:0] llt_ev_node;
  wire  [     15:0] llt_ev_info;
  wire  [     31:0] llt_ev_cnt;
  logic [     15:0] ras_llt_scrub_drop = 16'd0;
  wire              llt_lld_scrub_valid;
  wire  [      3:0] llt_lld_scrub_set;
  wire  [     15:0] llt_lld_scrub_ways;
  wire  [     15:0] llt_lld_scrub_dirty;

  vh_llt #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(dir_p1_kind),
      .dir_p1_sla(dir_p1_sla),
      .dir_p2_pin_llt(dir_p2_pin_llt),
      .llt_p3_hit(llt_p3_hit),
      .llt_p3_way(llt_p3_way),
      .llt_p3_dirty(llt_p3_dirty),
      .llt_p3_alloc_ok(llt_p3_alloc_ok),
      .llt_p3_victim_valid(llt_p3_victim_valid),
      .llt_p3_victim_dirty(llt_p3_victim_dirty),
      .llt_p3_victim_sla(llt_p3_victim_sla),
      .llt_p3_replay(llt_p3_replay),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_kind(dir_p4_kind),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_llt_op(dir_p4_llt_op),
      .dir_p4_llt_dirty(dir_p4_llt_dirty),
      .sf_p4_re_tag(sf_p4_re_tag),
      .llt_p4_re_dirty(llt_p4_re_dirty),
      .ras_llt_scrub_drop(ras_llt_scrub_drop),
      .llt_lld_scrub_valid(llt_lld_scrub_valid),
      .llt_lld_scrub_set(llt_lld_scrub_set),
      .llt_lld_scrub_ways(llt_lld_scrub_ways),
      .llt_lld_scrub_dirty(llt_lld_scrub_dirty),
      .llt_ev_valid(llt_ev_valid),
      .llt_ev_class(llt_ev_class),
      .llt_ev_addr(llt_ev_addr),
      .llt_ev_node(llt_ev_node),
      .llt_ev_info(llt_ev_info),
      .llt_ev_cnt(llt_ev_cnt)
  );

  // Reference model of the tag array
  bit             m_valid[SETS][WAYS];
  bit             m_dirty[SETS][WAYS];
  bit [TAG_W-1:0] m_tag  [SETS][WAYS];
  bit [      1:0] m_rrpv [SETS][WAYS];

  // Pipeline slots: index 1 is P1, 4 is P4
  typedef struct {
    bit valid;
    bit [2:0] kind;
    bit [36:0] sla;
    bit [15:0] pin;
    bit [1:0] op;
    bit dirty;
    bit exp_replay;
    int exp_way;
    bit quiet;
    bit forced;
  } op_t;

  op_t slot[1:4];
  op_t pending[$];
  int errors = 0;
  int checked = 0;
  int ev_count[32];
  int ev_expect[32];
  int hits = 0;
  int victims = 0;
  int dirty_victims = 0;
  int no_room = 0;
  int agings = 0;
  int re_dirty_seen = 0;
  int re_clean_seen = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
    if (errors > 10) begin
      $display("TEST FAILED: %s", msg);
      $fatal(1);
    end
  endtask

  // Model lookup
  function automatic int m_hit_way(bit [36:0] sla);
    int set = int'(sla[SET_W-1:0]);
    for (int w = 0; w < WAYS; w++) if (m_valid[set][w] && m_tag[set][w] == sla[36:SET_W]) return w;
    return -1;
  endfunction

  // SRRIP victim by repeated aging; returns the way and how many aging rounds it took
  function automatic int m_victim(int set, bit [15:0] pin, output int rounds);
    bit [1:0] r[WAYS];
    rounds = 0;
    for (int w = 0; w < WAYS; w++) if (!pin[w] && !m_valid[set][w]) return w;
    if (pin == 16'hffff) return -1;
    for (int w = 0; w < WAYS; w++) r[w] = m_rrpv[set][w];
    forever begin
      for (int w = 0; w < WAYS; w++) if (!pin[w] && r[w] == 2'd3) return w;
      for (int w = 0; w < WAYS; w++) if (!pin[w]) r[w] = r[w] + 2'd1;
      rounds++;
    end
  endfunction

  // P3 check and decision
  task automatic check_p3(inout op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    int hw;
    int vw;
    int rounds;
    if (op.kind == VH_OPK_INIT || op.kind == VH_OPK_SCRUB) begin
      op.op = VH_AOP_NOP;
      return;
    end
    checked++;
    if (llt_p3_replay !== op.exp_replay)
      fail($sformatf("replay %b expected %b", llt_p3_replay, op.exp_replay));
    if (op.exp_replay) begin
      op.op = VH_AOP_NOP;
      return;
    end
    hw = m_hit_way(op.sla);
    vw = m_victim(set, op.pin, rounds);
    if (llt_p3_hit !== (hw >= 0))
      fail($sformatf("hit %b expected way %0d set %0d", llt_p3_hit, hw, set));
    if (llt_p3_alloc_ok !== (op.pin != 16'hffff)) fail("alloc_ok");
    if (hw >= 0) begin
      hits++;
      if (llt_p3_way !== hw[3:0]) fail($sformatf("hit way %0d expected %0d", llt_p3_way, hw));
      if (llt_p3_dirty !== m_dirty[set][hw]) fail("hit dirty");
      if (llt_p3_victim_valid !== 1'b0) fail("victim on hit");
      if (op.quiet) begin
        if (!op.forced) op.op = VH_AOP_NOP;
        return;
      end
      // A hit reads, marks dirty with the merged value, or drops the line
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: op.op = VH_AOP_NOP;
        4, 5, 6, 7, 8: begin
          op.op = VH_AOP_UPD;
          op.dirty = m_dirty[set][hw] | ($urandom_range(0, 1) == 1);
        end
        default: op.op = VH_AOP_INV;
      endcase
    end else if (vw < 0) begin
      no_room++;
      if (llt_p3_victim_valid !== 1'b0) fail("victim with every way pinned");
      op.op = VH_AOP_NOP;
    end else begin
      if (llt_p3_way !== vw[3:0])
        fail($sformatf("victim way %0d expected %0d set %0d", llt_p3_way, vw, set));
      if (llt_p3_victim_valid !== m_valid[set][vw]) fail("victim valid");
      if (m_valid[set][vw]) begin
        victims++;
        if (rounds > 0) agings++;
        if (llt_p3_victim_dirty !== m_dirty[set][vw]) fail("victim dirty");
        if (m_dirty[set][vw]) dirty_victims++;
        if (llt_p3_victim_sla !== {m_tag[set][vw], op.sla[SET_W-1:0]}) fail("victim sla");
      end
      op.exp_way = vw;
      if (!op.forced) begin
        op.op = ($urandom_range(0, 7) == 0) ? VH_AOP_NOP : VH_AOP_ALLOC;
        op.dirty = $urandom_range(0, 1) == 1;
      end
    end
  endtask

  // Model update at P4
  task automatic apply_p4(op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    int hw;
    int vw;
    int rounds;
    if (op.kind == VH_OPK_INIT) begin
      for (int w = 0; w < WAYS; w++) begin
        m_valid[set][w] = 0;
        m_dirty[set][w] = 0;
        m_rrpv[set][w]  = 0;
      end
      return;
    end
    if (op.exp_replay) return;
    hw = m_hit_way(op.sla);
    case (op.op)
      VH_AOP_NOP: if (hw >= 0 && op.kind == VH_OPK_REQ) m_rrpv[set][hw] = 2'd0;
      VH_AOP_UPD: begin
        m_dirty[set][hw] = op.dirty;
        m_rrpv[set][hw]  = 2'd0;
      end
      VH_AOP_INV: begin
        m_valid[set][hw] = 0;
        m_dirty[set][hw] = 0;
      end
      VH_AOP_ALLOC: begin
        vw = m_victim(set, op.pin, rounds);
        if (m_valid[set][vw])
          for (int w = 0; w < WAYS; w++)
          if (!op.pin[w]) m_rrpv[set][w] = m_rrpv[set][w] + 2'(rounds);
        m_valid[set][vw] = 1;
        m_dirty[set][vw] = op.dirty;
        m_tag[set][vw]   = op.sla[36:SET_W];
        m_rrpv[set][vw]  = 2'd2;
      end
      default: ;
    endcase
  endtask

  // Tag of an SF reinstall in the same P4: a way of the set or a line of the pool
  function automatic bit [TAG_W-1:0] re_tag_pick(bit [36:0] sla);
    int set = int'(sla[SET_W-1:0]);
    bit [36:0] other = pool_sla(set, $urandom_range(0, TAG_POOL - 1));
    if ($urandom_range(0, 3) != 0) return m_tag[set][$urandom_range(0, WAYS-1)];
    return other[36:SET_W];
  endfunction

  // The reinstalled line counts only when the row holds it valid and dirty. The row of an op with
  // a lost tag, and of an init op, is not known to the model.
  task automatic check_re_dirty(op_t op);
    int set = int'(op.sla[SET_W-1:0]);
    bit want = 0;
    bit held = 0;
    if (op.kind == VH_OPK_INIT || op.exp_replay) return;
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[set][w] && m_tag[set][w] == sf_p4_re_tag) begin
        held = 1;
        want = m_dirty[set][w];
      end
    end
    if (llt_p4_re_dirty !== want)
      fail($sformatf("reinstall dirty %b expected %b set %0d", llt_p4_re_dirty, want, set));
    if (want) re_dirty_seen++;
    else if (held) re_clean_seen++;
  endtask

  // One clock of the pipeline driver, run from a single process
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
    dir_p2_pin_llt = slot[2].valid ? slot[2].pin : 16'd0;
    dir_p4_valid = slot[4].valid;
    dir_p4_kind = slot[4].kind;
    dir_p4_sla = slot[4].sla;
    dir_p4_llt_op = slot[4].valid ? slot[4].op : VH_AOP_NOP;
    dir_p4_llt_dirty = slot[4].dirty;
    sf_p4_re_tag = re_tag_pick(slot[4].sla);
    #1;
    if (slot[4].valid) check_re_dirty(slot[4]);
    if (slot[3].valid) begin
      op_t cur = slot[3];
      check_p3(cur);
      slot[3] = cur;
    end
    if (slot[4].valid) apply_p4(slot[4]);
  endtask

  task automatic drain();
    while (pending.size() > 0 || slot[1].valid || slot[2].valid || slot[3].valid) step();
    step();
    step();
    step();
  endtask

  function automatic op_t make_op(bit [2:0] kind, bit [36:0] sla, bit [15:0] pin);
    op_t op = '{default: 0};
    op.valid = 1;
    op.kind  = kind;
    op.sla   = sla;
    op.pin   = pin;
    return op;
  endfunction

  function automatic bit [36:0] pool_sla(int set, int idx);
    return {TAG_W'(idx * 7919 + 3), SET_W'(set)};
  endfunction

  // Scrub handovers, one per scrub pass
  int scrub_seen = 0;
  bit [3:0] scrub_seen_set;
  bit [15:0] scrub_seen_ways;
  bit [15:0] scrub_seen_dirty;
  always @(posedge clk) begin
    if (rst_n && llt_lld_scrub_valid) begin
      scrub_seen++;
      scrub_seen_set   = llt_lld_scrub_set;
      scrub_seen_ways  = llt_lld_scrub_ways;
      scrub_seen_dirty = llt_lld_scrub_dirty;
    end
  end

  // A scrub pass of one set; returns the ways that the model expects to be handed over
  task automatic scrub_pass(int set, bit [15:0] pin, bit [15:0] drop);
    int seen_before = scrub_seen;
    bit [15:0] exp_ways = 0;
    bit [15:0] exp_dirty = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (m_valid[set][w] && !pin[w]) exp_ways[w] = 1;
      if (m_valid[set][w] && !pin[w] && m_dirty[set][w]) exp_dirty[w] = 1;
    end
    ras_llt_scrub_drop = drop;
    pending.push_back(make_op(VH_OPK_SCRUB, {TAG_W'(0), SET_W'(set)}, pin));
    drain();
    step();
    if (scrub_seen != seen_before + 1) fail("scrub pass not handed to the data array");
    if (scrub_seen_set != 4'(set)) fail("scrub handover set");
    if (drop == 16'd0) begin
      if (scrub_seen_ways !== exp_ways)
        fail($sformatf("scrub ways %h expected %h", scrub_seen_ways, exp_ways));
      if (scrub_seen_dirty !== exp_dirty)
        fail($sformatf("scrub dirty %h expected %h", scrub_seen_dirty, exp_dirty));
    end else if (scrub_seen_ways !== 16'd0) fail("drop pass handed ways to the data array");
    ras_llt_scrub_drop = 16'd0;
  endtask

  // Directed ops on one way for the scrub checks
  task automatic scrub_upd(int set, int way, bit dirty);
    op_t op = make_op(VH_OPK_REQ, {m_tag[set][way], SET_W'(set)}, 0);
    op.quiet = 1;
    op.forced = 1;
    op.op = VH_AOP_UPD;
    op.dirty = dirty;
    pending.push_back(op);
    drain();
  endtask

  task automatic scrub_inv(int set, int way);
    op_t op = make_op(VH_OPK_REQ, {m_tag[set][way], SET_W'(set)}, 0);
    op.quiet = 1;
    op.forced = 1;
    op.op = VH_AOP_INV;
    pending.push_back(op);
    drain();
  endtask

  task automatic scrub_alloc(int set, int way, bit [36:0] sla);
    bit [15:0] pin = ~(16'd1 << way);
    op_t op = make_op(VH_OPK_REQ, sla, pin);
    op.forced = 1;
    op.op = VH_AOP_ALLOC;
    pending.push_back(op);
    drain();
  endtask

  // Event monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 32; c++) if (llt_ev_cnt[c]) ev_count[c]++;
      if (llt_ev_valid && !llt_ev_cnt[llt_ev_class]) fail("logged class not counted");
    end
  end

  task automatic check_events(string where);
    for (int c = 0; c < 32; c++)
      if (ev_count[c] != ev_expect[c])
        fail($sformatf(
             "%s: event class %0d seen %0d expected %0d", where, c, ev_count[c], ev_expect[c]));
  endtask

  // Error injection into the RAM model
  function automatic int tag_bank(int way);
    return way / 8;
  endfunction

  task automatic flip_tag(int set, int way, int bit_idx);
    int pos = (way % 8) * TW_W + bit_idx;
    if (tag_bank(way) == 0)
      dut.g_tag_bank[0].u_tag.mem[set][pos] = ~dut.g_tag_bank[0].u_tag.mem[set][pos];
    else dut.g_tag_bank[1].u_tag.mem[set][pos] = ~dut.g_tag_bank[1].u_tag.mem[set][pos];
  endtask

  function automatic bit [TW_W-1:0] read_tag(int set, int way);
    int pos = (way % 8) * TW_W;
    if (tag_bank(way) == 0) return dut.g_tag_bank[0].u_tag.mem[set][pos+:TW_W];
    return dut.g_tag_bank[1].u_tag.mem[set][pos+:TW_W];
  endfunction

  task automatic flip_rrip(int set, int bit_idx);
    dut.u_rrip.mem[set][bit_idx] = ~dut.u_rrip.mem[set][bit_idx];
  endtask

  // Finds a valid way in a set, with the wanted dirty bit when one exists
  function automatic int find_way(int set, int want_dirty);
    for (int w = 0; w < WAYS; w++)
    if (m_valid[set][w] && int'(m_dirty[set][w]) == want_dirty) return w;
    return -1;
  endfunction

  task automatic lookup(int set, int way, bit exp_replay);
    op_t op = make_op(VH_OPK_REQ, {m_tag[set][way], SET_W'(set)}, 16'd0);
    op.exp_replay = exp_replay;
    op.quiet = 1;
    pending.push_back(op);
    drain();
  endtask

  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

  initial begin
    bit [TW_W-1:0] saved_word;
    int set;
    int way;

    dir_p1_valid = 0;
    dir_p1_kind = 0;
    dir_p1_sla = 0;
    dir_p2_pin_llt = 0;
    dir_p4_valid = 0;
    dir_p4_kind = 0;
    dir_p4_sla = 0;
    dir_p4_llt_op = 0;
    dir_p4_llt_dirty = 0;
    for (int i = 1; i <= 4; i++) slot[i] = '{default: 0};
    void'($urandom(32'd20261220));
    repeat (3) @(posedge clk);
    rst_n   = 1;
    running = 1;

    // Initialization
    for (int s = 0; s < SETS; s++)
    pending.push_back(make_op(VH_OPK_INIT, {TAG_W'(0), SET_W'(s)}, 0));
    drain();
    check_events("init");

    // Random traffic with pins
    for (int n = 0; n < RANDOM_OPS; n++) begin
      automatic int s = $urandom_range(0, SETS - 1);
      automatic bit [15:0] pin = 0;
      case ($urandom_range(
          0, 9
      ))
        0: pin = 16'hffff;
        1, 2, 3: for (int w = 0; w < WAYS; w++) pin[w] = ($urandom_range(0, 3) == 0);
        4: pin = 16'hffff & ~(16'd1 << $urandom_range(0, 15));
        default: pin = 0;
      endcase
      pending.push_back(make_op(VH_OPK_REQ, pool_sla(s, $urandom_range(0, TAG_POOL - 1)), pin));
      if ($urandom_range(0, 3) == 0) step();
    end
    drain();
    check_events("random");
    $display("random: %0d ops checked, %0d hits, %0d victims (%0d dirty, %0d aged), %0d no room",
             checked, hits, victims, dirty_victims, agings, no_room);
    $display("random: reinstall compare found %0d dirty and %0d clean copies", re_dirty_seen,
             re_clean_seen);
    if (victims < 100 || dirty_victims < 20 || agings < 20 || no_room < 20 ||
        re_dirty_seen < 20 || re_clean_seen < 20)
      fail("random traffic too thin");

    // Correctable tag error: used corrected, written back, logged once
    set = 3;
    way = find_way(set, 1);

    if (way < 0) way = find_way(set, 0);
    saved_word = read_tag(set, way);
    flip_tag(set, way, 5);
    lookup(set, way, 0);
    ev_expect[VH_EV_LLT_CE]++;
    check_events("tag CE");
    if (read_tag(set, way) !== saved_word) fail("tag CE not written back");
    lookup(set, way, 0);
    check_events("tag CE second read");

    // Correctable RRIP error
    flip_rrip(5, 7);
    pending.push_back(make_op(VH_OPK_REQ, pool_sla(5, 1000), 0));
    drain();
    ev_expect[VH_EV_REPL_ECC]++;
    check_events("rrip CE");

    // Uncorrectable tag on a dirty way: invalidated, replayed, uncontained
    set = 6;
    way = find_way(set, 1);
    if (way < 0) fail("no dirty way to corrupt");
    else begin
      flip_tag(set, way, 1);
      flip_tag(set, way, 2);
      lookup(set, way, 1);
      ev_expect[VH_EV_LLT_UE]++;
      ev_expect[VH_EV_UNCONTAINED]++;
      check_events("tag UE dirty");
      m_valid[set][way] = 0;
      m_dirty[set][way] = 0;
      pending.push_back(make_op(VH_OPK_REQ, {m_tag[set][way], SET_W'(set)}, 0));
      drain();
    end

    // Uncorrectable tag on a clean way: contained
    set = 7;
    way = find_way(set, 0);
    if (way < 0) fail("no clean way to corrupt");
    else begin
      flip_tag(set, way, 3);
      flip_tag(set, way, 9);
      lookup(set, way, 1);
      ev_expect[VH_EV_LLT_UE]++;
      check_events("tag UE clean");
      m_valid[set][way] = 0;
    end

    // Uncorrectable RRIP word: every way becomes distant
    flip_rrip(9, 0);
    flip_rrip(9, 3);
    for (int w = 0; w < WAYS; w++) m_rrpv[9][w] = 2'd3;
    pending.push_back(make_op(VH_OPK_REQ, pool_sla(9, 1001), 0));
    drain();
    ev_expect[VH_EV_REPL_ECC]++;
    check_events("rrip UE");

    // Scrub: the first pass hands over the valid unpinned ways, and a drop pass drops only a
    // clean unpinned way whose tag is unchanged since then
    begin
      int pick[4];
      automatic int n = 0;
      set = 11;
      pending.push_back(make_op(VH_OPK_INIT, {TAG_W'(0), SET_W'(set)}, 0));
      drain();
      for (int k = 0; k < 6; k++) scrub_alloc(set, k, pool_sla(set, 2000 + k));
      for (int w = 0; w < WAYS && n < 4; w++) if (m_valid[set][w]) pick[n++] = w;
      if (n < 4) fail("scrub set too thin");
      else begin
        // pick[0] clean and dropped, pick[1] clean but pinned, pick[2] clean but reallocated,
        // pick[3] dirty
        scrub_upd(set, pick[0], 0);
        scrub_upd(set, pick[1], 0);
        scrub_upd(set, pick[2], 0);
        scrub_upd(set, pick[3], 1);
        scrub_pass(set, 16'd1 << pick[1], 16'd0);
        scrub_inv(set, pick[2]);
        scrub_alloc(set, pick[2], pool_sla(set, 2100));
        scrub_pass(
            set, 16'd1 << pick[1],
            (16'd1 << pick[0]) | (16'd1 << pick[1]) | (16'd1 << pick[2]) | (16'd1 << pick[3]));
        m_valid[set][pick[0]] = 0;
        m_dirty[set][pick[0]] = 0;
        for (int w = 0; w < WAYS; w++) begin
          automatic bit [TW_W-1:0] word = read_tag(set, w);
          if (word[TAG_W] !== m_valid[set][w])
            fail($sformatf(
                 "scrub drop pass: way %0d valid %b expected %b", w, word[TAG_W], m_valid[set][w]));
        end
      end
    end

    // More traffic after the errors
    for (int n = 0; n < 1000; n++)
    pending.push_back(
        make_op(
        VH_OPK_REQ, pool_sla($urandom_range(0, SETS - 1), $urandom_range(0, TAG_POOL - 1)), 0));
    drain();
    check_events("final");

    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
