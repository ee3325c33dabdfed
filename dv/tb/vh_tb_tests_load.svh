// Atomic contention and malformed-input mix, included in vh_tb_tests

// One atomic of the contention mix: adds on word 0, unsigned max on word 1,
// signed min on word 2
function vh_tb_txn contention_op(int core, int seq, line_t line);
  bit [63:0] operand;
  case ((core + seq) % 3)
    0: return nd[core].atomic(VH_REQ_ATOM_ADD, addr_of(line), 3'd3, 64'(core * 64 + seq + 1), 0);
    1: begin
      operand = 64'(32'(env.rng.next()));
      return nd[core].atomic(VH_REQ_ATOM_UMAX, addr_of(line) | 48'd8, 3'd2, operand, 0);
    end
    default: begin
      operand = env.rng.next();
      return nd[core].atomic(VH_REQ_ATOM_SMIN, addr_of(line) | 48'd16, 3'd3, operand, 0);
    end
  endcase
endfunction

// All 32 cores run atomics on one line with a fixed number in flight each
task t_atomic_contention(int depth);
  line_t z = env.line_at(700, 21);
  int per_core = 8;
  int issued[VH_CORE_N];
  vh_tb_txn all[$];
  vh_tb_txn adds[bit [63:0]];
  ldata_t init_d;
  lpsn_t init_p;
  ldata_t expect_d;
  bit [63:0] sum;
  bit [31:0] umax;
  bit signed [63:0] smin;
  longint worst = 0;
  longint first = -1;
  int n_add = 0;
  vh_tb_txn t;

  start();
  init_d = env.chk.current(z);
  init_p = env.chk.current_psn(z);
  foreach (issued[c]) issued[c] = 0;

  // Issue, topping every core up to its depth
  forever begin
    bit more = 0;
    for (int c = 0; c < VH_CORE_N; c++) begin
      while (nd[c].outstanding() < depth && issued[c] < per_core) begin
        all.push_back(contention_op(c, issued[c], z));
        issued[c]++;
      end
      if (issued[c] < per_core) more = 1;
    end
    if (!more) break;
    @(posedge env.vif.clk);
  end
  env.wait_all(all);

  // Latency from the first time the flit went out, retries included
  foreach (all[i]) begin
    longint lat = all[i].t_done - all[i].t_wire;
    if (all[i].t_wire < 0) env.fail($sformatf("%s never reached the link", all[i].describe()));
    if (first < 0 || all[i].t_wire < first) first = all[i].t_wire;
    if (lat > worst) worst = lat;
  end

  // Old values against the ALU model
  sum  = get_bytes(init_d, 0, 8);
  umax = 32'(get_bytes(init_d, 8, 4));
  smin = get_bytes(init_d, 16, 8);
  foreach (all[i]) begin
    t = all[i];
    expect_that(t.psn == 0, $sformatf("%s: poison %b", t.describe(), t.psn));
    expect_that((t.data >> ((1 << t.size) * 8)) == 0, $sformatf(
                "%s: CompData has bits set above the old value", t.describe()));
    case (t.opc)
      VH_REQ_ATOM_ADD: begin
        expect_that(!adds.exists(t.data[63:0]), $sformatf(
                    "two AtomicAdds returned the old value %h", t.data[63:0]));
        adds[t.data[63:0]] = t;
        n_add++;
      end
      VH_REQ_ATOM_UMAX: begin
        bit [31:0] old = t.data[31:0];
        bit seen = (old == 32'(get_bytes(init_d, 8, 4)));
        foreach (all[j])
        if (all[j].opc == VH_REQ_ATOM_UMAX && all[j].operand[31:0] == old) seen = 1;
        expect_that(seen, $sformatf("%s: old value %h was never stored", t.describe(), old));
        if (t.operand[31:0] > umax) umax = t.operand[31:0];
      end
      default: begin
        bit signed [63:0] old = t.data[63:0];
        bit seen = (old == get_bytes(init_d, 16, 8));
        foreach (all[j]) if (all[j].opc == VH_REQ_ATOM_SMIN && all[j].operand == old) seen = 1;
        expect_that(seen, $sformatf("%s: old value %h was never stored", t.describe(), old));
        if ($signed(t.operand) < smin) smin = t.operand;
      end
    endcase
  end
  for (int i = 0; i < n_add; i++) begin
    expect_that(adds.exists(sum), $sformatf(
                "AtomicAdd old values break the chain at %h after %0d of %0d", sum, i, n_add));
    sum += adds[sum].operand;
  end

  // Final line, read back through the checker
  expect_d = init_d;
  expect_d[63:0] = sum;
  expect_d[95:64] = umax;
  expect_d[191:128] = smin;
  env.chk.home_end(z, expect_d, init_p, first);
  t = nd[0].read_shared(z);
  env.wait_done(t);
  expect_that(t.data == expect_d, $sformatf(
              "line after the atomics holds %h %h %h, expected %h %h %h",
              t.data[63:0],
              t.data[95:64],
              t.data[191:128],
              sum,
              umax,
              smin
              ));

  $display("FIGURE atomic_worst_%0d %0d cycles target <= 3000", depth, worst);
  expect_that(worst <= 3000, $sformatf(
              "atomic completion took %0d cycles, over the target of 3000", worst));
  env.finish();
endtask

// Malformed injection
function vh_tb_txn find_open(int n, bit [4:0] opc_lo, bit [4:0] opc_hi);
  foreach (nd[n].txns[k]) begin
    vh_tb_txn t = nd[n].txns[k];
    if (t.opc >= opc_lo && t.opc <= opc_hi && !t.got_dbid && !t.got_comp && t.beats == 0 &&
          !t.wait_grant && !t.extra_beat && !t.dup_ack)
      return t;
  end
  return null;
endfunction

function void bad_request(int n, bit [4:0] opc, bit [47:0] addr, bit [2:0] size, int cls);
  vh_tb_txn t = nd[n].request(opc, addr, size);
  t.expect_err = 1;
  env.injected[cls]++;
endfunction

function void raw_req(int n, int src, bit [4:0] opc, bit [47:0] addr);
  req_t r = '{default: 0};
  r.opc   = opc;
  r.src   = 7'(src);
  r.tgt   = env.home_id;
  r.txnid = 8'hff;
  r.size  = VH_SIZE_LINE;
  r.addr  = addr;
  env.mesh.send(CH_REQ, n, fbits_t'(req_pack(r)));
endfunction

function void raw_rsp(int n, bit [3:0] opc, bit [8:0] htid);
  rsp_t r = '{default: 0};
  r.opc  = opc;
  r.src  = 7'(n);
  r.tgt  = env.home_id;
  r.htid = htid;
  env.mesh.send(CH_RSP, n, fbits_t'(rsp_pack(r)));
endfunction

function void raw_snp(int n, line_t line);
  snp_t s = '{default: 0};
  s.opc  = VH_SNP_UNIQUE;
  s.src  = 7'(n);
  s.tgt  = env.home_id;
  s.htid = 9'(env.rng.range(0, 63));
  s.line = line;
  env.mesh.send(CH_SNP, n, fbits_t'(snp_pack(s)));
  env.injected[VH_EV_SNP_IN]++;
endfunction

// One malformed message from agent n; kinds rotate so that every class is hit
function void inject(int n, int kind, int serial);
  bit io = n >= VH_IO_BASE;
  line_t junk = env.line_at(900 + serial % 100, 70 + n);
  line_t alien = line_of(sla_of(junk), env.slice ^ 5'd1);
  vh_tb_txn t;
  case (kind)
    0:
    bad_request(n, 5'h0e + 5'(serial % 2) * 5'h11, addr_of(junk), VH_SIZE_LINE, VH_EV_UNKNOWN_OPC);
    1:
    if (io) bad_request(n, VH_REQ_RD_NOSNP, addr_of(junk) | 48'd4, 3'd3, VH_EV_BAD_SIZE);
    else bad_request(n, VH_REQ_RD_SHARED, addr_of(junk), 3'd5, VH_EV_BAD_SIZE);
    2:
    bad_request(n, io ? VH_REQ_RD_NOSNP : VH_REQ_RD_SHARED, addr_of(alien), VH_SIZE_LINE,
                VH_EV_WRONG_SLICE);
    3:
    bad_request(n, io ? VH_REQ_RD_SHARED : VH_REQ_RD_NOSNP, addr_of(junk), VH_SIZE_LINE,
                VH_EV_BAD_SRC_KIND);
    4: begin
      raw_req(n, 40 + serial % 88, VH_REQ_RD_SHARED, addr_of(junk));
      env.injected[VH_EV_BAD_NODE]++;
    end
    5:
    if (env.mesh.nocrd_armed[CH_REQ]) raw_snp(n, junk);
    else begin
      // Responses held back fill the request buffer, so the REQ credits run out
      req_t r = '{default: 0};
      r.opc = VH_REQ_RD_SHARED;
      r.src = 7'(n);
      r.tgt = env.home_id;
      r.txnid = 8'hfe;
      r.size = VH_SIZE_LINE;
      r.addr = addr_of(junk);
      env.mesh.nocrd_bits[CH_REQ] = fbits_t'(req_pack(r));
      env.mesh.nocrd_armed[CH_REQ] = 1;
      env.mesh.hold_until[OUT_RSP] = env.now + 400;
    end
    6: raw_snp(n, junk);
    7:
    if (io) begin
      raw_rsp(n, VH_RSP_SNP_RESP, 9'(env.rng.range(0, 511)));
      env.injected[VH_EV_RSP_STRAY]++;
    end else nd[n].dup_snp_resp++;
    8: begin
      t = io ? null : find_open(n, VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE);
      if (t != null) t.dup_ack = 1;
      else begin
        // Back-invalidation entries never wait for a CompAck
        raw_rsp(n, VH_RSP_COMP_ACK, {1'b1, 2'(serial), 3'b0, 3'(serial)});
        env.injected[VH_EV_ACK_STRAY]++;
      end
    end
    default: nd[n].extra_beat_next++;
  endcase
endfunction

task t_malformed_mix(bit qos_mix);
  int agents[2] = '{31, 39};
  int mark[2] = '{0, 0};
  int kind[2] = '{0, 5};
  int serial = 0;
  int len = 40000;
  int classes[10] = '{
      VH_EV_UNKNOWN_OPC,
      VH_EV_BAD_SIZE,
      VH_EV_WRONG_SLICE,
      VH_EV_BAD_SRC_KIND,
      VH_EV_BAD_NODE,
      VH_EV_NO_CREDIT,
      VH_EV_SNP_IN,
      VH_EV_RSP_STRAY,
      VH_EV_ACK_STRAY,
      VH_EV_DAT_STRAY
  };
  int retries[VH_RQ_N];
  vh_tb_txn fresh[$];
  longint t_end;
  void'($value$plusargs("cycles=%d", len));

  start();
  env.gen.build(64, 256, 32, 16, 16);
  foreach (nd[n]) begin
    nd[n].l2_sets = 16;
    nd[n].l2_ways = 4;
    nd[n].max_out = 2;
    nd[n].snp_delay_max = 8;
    env.gen.rate_pct[n] = 4;
    if (qos_mix) nd[n].qos = 2'(env.rng.range(0, 3));
  end
  foreach (agents[a]) begin
    env.gen.rate_pct[agents[a]] = 60;
    nd[agents[a]].max_out = 8;
  end
  env.mem.rd_lat_max = 80;
  env.mem.wr_lat_max = 80;
  env.gen.enable = 1;

  t_end = env.now + len;
  while (env.now < t_end) begin
    foreach (agents[a])
    if (env.mesh.src_sent[agents[a]] - mark[a] >= 99) begin
      inject(agents[a], kind[a], serial);
      serial++;
      kind[a] = (kind[a] + 1) % 10;
      mark[a] = env.mesh.src_sent[agents[a]];
    end
    @(posedge env.vif.clk);
  end
  env.gen.enable = 0;
  env.mesh.nocrd_armed[CH_REQ] = 0;
  env.drain();
  env.cycles(100);

  $display("malformed mix: %0d injections, %0d and %0d messages from the agents", serial,
           env.mesh.src_sent[agents[0]], env.mesh.src_sent[agents[1]]);

  // Every injection logged in its class, and nothing else went wrong
  foreach (classes[i]) begin
    int c = classes[i];
    expect_that(env.injected[c] > 0, $sformatf("no injection of class %0d took place", c));
    expect_count(c, env.injected[c], "malformed mix");
  end
  expect_count(VH_EV_TRK_TIMEOUT, 0, "malformed mix");
  expect_count(VH_EV_WB_UNLISTED, 0, "malformed mix");
  expect_count(VH_EV_LATE_GRANT, 0, "malformed mix");

  // The reference monitor checks this read against the grants it saw go unused
  begin
    int reclaimed;
    read_count(VH_EV_GRANT_RECLAIM, reclaimed);
    $display("malformed mix: %0d grants reclaimed", reclaimed);
  end
  env.check_trackers_free();

  // 64 new requests, 16 per class, all accepted at once. The caches are made large
  // first, so that no fill sends a writeback that would need a 65th tracker.
  foreach (nd[n]) begin
    retries[n] = nd[n].retry_count;
    nd[n].l2_ways = 1000;
  end
  for (int k = 0; k < 64; k++) begin
    int n = k % VH_CORE_N;
    nd[n].qos = 2'(k % 4);
    fresh.push_back(nd[n].read_shared(env.line_at(960 + k / VH_CORE_N, 80 + k)));
  end
  env.wait_all(fresh);
  foreach (nd[n])
    expect_that(nd[n].retry_count == retries[n], $sformatf(
                "node %0d got RetryAck after the malformed mix", n));
  env.finish();
endtask
