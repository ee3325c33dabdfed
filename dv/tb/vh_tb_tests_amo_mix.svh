// Far atomics beside reads, writes and evictions on one line or a few lines of one set

// Every request of the test, with what the ports showed of it
vh_tb_txn amx_op[$];
int amx_line_of[$];
longint amx_arrival[$];
int amx_arrivals[$];
bit amx_inval[$];
ldata_t amx_wb_data[$];
int amx_by_id[int];

// Core stores, with the line before and after
typedef struct {
  longint at;
  int core;
  int line;
  ldata_t old_data;
  ldata_t new_data;
} amx_store_t;
amx_store_t amx_stores[$];

typedef struct {
  longint at;
  int tgt;
  int line;
  bit [8:0] htid;
  bit [3:0] opc;
  int op;
} amx_snoop_t;
amx_snoop_t amx_snoops[$];

line_t amx_lines[$];
ldata_t amx_hint[$];
int amx_open[$];
int amx_pending[$];
bit amx_watching;

// Ports are sampled after the environment's own sample, so env.now is one ahead. Outbound
// flits of a cycle come before the REQ flit driven in it, and stores come last.
function longint amx_stamp(int phase);
  return (env.now - 1) * 4 + phase;
endfunction

function int amx_line_index(line_t line);
  foreach (amx_lines[i]) if (amx_lines[i] == line) return i;
  return -1;
endfunction

function void amx_register(vh_tb_txn t);
  amx_by_id[t.node*256+int'(t.txnid)] = amx_op.size();
  amx_op.push_back(t);
  amx_line_of.push_back(amx_line_index(t.line));
  amx_arrival.push_back(-1);
  amx_arrivals.push_back(0);
  amx_inval.push_back(0);
  amx_wb_data.push_back('0);
  amx_open.push_back(amx_op.size() - 1);
  if (amx_line_of[amx_op.size()-1] >= 0) amx_pending[amx_line_of[amx_op.size()-1]]++;
endfunction

function int amx_find(int node, bit [7:0] txnid);
  int key = node * 256 + int'(txnid);
  return amx_by_id.exists(key) ? amx_by_id[key] : -1;
endfunction

// A RetryAck undoes the arrival it answers, and the credited resend arrives again
task amx_watch();
  req_t q;
  rsp_t r;
  dat_t d;
  snp_t s;
  int   i;
  while (amx_watching) begin
    @(negedge env.vif.clk);
    #2;
    if (!env.vif.rst_n) continue;
    if (env.vif.snp_out_valid) begin
      amx_snoop_t n;
      s = snp_unpack(env.vif.snp_out_flit);
      n.at = amx_stamp(0);
      n.tgt = int'(s.tgt);
      n.line = amx_line_index(s.line);
      n.htid = s.htid;
      n.opc = s.opc;
      n.op = -1;
      amx_snoops.push_back(n);
    end
    if (env.vif.rsp_out_valid) begin
      r = rsp_unpack(env.vif.rsp_out_flit);
      i = amx_find(int'(r.tgt), r.txnid);
      if (r.opc == VH_RSP_RETRY_ACK && i >= 0) begin
        amx_arrivals[i]--;
        amx_arrival[i] = -1;
      end
    end
    if (env.vif.dat_in_valid) begin
      d = dat_unpack(fbits_t'(env.vif.dat_in_flit));
      i = amx_find(int'(d.src), d.txnid);
      if (d.opc == VH_DAT_WR_DATA && i >= 0 &&
          amx_op[i].opc inside {VH_REQ_WB_DIRTY, VH_REQ_WB_CLEAN}) begin
        amx_inval[i] = d.inval;
        amx_wb_data[i][d.beat*256+:256] = d.data;
      end
    end
    if (env.vif.req_in_valid) begin
      q = req_unpack(env.vif.req_in_flit);
      i = amx_find(int'(q.src), q.txnid);
      if (i >= 0) begin
        amx_arrival[i] = amx_stamp(1);
        amx_arrivals[i]++;
      end
    end
  end
endtask

function bit [63:0] amx_compare(int li, bit [47:0] addr, bit [2:0] size);
  bit [63:0] v = get_bytes(amx_hint[li], int'(addr[5:0]), 1 << size);
  return env.rng.chance(70) ? v : env.rng.next();
endfunction

function void amx_atomic(int n, int li);
  bit [2:0] size = env.rng.chance(50) ? 3'd3 : 3'd2;
  int off = env.rng.range(0, (64 >> size) - 1) << size;
  bit [4:0] opc = 5'(VH_REQ_ATOM_ADD + env.rng.range(0, 6));
  bit [47:0] addr = addr_of(amx_lines[li]) | 48'(off);
  bit [63:0] operand = env.rng.next();
  // Small operands keep the min and max operations from settling at once
  if (env.rng.chance(50)) operand = 64'(env.rng.range(0, 255)) - 64'd128;
  amx_register(nd[n].atomic(opc, addr, size, operand, amx_compare(li, addr, size)));
endfunction

function void amx_io_write(int n, int li);
  ldata_t d;
  lbe_t be = '0;
  bit [2:0] size = VH_SIZE_LINE;
  int off = 0;
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  if (env.rng.chance(50)) be = '1;
  else begin
    size = 3'(env.rng.range(0, 6));
    off  = env.rng.range(0, (64 >> size) - 1) << size;
    for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  end
  amx_register(nd[n].write_nosnp(addr_of(amx_lines[li]) | 48'(off), size, d, be));
endfunction

function void amx_io_read(int n, int li);
  bit [2:0] size = 3'(env.rng.range(0, 6));
  int off = env.rng.range(0, (64 >> size) - 1) << size;
  amx_register(nd[n].read_nosnp(addr_of(amx_lines[li]) | 48'(off), size));
endfunction

// A core keeps at most one read, Upgrade or writeback per line in flight, and far atomics
// beside it at any time
function bit amx_coherent_busy(int n, line_t line);
  if (nd[n].wbs.exists(line)) return 1;
  foreach (nd[n].txns[k]) if (nd[n].txns[k].line == line && !is_atomic(nd[n].txns[k].opc)) return 1;
  return 0;
endfunction

function void amx_store(int n, int li);
  amx_store_t s;
  line_t line = amx_lines[li];
  s.at = amx_stamp(3);
  s.core = n;
  s.line = li;
  s.old_data = nd[n].lines[line].data;
  nd[n].write_local(line);
  s.new_data = nd[n].lines[line].data;
  amx_stores.push_back(s);
endfunction

function void amx_core_op(int n, int li);
  line_t line = amx_lines[li];
  bit [2:0] st = nd[n].state(line);
  int pick = env.rng.range(0, 99);
  if (amx_coherent_busy(n, line)) begin
    if (pick < 40) amx_atomic(n, li);
    return;
  end
  if (st == VH_ST_I) begin
    if (pick < 30) amx_register(nd[n].read_shared(line));
    else if (pick < 55) amx_register(nd[n].read_unique(line));
    else amx_atomic(n, li);
    return;
  end

  // Stores only with no snoop waiting, so that a later snoop sees them
  if (is_unique(st) && pick < 35) begin
    if (nd[n].snpq.size() == 0) amx_store(n, li);
  end else if (!is_unique(st) && pick < 30) amx_register(nd[n].upgrade(line));
  else if (pick < 65) begin
    if (!nd[n].busy(line))
      amx_register(nd[n].evict_line(line, env.rng.chance(50) ? WB_CLEAN : WB_EVICT));
  end else amx_atomic(n, li);
endfunction

// Cores that hold a line store to it or give it up now and then, also while requests of
// other nodes queue for it, so that writebacks cross their snoops
function void amx_held_lines(int store_pct, int release_permille);
  for (int n = 0; n < VH_CORE_N; n++)
  foreach (amx_lines[li]) begin
    bit [2:0] st = nd[n].state(amx_lines[li]);
    if (st == VH_ST_I || nd[n].snpq.size() > 0 || amx_coherent_busy(n, amx_lines[li])) continue;
    if (is_unique(st) && env.rng.chance(store_pct)) amx_store(n, li);
    else if (!nd[n].busy(amx_lines[li]) && env.rng.range(0, 999) < release_permille)
      amx_register(nd[n].evict_line(amx_lines[li], env.rng.chance(50) ? WB_CLEAN : WB_EVICT));
    else if (!is_unique(st) && env.rng.range(0, 999) < release_permille)
      amx_register(nd[n].upgrade(amx_lines[li]));
  end
endfunction

function void amx_io_op(int n, int li);
  int pick = env.rng.range(0, 99);
  if (pick < 50) amx_atomic(n, li);
  else if (pick < 75) amx_io_write(n, li);
  else amx_io_read(n, li);
endfunction

// Latest completed data as a source of CAS compare values
function void amx_learn(vh_tb_txn t);
  int li = amx_line_index(t.line);
  if (li < 0 || t.psn != 0) return;
  if (is_atomic(t.opc)) begin
    int n = 1 << t.size;
    int off = int'(t.addr[5:0]);
    bit [63:0] result = atomic_apply(t.opc, t.size, t.data[63:0], t.operand, t.compare);
    for (int i = 0; i < n; i++) amx_hint[li][(off+i)*8+:8] = result[i*8+:8];
  end else if (t.beats == 2'b11) amx_hint[li] = t.data;
endfunction

// The op that sent a snoop: the latest one of its line accepted before it with its HTID
function void amx_bind_snoops();
  foreach (amx_snoops[k]) begin
    longint best = -1;
    if (amx_snoops[k].htid[8] || amx_snoops[k].line < 0) continue;
    foreach (amx_op[i])
    if (amx_line_of[i] == amx_snoops[k].line && amx_op[i].htid == amx_snoops[k].htid &&
        amx_arrival[i] >= 0 && amx_arrival[i] < amx_snoops[k].at && amx_arrival[i] > best) begin
      best = amx_arrival[i];
      amx_snoops[k].op = i;
    end
    if (amx_snoops[k].op < 0)
      env.fail($sformatf(
               "snoop to core %0d with HTID %h at cycle %0d names no request of its line",
               amx_snoops[k].tgt,
               amx_snoops[k].htid,
               amx_snoops[k].at / 4
               ));
  end
endfunction

function bit amx_unique_grant(vh_tb_txn t);
  return t.opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_UPGRADE} && is_unique(t.resp);
endfunction

function bit amx_has_ack(vh_tb_txn t);
  return t.opc inside {VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_UPGRADE};
endfunction

// Ops of one line in acceptance order
function void amx_sequence(int li, ref int order[$]);
  order.delete();
  foreach (amx_op[i]) if (amx_line_of[i] == li) order.push_back(i);
  order.sort with (amx_arrival[item]);
endfunction

// A store of a core holding the line unique goes after the request that granted it, and
// ahead of the first later request that snooped the core after the store or that the core
// sent after it. Returns the place in the sequence, or its size for the end.
function int amx_store_place(amx_store_t s, int order[$]);
  int grant = -1;
  int best;
  int pos[int];
  foreach (order[j]) begin
    vh_tb_txn t = amx_op[order[j]];
    pos[order[j]] = j;
    if (t.node == s.core && amx_unique_grant(
            t
        ) && amx_arrival[order[j]] < s.at && t.t_done * 4 < s.at)
      grant = j;
  end
  if (grant < 0) begin
    env.fail($sformatf("core %0d stored to line %0d without a unique grant", s.core, s.line));
    return order.size();
  end
  best = order.size();
  for (int j = grant + 1; j < order.size(); j++)
  if (amx_op[order[j]].node == s.core && amx_arrival[order[j]] > s.at) begin
    best = j;
    break;
  end
  foreach (amx_snoops[k])
  if (amx_snoops[k].tgt == s.core && amx_snoops[k].line == s.line && amx_snoops[k].at > s.at &&
      amx_snoops[k].op >= 0) begin
    int j = pos[amx_snoops[k].op];
    if (j > grant && j < best) best = j;
  end
  return best;
endfunction

function string amx_where(int li, int j, int i);
  return $sformatf(
      "line %0d step %0d %s (accepted cycle %0d, done %0d)",
      li,
      j,
      amx_op[i].describe(),
      amx_arrival[i] / 4,
      amx_op[i].t_done
  );
endfunction

// The steps up to a mismatch, for the log
function void amx_mismatch(int li, int order[$], int j, string msg);
  for (int m = (j > 8) ? j - 8 : 0; m <= j && m < order.size(); m++)
  $display(
      "  line %0d step %0d: %s size %0d accepted %0d done %0d data %h psn %b",
      li,
      m,
      amx_op[order[m]].describe(),
      amx_op[order[m]].size,
      amx_arrival[order[m]] / 4,
      amx_op[order[m]].t_done,
      amx_op[order[m]].data[63:0],
      amx_op[order[m]].psn
  );
  env.fail(msg);
endfunction

// Replay the line in acceptance order with the stores slotted in. Every atomic's old value,
// every read's data and every writeback's data must be the value the replay holds there.
function ldata_t amx_replay(int li, ldata_t start_value, ref int checked, ref int swapped);
  int order[$];
  int place[$];
  ldata_t value = start_value;
  amx_sequence(li, order);
  foreach (amx_stores[k])
  place.push_back(amx_stores[k].line == li ? amx_store_place(amx_stores[k], order) : -1);

  for (int j = 0; j <= order.size(); j++) begin
    vh_tb_txn t;
    foreach (amx_stores[k])
    if (place[k] == j) begin
      if (amx_stores[k].old_data != value)
        amx_mismatch(li, order, j, $sformatf(
                     "line %0d: core %0d held data other than the serial value when it stored (cycle %0d)",
                     li,
                     amx_stores[k].core,
                     amx_stores[k].at / 4
                     ));
      value = amx_stores[k].new_data;
      checked++;
    end
    if (j == order.size()) break;
    t = amx_op[order[j]];

    if (is_atomic(t.opc)) begin
      int n = 1 << t.size;
      int off = int'(t.addr[5:0]);
      bit [63:0] old = get_bytes(value, off, n);
      bit [63:0] result = atomic_apply(t.opc, t.size, old, t.operand, t.compare);
      if (t.psn != 0 || t.data[63:0] != old || (t.data[255:0] >> (n * 8)) != 0)
        amx_mismatch(li, order, j, $sformatf(
                     "%s: old value %h psn %b, serial value %h",
                     amx_where(
                         li, j, order[j]
                     ),
                     t.data[63:0],
                     t.psn,
                     old
                     ));
      if (t.opc == VH_REQ_ATOM_CAS && result != old) swapped++;
      for (int i = 0; i < n; i++) value[(off+i)*8+:8] = result[i*8+:8];
      checked++;
    end else begin
      case (t.opc)
        VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL:
        for (int i = 0; i < 64; i++) if (t.wbe[i]) value[i*8+:8] = t.wdata[i*8+:8];
        VH_REQ_WB_DIRTY, VH_REQ_WB_CLEAN: begin
          if (!amx_inval[order[j]] && amx_wb_data[order[j]] != value)
            amx_mismatch(
                li, order, j, $sformatf(
                "%s: written-back data differs from the serial value", amx_where(li, j, order[j])));
          if (!amx_inval[order[j]]) checked++;
        end
        VH_REQ_RD_SHARED, VH_REQ_RD_UNIQUE, VH_REQ_RD_NOSNP, VH_REQ_UPGRADE:
        if (t.beats == 2'b11) begin
          if (t.psn != 0 || t.data != value)
            amx_mismatch(
                li, order, j, $sformatf(
                "%s: data differs from the serial value (psn %b)", amx_where(li, j, order[j]), t.psn
                ));
          checked++;
        end
        default: ;
      endcase
    end
  end
  return value;
endfunction

// Completions of one line leave in acceptance order. A WriteNoSnp completes with its
// CompDBIDResp when it is accepted, so it stays out.
function void amx_completion_order(int li);
  int order[$];
  int last = -1;
  amx_sequence(li, order);
  foreach (order[j]) begin
    vh_tb_txn t = amx_op[order[j]];
    if (t.opc inside {VH_REQ_WR_NOSNP_FULL, VH_REQ_WR_NOSNP_PTL}) continue;
    if (last >= 0 && t.t_done < amx_op[last].t_done)
      env.fail($sformatf(
               "%s completed at cycle %0d, before %s accepted ahead of it completed at %0d",
               amx_where(
                   li, j, order[j]
               ),
               t.t_done,
               amx_op[last].describe(),
               amx_op[last].t_done
               ));
    last = order[j];
  end
endfunction

// "The slice keeps the line's tracker until the CompAck arrives, so a later snoop for the
// line cannot reach the requester ahead of its data." We also count the snoops of a later
// request that reach a core still waiting for an atomic's CompData, which the early
// hand-over allows.
function void amx_snoop_order(ref int behind_atomic, ref int behind_atomic_by_atomic);
  foreach (amx_snoops[k]) begin
    int q = amx_snoops[k].op;
    bit atomic_owed = 0;
    if (q < 0) continue;
    foreach (amx_op[i]) begin
      vh_tb_txn t = amx_op[i];
      if (t.node != amx_snoops[k].tgt || amx_line_of[i] != amx_snoops[k].line ||
          amx_arrival[i] >= amx_arrival[q])
        continue;
      if (amx_has_ack(t) && t.t_done * 4 > amx_snoops[k].at)
        env.fail($sformatf(
                 "snoop opcode %0d of %s reached core %0d at cycle %0d, before the data of its %s accepted earlier (done %0d)",
                 amx_snoops[k].opc,
                 amx_op[q].describe(),
                 amx_snoops[k].tgt,
                 amx_snoops[k].at / 4,
                 t.describe(),
                 t.t_done
                 ));
      if (is_atomic(t.opc) && t.t_done * 4 > amx_snoops[k].at) atomic_owed = 1;
    end
    if (atomic_owed) begin
      behind_atomic++;
      if (is_atomic(amx_op[q].opc)) behind_atomic_by_atomic++;
    end
  end
endfunction

// Snoops of an atomic that leave before the CompData of the atomic just ahead of it on the
// line, which the early hand-over allows
function int amx_early_snoops();
  int count = 0;
  foreach (amx_lines[li]) begin
    int order[$];
    int pos  [int];
    amx_sequence(li, order);
    foreach (order[j]) pos[order[j]] = j;
    foreach (amx_snoops[k]) begin
      int q = amx_snoops[k].op;
      vh_tb_txn ahead;
      if (q < 0 || amx_snoops[k].line != li || pos[q] == 0 || !is_atomic(amx_op[q].opc)) continue;
      ahead = amx_op[order[pos[q]-1]];
      if (is_atomic(ahead.opc) && ahead.t_done * 4 > amx_snoops[k].at) count++;
    end
  end
  return count;
endfunction

// Cores and I/O agents mix every request kind on one line or on a few lines of one set
task t_amo_mix(string name, int lines_n);
  int len = 50000;
  int store_pct = 20;
  int release_permille = 15;
  int rate = 6;
  int depth = 12;
  int set = 611;
  int checked = 0;
  int swapped = 0;
  int behind = 0;
  int behind_by_atomic = 0;
  int retried = 0;
  int kinds[32];
  ldata_t start_value[$];
  void'($value$plusargs("cycles=%d", len));
  void'($value$plusargs("rate=%d", rate));
  void'($value$plusargs("depth=%d", depth));
  void'($value$plusargs("store_pct=%d", store_pct));
  void'($value$plusargs("release_permille=%d", release_permille));
  start();
  env.chk.llc_holder = 1;

  amx_op.delete();
  amx_line_of.delete();
  amx_arrival.delete();
  amx_arrivals.delete();
  amx_inval.delete();
  amx_wb_data.delete();
  amx_by_id.delete();
  amx_stores.delete();
  amx_snoops.delete();
  amx_lines.delete();
  amx_hint.delete();
  amx_open.delete();
  amx_pending.delete();
  for (int k = 0; k < lines_n; k++) begin
    line_t line = env.line_at(set, 40 + 3 * k);
    vh_tb_history history = env.chk.get(line);
    amx_lines.push_back(line);
    start_value.push_back(env.chk.current(line));
    amx_hint.push_back(env.chk.current(line));
    amx_pending.push_back(0);
    // The replay below judges these lines, so the history checker only keeps their reads
    history.open = 1;
  end
  foreach (nd[n]) begin
    nd[n].qos = 2'(env.rng.range(0, 3));
    nd[n].max_out = 4;
  end
  amx_watching = 1;
  fork
    amx_watch();
  join_none

  // Traffic
  for (int cycle = 0; cycle < len; cycle++) begin
    @(posedge env.vif.clk);
    for (int n = 0; n < VH_RQ_N; n++) begin
      int li = env.rng.range(0, lines_n - 1);
      if (nd[n].outstanding() >= nd[n].max_out || amx_pending[li] >= depth) continue;
      if (!env.rng.chance(rate)) continue;
      if (n < VH_CORE_N) amx_core_op(n, li);
      else amx_io_op(n, li);
    end
    amx_held_lines(store_pct, release_permille);
    for (int k = amx_open.size() - 1; k >= 0; k--)
    if (amx_op[amx_open[k]].done) begin
      amx_learn(amx_op[amx_open[k]]);
      amx_pending[amx_line_of[amx_open[k]]]--;
      amx_open.delete(k);
    end
  end
  settle();

  // Every core gives its copies up, and an agent reads each line through the slice
  for (int n = 0; n < VH_CORE_N; n++)
    foreach (amx_lines[li])
      if (nd[n].state(amx_lines[li]) != VH_ST_I)
        amx_register(nd[n].evict_line(amx_lines[li], env.rng.chance(50) ? WB_CLEAN : WB_EVICT));
  settle();
  foreach (amx_lines[li])
    amx_register(nd[32+li%8].read_nosnp(addr_of(amx_lines[li]), VH_SIZE_LINE));
  settle();
  amx_watching = 0;

  // Every request accepted exactly once
  foreach (amx_op[i]) begin
    expect_that(amx_op[i].done, $sformatf("%s never completed", amx_op[i].describe()));
    expect_that(amx_arrivals[i] == 1, $sformatf(
                "%s: %0d accepted arrivals", amx_op[i].describe(), amx_arrivals[i]));
    retried += amx_op[i].retries;
    kinds[amx_op[i].opc]++;
  end
  amx_bind_snoops();

  foreach (amx_lines[li]) begin
    ldata_t final_value;
    ldata_t mem_line;
    lpsn_t  mem_psn;
    final_value = amx_replay(li, start_value[li], checked, swapped);
    amx_completion_order(li);
    if (env.arrays.llt_way(amx_lines[li]) < 0) begin
      env.mem.peek(amx_lines[li], mem_line, mem_psn);
      expect_that(mem_line == final_value && mem_psn == 0, $sformatf(
                  "line %0d: memory holds other data than the last of the serial order", li));
    end
    // The replay has judged every read of the line, so the history checker takes the result
    for (int r = env.chk.deferred.size() - 1; r >= 0; r--)
    if (env.chk.deferred[r].line == amx_lines[li]) env.chk.deferred.delete(r);
    env.chk.home_end(amx_lines[li], final_value, '0, env.now);
  end
  amx_snoop_order(behind, behind_by_atomic);

  $display("NOTE %s: %0d requests on %0d line(s), %0d retried, %0d stores, %0d values checked",
           name, amx_op.size(), lines_n, retried, amx_stores.size(), checked);
  $display(
      "NOTE %s: atomics %0d (CAS %0d swapped %0d), RS %0d, RU %0d, Upgrade %0d, RNS %0d, WNS %0d/%0d, WBD %0d, WBC %0d, Evict %0d",
      name,
      kinds[VH_REQ_ATOM_ADD] + kinds[VH_REQ_ATOM_SWAP] + kinds[VH_REQ_ATOM_CAS] + kinds[VH_REQ_ATOM_SMIN] + kinds[VH_REQ_ATOM_SMAX] + kinds[VH_REQ_ATOM_UMIN] + kinds[VH_REQ_ATOM_UMAX],
      kinds[VH_REQ_ATOM_CAS], swapped, kinds[VH_REQ_RD_SHARED], kinds[VH_REQ_RD_UNIQUE],
      kinds[VH_REQ_UPGRADE], kinds[VH_REQ_RD_NOSNP], kinds[VH_REQ_WR_NOSNP_FULL],
      kinds[VH_REQ_WR_NOSNP_PTL], kinds[VH_REQ_WB_DIRTY], kinds[VH_REQ_WB_CLEAN],
      kinds[VH_REQ_EVICT]);
  $display(
      "NOTE %s: %0d snoops, %0d of an atomic ahead of its predecessor's CompData, %0d to a core still owed an atomic's CompData (%0d of an atomic)",
      name, amx_snoops.size(), amx_early_snoops(), behind, behind_by_atomic);
  env.finish();
endtask
