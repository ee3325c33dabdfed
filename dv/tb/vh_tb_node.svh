// Requester model: a MOESI private L2 for nodes 0 to 31, a plain agent for I/O nodes
class vh_tb_line_q;
  line_t q[$];
endclass

class vh_tb_node;
  vh_tb_env env;
  int id;
  bit is_core;

  // Private cache
  vh_tb_cline lines[line_t];
  vh_tb_line_q members[int];
  int l2_sets;
  int l2_ways;

  // Outstanding work
  vh_tb_txn txns[int];
  vh_tb_txn line_txn[line_t];
  vh_tb_wb wbs[line_t];
  vh_tb_txn_q grant_wait[4];
  snp_t snpq[$];
  longint snp_due[$];
  int next_txn;

  // Knobs
  int snp_delay_min;
  int snp_delay_max;
  bit [1:0] qos;
  int max_out;
  int dup_snp_resp;
  // The next SnpResp carries this undefined state instead of its own, when not 0
  bit [2:0] bad_state_next;
  bit [8:0] bad_state_htid;
  int extra_beat_next;
  bit extra_beat_flip;

  // Snoop misbehavior: data home cut to the beats in the mask, a dirty forwarding snoop
  // answered with data home only, a back-invalidation never answered
  int snp_data_left;
  bit [1:0] snp_data_mask;
  int no_fwd_next;
  int lose_bi_next;
  // The next SnpUnique to a clean line is answered in the line's own state and the line kept
  int keep_next;
  bit hold_grants;
  vh_tb_txn held_grants[$];

  // CompAck and the resend after PCrdGrant leave after a random delay when the maximum is not
  // 0. A line with its CompAck still waiting counts as busy.
  int ack_delay_min;
  int ack_delay_max;
  int resend_delay_min;
  int resend_delay_max;
  vh_tb_txn ack_q[$];
  longint ack_due[$];
  int ack_wait[line_t];
  vh_tb_txn resend_q[$];
  longint resend_due[$];

  // A back-invalidation of this line is held in lost_bi until the test serves it
  bit hold_bi_valid;
  line_t hold_bi_line;

  // The next back-invalidation is held and answered only when its entry snoops this core
  // again with the same HTID, or on the fourth later use of the entry. That newer one is
  // then held in lost_bi. State 0 off, 1 armed, 2 holding, 3 answered.
  int late_bi_state;
  snp_t late_bi;
  int late_bi_reuses;
  longint late_bi_at;

  // Withheld snoop answers. The snoop takes effect at once, but its SnpResp, and its SnpData
  // too for hold_data_next, waits in the held queues until the test sends it.
  int hold_rsp_next;
  int hold_data_next;
  rsp_t held_rsp[$];
  snp_t held_snp[$];
  fbits_t held_dat[$];
  longint rsp_sent_at;

  // Random late answers, for snoops that find the line SC and take no data. They cross no
  // request of this node for the line unless late_busy is set.
  int late_pct;
  int late_min;
  int late_max;
  rsp_t late_q[$];
  longint late_due[$];
  int late_count;
  bit late_busy;

  // Failed node. A silent node keeps every snoop it gets in silent_snp and sends no SnpResp,
  // SnpData, WrData or CompAck from then on.
  bit silent;
  snp_t silent_snp[$];
  longint silent_snp_at[$];

  // Withheld write data, sent by release_wrdata
  int hold_wrdata_next;
  fbits_t held_wrdata[$];
  bit [8:0] held_wrdata_htid;

  // What the misbehavior hit
  line_t cut_line;
  ldata_t cut_data;
  lpsn_t cut_psn;
  int cut_count;
  int wbpend_sent;
  snp_t lost_bi;
  longint lost_bi_at;
  snp_t bi_seen[$];
  longint bi_seen_at[$];

  // Counters
  int snp_seen[8];
  int retry_count;
  int late_retry_count;
  int grant_count;
  int decline_count;
  int done_count;
  int lines_received;

  function new(vh_tb_env env, int id);
    this.env = env;
    this.id = id;
    is_core = id < VH_CORE_N;
    l2_sets = 1024;
    l2_ways = 8;
    snp_delay_min = 0;
    snp_delay_max = 4;
    max_out = 4;
    for (int c = 0; c < 4; c++) grant_wait[c] = new();
  endfunction

  function void reset();
    lines.delete();
    members.delete();
    txns.delete();
    line_txn.delete();
    wbs.delete();
    for (int c = 0; c < 4; c++) grant_wait[c].q.delete();
    snpq.delete();
    snp_due.delete();
    held_rsp.delete();
    held_snp.delete();
    held_dat.delete();
    late_q.delete();
    late_due.delete();
    silent_snp.delete();
    silent_snp_at.delete();
    held_wrdata.delete();
    ack_q.delete();
    ack_due.delete();
    ack_wait.delete();
    resend_q.delete();
    resend_due.delete();
  endfunction

  // Queries
  function bit [2:0] state(line_t line);
    return lines.exists(line) ? lines[line].st : VH_ST_I;
  endfunction

  function bit busy(line_t line);
    return line_txn.exists(line) || wbs.exists(line) || ack_wait.exists(line);
  endfunction

  function int outstanding();
    return txns.num();
  endfunction

  function bit idle();
    return txns.num() == 0 && wbs.num() == 0 && snpq.size() == 0 && late_q.size() == 0 &&
        ack_q.size() == 0;
  endfunction

  function int l2_set(line_t line);
    return int'(line[19:0]) % l2_sets;
  endfunction

  // Request issue
  function vh_tb_txn request(bit [4:0] opc, bit [47:0] addr, bit [2:0] size);
    vh_tb_txn t = new(id, opc, addr, size);
    int tid = -1;
    // IDs 254 and 255 are kept for raw flits that must never be answered
    for (int k = 0; k < 254; k++) begin
      int c = (next_txn + k) % 254;
      if (!txns.exists(c)) begin
        tid = c;
        break;
      end
    end
    if (tid < 0) env.fail($sformatf("node %0d ran out of transaction IDs", id));
    next_txn = (tid + 1) % 254;
    t.txnid = 8'(tid);
    t.qos = qos;
    t.t_issue = env.now;
    txns[tid] = t;
    if (is_core) line_txn[t.line] = t;
    send_req(t);
    return t;
  endfunction

  function void send_req(vh_tb_txn t);
    req_t r;
    r.opc = t.opc;
    r.src = 7'(id);
    r.tgt = env.home_id;
    r.txnid = t.txnid;
    r.qos = t.qos;
    r.credited = t.credited;
    r.size = t.size;
    r.addr = t.addr;
    t.t_send = env.now;
    env.mesh.send(CH_REQ, id, fbits_t'(req_pack(r)));
  endfunction

  function vh_tb_txn read_shared(line_t line);
    return request(VH_REQ_RD_SHARED, addr_of(line), VH_SIZE_LINE);
  endfunction

  function vh_tb_txn read_unique(line_t line);
    return request(VH_REQ_RD_UNIQUE, addr_of(line), VH_SIZE_LINE);
  endfunction

  function vh_tb_txn upgrade(line_t line);
    return request(VH_REQ_UPGRADE, addr_of(line), VH_SIZE_LINE);
  endfunction

  function vh_tb_txn prefetch(line_t line);
    return request(VH_REQ_PREFETCH, addr_of(line), VH_SIZE_LINE);
  endfunction

  function vh_tb_txn read_nosnp(bit [47:0] addr, bit [2:0] size);
    return request(VH_REQ_RD_NOSNP, addr, size);
  endfunction

  function vh_tb_txn clean_shared(line_t line);
    return request(VH_REQ_CLEAN_SHARED, addr_of(line), VH_SIZE_LINE);
  endfunction

  function vh_tb_txn write_nosnp(bit [47:0] addr, bit [2:0] size, ldata_t d, lbe_t be);
    vh_tb_txn t;
    bit full = (size == VH_SIZE_LINE) && (be == '1);
    t = request(full ? VH_REQ_WR_NOSNP_FULL : VH_REQ_WR_NOSNP_PTL, addr, size);
    t.wdata = d;
    t.wbe = be;
    t.wpsn = '0;
    return t;
  endfunction

  function vh_tb_txn atomic(bit [4:0] opc, bit [47:0] addr, bit [2:0] size, bit [63:0] operand,
                            bit [63:0] compare);
    vh_tb_txn t = request(opc, addr, size);
    t.operand = operand;
    t.compare = compare;
    return t;
  endfunction

  // Local stores need the line unique
  function void write_local(line_t line);
    vh_tb_cline cl;
    int word;
    if (!lines.exists(line) || !is_unique(lines[line].st))
      env.fail($sformatf("node %0d local write to %h in state %s", id, line, st_name(state(line))));
    cl = lines[line];
    word = env.rng.range(0, 7);
    cl.data[word*64+:64] = {8'hc0, 8'(id), env.stamp};
    env.stamp++;
    cl.psn[word] = 0;
    set_line_state(line, VH_ST_UD);
    env.chk.core_write(line, cl.data, cl.psn);
  endfunction

  function void set_line_state(line_t line, bit [2:0] st);
    bit [2:0] old_st = lines[line].st;
    lines[line].st = st;
    env.chk.set_state(id, line, old_st, st);
  endfunction

  function void install(line_t line, bit [2:0] st, ldata_t d, lpsn_t p);
    vh_tb_cline cl;
    if (!lines.exists(line)) begin
      int set = l2_set(line);
      if (!members.exists(set)) members[set] = new();
      if (members[set].q.size() >= l2_ways) make_room(set);
      cl = new();
      cl.st = VH_ST_I;
      lines[line] = cl;
      members[set].q.push_back(line);
    end
    cl = lines[line];
    cl.data = d;
    cl.psn = p;
    set_line_state(line, st);
    lines_received++;
  endfunction

  function void make_room(int set);
    line_t cand[$];
    foreach (members[set].q[i]) if (!busy(members[set].q[i])) cand.push_back(members[set].q[i]);
    if (cand.size() == 0) return;
    evict_line(cand[env.rng.range(0, cand.size()-1)], env.rng.chance(50) ? WB_CLEAN : WB_EVICT);
  endfunction

  function void drop_line(line_t line);
    int set = l2_set(line);
    if (!lines.exists(line)) return;
    set_line_state(line, VH_ST_I);
    lines.delete(line);
    foreach (members[set].q[i])
    if (members[set].q[i] == line) begin
      members[set].q.delete(i);
      break;
    end
  endfunction

  // Clean copies may be dropped without telling the home
  function void silent_drop(line_t line);
    if (lines.exists(line) && is_dirty(lines[line].st))
      env.fail($sformatf("testbench dropped dirty line %h silently", line));
    drop_line(line);
  endfunction

  // Start a writeback; a dirty line always goes as WriteBackDirty
  function vh_tb_txn evict_line(line_t line, int pref);
    vh_tb_wb wb = new();
    vh_tb_cline cl = lines[line];
    bit [4:0] opc;
    if (busy(line)) env.fail($sformatf("testbench evicts busy line %h", line));
    wb.st   = cl.st;
    wb.data = cl.data;
    wb.psn  = cl.psn;
    if (is_dirty(cl.st)) wb.kind = WB_DIRTY;
    else wb.kind = (pref == WB_EVICT) ? WB_EVICT : WB_CLEAN;
    wb.has_data = (wb.kind != WB_EVICT);
    drop_line(line);
    wbs[line] = wb;
    opc = (wb.kind == WB_DIRTY) ? VH_REQ_WB_DIRTY :
          (wb.kind == WB_CLEAN) ? VH_REQ_WB_CLEAN : VH_REQ_EVICT;
    wb.txn = request(opc, addr_of(line), VH_SIZE_LINE);
    return wb.txn;
  endfunction

  function void complete(vh_tb_txn t);
    t.done   = 1;
    t.t_done = env.now;
    txns.delete(int'(t.txnid));
    if (line_txn.exists(t.line) && line_txn[t.line] == t) line_txn.delete(t.line);
    done_count++;
    env.on_done(t);
  endfunction

  function void send_ack(vh_tb_txn t);
    if (t.no_ack || silent) return;
    if (ack_delay_max > 0) begin
      ack_q.push_back(t);
      ack_due.push_back(env.now + env.rng.range(ack_delay_min, ack_delay_max));
      if (ack_wait.exists(t.line)) ack_wait[t.line]++;
      else ack_wait[t.line] = 1;
      return;
    end
    send_ack_now(t);
  endfunction

  function void send_ack_now(vh_tb_txn t);
    rsp_t r = '{default: 0};
    r.opc   = VH_RSP_COMP_ACK;
    r.src   = 7'(id);
    r.tgt   = env.home_id;
    r.txnid = t.txnid;
    r.htid  = t.htid;
    env.mesh.send(CH_RSP, id, fbits_t'(rsp_pack(r)));
    if (t.dup_ack) begin
      env.mesh.send(CH_RSP, id, fbits_t'(rsp_pack(r)));
      env.injected[VH_EV_ACK_STRAY]++;
    end
  endfunction

  function void send_wrdata(vh_tb_txn t, ldata_t d, lbe_t be, lpsn_t p, bit inval, int beats);
    bit hold = hold_wrdata_next > 0;
    if (t.no_data || silent) return;
    if (hold) begin
      hold_wrdata_next--;
      held_wrdata_htid = t.htid;
    end
    if (extra_beat_next > 0) begin
      extra_beat_next--;
      t.extra_beat = 1;
    end
    if (t.extra_beat) env.injected[VH_EV_DAT_STRAY]++;
    for (int b = 0; b < beats + t.extra_beat; b++) begin
      dat_t w = '{default: 0};
      w.opc = VH_DAT_WR_DATA;
      w.src = 7'(id);
      w.tgt = env.home_id;
      w.txnid = t.txnid;
      w.htid = t.htid;
      w.inval = inval;
      w.beat = b[0];
      w.be = be[b[0]*32+:32];
      w.psn = p[b[0]*4+:4];
      w.data = d[b[0]*256+:256];
      if (b >= beats && extra_beat_flip) begin
        w.data = ~w.data;
        w.be   = '1;
      end
      if (hold) held_wrdata.push_back(dat_pack(w));
      else env.mesh.send(CH_DAT, id, dat_pack(w));
    end
  endfunction

  function vh_tb_txn find(bit [7:0] txnid, string what);
    if (!txns.exists(int'(txnid))) begin
      env.fail($sformatf("node %0d got %s for txnid %0d with nothing outstanding", id, what, txnid
               ));
      return null;
    end
    return txns[int'(txnid)];
  endfunction

  // Responses from the slice
  function void receive_rsp(rsp_t r);
    vh_tb_txn t;
    if (r.opc == VH_RSP_PCRD_GRANT) begin
      grant_count++;
      if (grant_wait[r.qos].q.size() == 0) begin
        env.fail($sformatf("node %0d got PCrdGrant class %0d with no retried request", id, r.qos));
        return;
      end
      t = grant_wait[r.qos].q.pop_front();
      t.wait_grant = 0;
      t.credited = 1;
      if (hold_grants) held_grants.push_back(t);
      else if (resend_delay_max > 0) begin
        resend_q.push_back(t);
        resend_due.push_back(env.now + env.rng.range(resend_delay_min, resend_delay_max));
      end else send_req(t);
      return;
    end
    t = find(r.txnid, $sformatf("RSP opcode %0d", r.opc));
    if (t == null) return;
    if (t.wait_grant)
      env.fail($sformatf("%s: RSP %0d while waiting for a grant", t.describe(), r.opc));
    case (r.opc)
      VH_RSP_RETRY_ACK: begin
        // A credited resend whose grant was reclaimed is taken as new and may be retried. The
        // reference monitor checks that no live grant was there for it.
        if (t.credited) late_retry_count++;
        if (r.qos != t.qos) env.fail($sformatf("%s: RetryAck class %0d", t.describe(), r.qos));
        retry_count++;
        t.retries++;
        t.wait_grant = 1;
        grant_wait[r.qos].q.push_back(t);
      end
      VH_RSP_DECLINED: begin
        if (t.opc != VH_REQ_PREFETCH) env.fail($sformatf("%s: Declined", t.describe()));
        decline_count++;
        t.declined = 1;
        complete(t);
      end
      VH_RSP_COMP: handle_comp(t, r);
      VH_RSP_COMP_DBID, VH_RSP_DBID: handle_dbid(t, r);
      default: env.fail($sformatf("%s: unexpected RSP opcode %0d", t.describe(), r.opc));
    endcase
  endfunction

  function void handle_comp(vh_tb_txn t, rsp_t r);
    t.got_comp = 1;
    t.htid = r.htid;
    t.resp = r.resp;
    t.err = r.err;
    if (r.err == VH_ERR_DERR) begin
      if (!t.expect_err) env.fail($sformatf("%s: Comp with DERR", t.describe()));
      if (t.opc == VH_REQ_EVICT || t.opc == VH_REQ_WB_DIRTY || t.opc == VH_REQ_WB_CLEAN)
        wbs.delete(t.line);
      complete(t);
      return;
    end
    case (t.opc)
      VH_REQ_UPGRADE, VH_REQ_EXCL_STORE: begin
        if (t.opc == VH_REQ_EXCL_STORE && r.err == VH_ERR_EXFAIL) begin
          send_ack(t);
          complete(t);
          return;
        end
        if (t.opc == VH_REQ_EXCL_STORE && r.err != VH_ERR_EXOK)
          env.fail($sformatf("%s: Comp err %0d", t.describe(), r.err));
        if (t.opc == VH_REQ_UPGRADE && r.err != VH_ERR_OK)
          env.fail($sformatf("%s: Comp err %0d", t.describe(), r.err));
        if (!lines.exists(t.line))
          env.fail($sformatf("%s: Comp although the copy was invalidated", t.describe()));
        else if (!is_unique(r.resp))
          env.fail($sformatf("%s: Comp grants %s", t.describe(), st_name(r.resp)));
        else begin
          if (r.resp == VH_ST_UC && is_dirty(lines[t.line].st))
            env.fail($sformatf("%s: Comp UC for a line held dirty", t.describe()));
          set_line_state(t.line, r.resp);
        end
        send_ack(t);
        complete(t);
      end
      VH_REQ_EVICT: begin
        if (r.err != VH_ERR_OK) env.fail($sformatf("%s: Comp err %0d", t.describe(), r.err));
        wbs.delete(t.line);
        complete(t);
      end
      VH_REQ_CLEAN_SHARED, VH_REQ_MAKE_INVALID: begin
        if (r.err != VH_ERR_OK) env.fail($sformatf("%s: Comp err %0d", t.describe(), r.err));
        complete(t);
      end
      default: env.fail($sformatf("%s: unexpected Comp", t.describe()));
    endcase
  endfunction

  function void handle_dbid(vh_tb_txn t, rsp_t r);
    bit is_wb = (t.opc == VH_REQ_WB_DIRTY || t.opc == VH_REQ_WB_CLEAN);
    bit is_wns = (t.opc == VH_REQ_WR_NOSNP_FULL || t.opc == VH_REQ_WR_NOSNP_PTL);
    t.htid = r.htid;
    t.got_dbid = 1;
    if (r.opc == VH_RSP_COMP_DBID && is_wb) begin
      vh_tb_wb wb = wbs[t.line];
      send_wrdata(t, wb.data, '1, wb.psn, wb.inval, 2);
      wbs.delete(t.line);
      complete(t);
    end else if (r.opc == VH_RSP_COMP_DBID && is_wns) begin
      send_wrdata(t, t.wdata, t.wbe, t.wpsn, 0, 2);
      complete(t);
    end else if (r.opc == VH_RSP_DBID && is_atomic(t.opc)) begin
      ldata_t d = '0;
      lbe_t be = '0;
      int n = 1 << t.size;
      d[63:0]   = t.operand;
      d[127:64] = t.compare;
      for (int i = 0; i < n; i++) be[i] = 1;
      if (t.opc == VH_REQ_ATOM_CAS) for (int i = 0; i < n; i++) be[8+i] = 1;
      send_wrdata(t, d, be, t.wpsn, 0, 1);
    end else env.fail($sformatf("%s: unexpected RSP opcode %0d", t.describe(), r.opc));
  endfunction

  // Data from the slice or forwarded by a peer
  function void receive_dat(dat_t d, bit from_peer);
    vh_tb_txn t;
    bit one_beat;
    if (d.opc != VH_DAT_COMP_DATA) begin
      env.fail($sformatf("node %0d got DAT opcode %0d", id, d.opc));
      return;
    end
    t = find(d.txnid, "CompData");
    if (t == null) return;
    if (t.wait_grant) env.fail($sformatf("%s: CompData while waiting for a grant", t.describe()));
    one_beat = is_atomic(t.opc);
    if (one_beat && d.beat != 0) env.fail($sformatf("%s: atomic CompData beat 1", t.describe()));
    if (t.beats[d.beat]) env.fail($sformatf("%s: CompData beat %0d twice", t.describe(), d.beat));
    if (t.beats == 0) begin
      t.htid = d.htid;
      t.resp = d.resp;
      t.err = d.err;
      t.t_first_data = env.now;
      t.data_src = d.src;
    end else if (t.htid != d.htid || t.resp != d.resp || t.err != d.err)
      env.fail($sformatf("%s: CompData beats disagree", t.describe()));
    // Memory's beat 0 may follow only a streamed beat, never the zero beat 1 of a close
    if (t.timeout_ok && d.beat == 0 && t.beats[1] && zero_beat(t, 1) && !zero_beat_of(d))
      env.fail($sformatf("%s: memory's beat 0 after the zero beat 1 of a timeout", t.describe()));
    t.beats[d.beat] = 1;
    t.data[d.beat*256+:256] = d.data;
    t.psn[d.beat*4+:4] = d.psn;
    if (one_beat || t.beats == 2'b11) finish_data(t);
  endfunction

  function void finish_data(vh_tb_txn t);
    if (t.err == VH_ERR_DERR && t.expect_err) begin
      if (t.resp != VH_ST_I || t.data != '0 || t.psn != (is_atomic(t.opc) ? 8'h0f : 8'hff))
        env.fail($sformatf(
                 "%s: error CompData resp %s psn %b data not zero %0d",
                 t.describe(),
                 st_name(
                     t.resp
                 ),
                 t.psn,
                 t.data != '0
                 ));
      complete(t);
      return;
    end
    if (t.expect_err)
      env.fail($sformatf("%s: CompData err %0d, expected DERR", t.describe(), t.err));

    // A read closed by the tracker timeout gets zeros with every poison bit set for each beat
    // that memory had not sent, so beat 1 alone when the timeout fell between the two
    if (t.timeout_ok && is_atomic(t.opc) && t.data == '0 && t.psn == 8'h0f) t.expect_poison = 1;
    if (t.timeout_ok && !is_atomic(t.opc)) begin
      if (zero_beat(t, 0) && zero_beat(t, 1)) t.expect_poison = 1;
      else if (zero_beat(t, 0))
        env.fail($sformatf("%s: zero beat 0 of a timeout and memory's beat 1", t.describe()));
      else if (zero_beat(t, 1)) begin
        streamed_half(t);
        return;
      end
    end
    // An Upgrade or ExclStore of an unconfirmed line is served as ReadUnique, with data that
    // replaces a clean copy still held
    if ((t.opc == VH_REQ_UPGRADE || t.opc == VH_REQ_EXCL_STORE) && state(t.line) == VH_ST_SC)
      drop_line(t.line);
    if (t.expect_poison) begin
      lpsn_t want = is_atomic(t.opc) ? 8'h0f : 8'hff;
      if (t.data != '0 || t.psn != want)
        env.fail(
            $sformatf(
            "%s: timed-out read returned psn %b, data zero %0d", t.describe(), t.psn, t.data == '0
            ));
      if (t.opc != VH_REQ_RD_NOSNP && !is_atomic(t.opc)) begin
        if (lines.exists(t.line)) env.fail($sformatf("%s: line already held", t.describe()));
        install(t.line, (t.resp == VH_ST_I) ? VH_ST_SC : t.resp, t.data, t.psn);
        send_ack(t);
      end
      complete(t);
      return;
    end
    case (t.opc)
      VH_REQ_RD_SHARED, VH_REQ_PREFETCH, VH_REQ_EXCL_LOAD: begin
        bit [1:0] want = (t.opc == VH_REQ_EXCL_LOAD) ? VH_ERR_EXOK : VH_ERR_OK;
        // A forwarding snoopee cannot know the request was exclusive
        bit peer = t.data_src != int'(env.home_id);
        if (t.err != want && !(peer && t.err == VH_ERR_OK))
          env.fail($sformatf("%s: CompData err %0d", t.describe(), t.err));
        if (t.resp != VH_ST_SC && t.resp != VH_ST_UC && !(t.allow_ud && t.resp == VH_ST_UD))
          env.fail($sformatf("%s: CompData grants %s", t.describe(), st_name(t.resp)));
        if (lines.exists(t.line)) env.fail($sformatf("%s: line already held", t.describe()));
        env.chk.read(t.line, t.data, t.psn, t.t_issue, id, opc_name(t.opc));
        install(t.line, t.resp, t.data, t.psn);
        send_ack(t);
        complete(t);
      end
      VH_REQ_RD_UNIQUE, VH_REQ_UPGRADE, VH_REQ_EXCL_STORE: begin
        bit [1:0] want = (t.opc == VH_REQ_EXCL_STORE) ? VH_ERR_EXOK : VH_ERR_OK;
        bit peer = t.data_src != int'(env.home_id);
        if (t.err != want && !(peer && t.err == VH_ERR_OK))
          env.fail($sformatf("%s: CompData err %0d", t.describe(), t.err));
        if (!is_unique(t.resp))
          env.fail($sformatf("%s: CompData grants %s", t.describe(), st_name(t.resp)));
        // An Upgrade on an unconfirmed line is served with data even when the copy survived
        if (lines.exists(t.line) && !(t.opc != VH_REQ_RD_UNIQUE && lines[t.line].st == VH_ST_SC))
          env.fail($sformatf(
                   "%s: CompData although the line is still held in %s",
                   t.describe(),
                   st_name(
                       lines[t.line].st
                   )
                   ));
        env.chk.read(t.line, t.data, t.psn, t.t_issue, id, opc_name(t.opc));
        install(t.line, t.resp, t.data, t.psn);
        send_ack(t);
        complete(t);
      end
      VH_REQ_RD_NOSNP: begin
        if (t.err != VH_ERR_OK || t.resp != VH_ST_I)
          env.fail($sformatf("%s: CompData err %0d resp %s", t.describe(), t.err, st_name(t.resp)));
        env.chk.read(t.line, t.data, t.psn, t.t_issue, id, opc_name(t.opc));
        if (t.readback) begin
          bit differ = t.psn != t.expect_psn;
          // Poisoned chunks carry no defined data
          for (int c = 0; c < 8; c++)
          if (!t.psn[c] && t.data[c*64+:64] != t.expect_data[c*64+:64]) differ = 1;
          if (differ)
            env.fail($sformatf("%s: read-back after own write returned other data", t.describe()));
        end
        complete(t);
      end
      default: begin
        if (is_atomic(t.opc)) begin
          if (t.err != VH_ERR_OK || t.resp != VH_ST_I)
            env.fail($sformatf("%s: CompData err %0d resp %s", t.describe(), t.err, st_name(t.resp)
                     ));
          if (!t.got_dbid) env.fail($sformatf("%s: CompData before DBIDResp", t.describe()));
          complete(t);
        end else env.fail($sformatf("%s: unexpected CompData", t.describe()));
      end
    endcase
  endfunction

  // Zero data with every poison bit set, as a timeout sends for a missing beat
  function bit zero_beat(vh_tb_txn t, int b);
    return t.data[b*256+:256] == '0 && t.psn[b*4+:4] == 4'hf;
  endfunction

  function bit zero_beat_of(dat_t d);
    return d.data == '0 && d.psn == 4'hf;
  endfunction

  // Memory's beat 0 and the zero beat 1 of a timeout. Beat 0 must match a version of the
  // line in the read's window. A home write still open on the line leaves that undecided,
  // and we fail rather than pass it.
  function void streamed_half(vh_tb_txn t);
    vh_tb_history h = env.chk.get(t.line);
    bit found = 0;
    for (int i = h.v.size() - 1; i >= 0 && !found; i--) begin
      bit same = h.v[i].p[3:0] == t.psn[3:0];
      if (h.v[i].ends < t.t_issue) break;
      for (int c = 0; c < 4; c++) if (!t.psn[c] && h.v[i].d[c*64+:64] != t.data[c*64+:64]) same = 0;
      if (h.v[i].from <= env.now && same) found = 1;
    end
    if (found) env.chk.reads_checked++;
    else if (h.open)
      env.fail($sformatf("%s: beat 0 of a timed-out read beside an open home write", t.describe()));
    else
      env.fail(
          $sformatf(
          "stale data: %s beat 0 psn %b matches no version in its window", t.describe(), t.psn[3:0]
          ));
    if (t.opc != VH_REQ_RD_NOSNP) begin
      if (lines.exists(t.line)) env.fail($sformatf("%s: line already held", t.describe()));
      install(t.line, (t.resp == VH_ST_I) ? VH_ST_SC : t.resp, t.data, t.psn);
      send_ack(t);
    end
    complete(t);
  endfunction

  // Snoops wait a random time, in arrival order
  function void receive_snp(snp_t s);
    if (!is_core) env.fail($sformatf("snoop to I/O node %0d", id));
    if (silent) begin
      if (s.opc == VH_SNP_CLEAN_INVALID) bi_owner_silent(s.line);
      silent_snp.push_back(s);
      silent_snp_at.push_back(env.now);
      return;
    end
    if (s.opc == VH_SNP_CLEAN_INVALID) begin
      bi_seen.push_back(s);
      bi_seen_at.push_back(env.now);
      if (hold_bi_valid && s.line == hold_bi_line) begin
        hold_bi_valid = 0;
        lost_bi = s;
        bi_owner_silent(s.line);
        lost_bi_at = env.now;
        return;
      end
      if (late_bi_state == 1) begin
        late_bi_state = 2;
        late_bi = s;
        bi_owner_silent(s.line);
        late_bi_reuses = 0;
        return;
      end
      if (late_bi_state == 2 && s.htid[2:0] == late_bi.htid[2:0]) begin
        late_bi_reuses++;
        if (s.htid == late_bi.htid || late_bi_reuses >= 4) begin
          // The late answer leaves while the newer job still waits for this core
          serve_snoop(late_bi);
          late_bi_state = 3;
          late_bi_at = env.now;
          lost_bi = s;
          bi_owner_silent(s.line);
          lost_bi_at = env.now;
          return;
        end
      end
      if (lose_bi_next > 0) begin
        lose_bi_next--;
        lost_bi = s;
        bi_owner_silent(s.line);
        lost_bi_at = env.now;
        return;
      end
    end
    snpq.push_back(s);
    snp_due.push_back(env.now + env.rng.range(snp_delay_min, snp_delay_max));
  endfunction

  function void bi_owner_silent(line_t line);
    if (state(line) inside {VH_ST_UC, VH_ST_UD, VH_ST_SD}) env.chk.home_poison(line);
  endfunction

  function void step();
    // Delayed CompAcks and resends
    for (int i = 0; i < ack_q.size();) begin
      if (ack_due[i] <= env.now) begin
        vh_tb_txn t = ack_q[i];
        ack_q.delete(i);
        ack_due.delete(i);
        ack_wait[t.line]--;
        if (ack_wait[t.line] == 0) ack_wait.delete(t.line);
        if (!silent) send_ack_now(t);
      end else i++;
    end
    for (int i = 0; i < resend_q.size();) begin
      if (resend_due[i] <= env.now) begin
        vh_tb_txn t = resend_q[i];
        resend_q.delete(i);
        resend_due.delete(i);
        send_req(t);
      end else i++;
    end

    if (snpq.size() > 0 && snp_due[0] <= env.now) begin
      snp_t s = snpq.pop_front();
      void'(snp_due.pop_front());
      if (snpq.size() > 0 && snp_due[0] < env.now) snp_due[0] = env.now;
      serve_snoop(s);
    end
    for (int i = 0; i < late_q.size(); i++)
    if (late_due[i] <= env.now) begin
      send_rsp(late_q[i]);
      late_q.delete(i);
      late_due.delete(i);
      break;
    end
  endfunction

  function void send_rsp(rsp_t r);
    rsp_sent_at = env.now;
    env.mesh.send(CH_RSP, id, fbits_t'(rsp_pack(r)));
  endfunction

  // Send the oldest withheld SnpResp, and any SnpData withheld with it
  function void release_rsp();
    rsp_t r;
    if (held_rsp.size() == 0) begin
      env.fail($sformatf("node %0d has no withheld SnpResp to send", id));
      return;
    end
    r = held_rsp.pop_front();
    void'(held_snp.pop_front());
    send_rsp(r);
  endfunction

  function void release_data();
    foreach (held_dat[i]) env.mesh.send(CH_DAT, id, held_dat[i]);
    held_dat.delete();
  endfunction

  function void release_wrdata();
    foreach (held_wrdata[i]) env.mesh.send(CH_DAT, id, held_wrdata[i]);
    held_wrdata.delete();
  endfunction

  // A fenced core's cache is outside coherence, so its lines leave the checkers
  function void leave_coherence();
    line_t held[$];
    foreach (lines[line]) held.push_back(line);
    foreach (held[i]) drop_line(held[i]);
  endfunction

  // Send every snoop answer kept while silent, in arrival order, and speak again
  function void wake();
    silent = 0;
    foreach (silent_snp[i]) serve_snoop(silent_snp[i]);
    silent_snp.delete();
    silent_snp_at.delete();
  endfunction

  // A SnpResp made up by the test, for an HTID of its choice
  function void forge_rsp(bit [8:0] htid, bit [2:0] resp);
    rsp_t r = '{default: 0};
    r.opc  = VH_RSP_SNP_RESP;
    r.src  = 7'(id);
    r.tgt  = env.home_id;
    r.htid = htid;
    r.resp = resp;
    send_rsp(r);
  endfunction

  function void send_to(int tgt, bit [2:0] opc, snp_t s, bit [2:0] resp, bit pdirty, ldata_t d,
                        lpsn_t p);
    bit cut = (opc == VH_DAT_SNP_DATA) && snp_data_left > 0;
    bit hold = (opc == VH_DAT_SNP_DATA) && hold_data_next > 0;
    if (hold) hold_data_next--;
    if (cut) begin
      snp_data_left--;
      cut_line = s.line;
      cut_data = d;
      cut_psn  = p;
      cut_count++;
    end
    for (int b = 0; b < 2; b++) begin
      dat_t w = '{default: 0};
      if (cut && !snp_data_mask[b]) continue;
      w.opc = opc;
      w.src = 7'(id);
      w.tgt = 7'(tgt);
      w.txnid = (opc == VH_DAT_COMP_DATA) ? s.fwd_txnid : 8'h0;
      w.htid = s.htid;
      w.resp = resp;
      w.pdirty = pdirty;
      w.beat = b[0];
      w.be = '1;
      w.psn = p[b*4+:4];
      w.data = d[b*256+:256];
      if (opc == VH_DAT_COMP_DATA) env.mesh.send_p2p(id, tgt, dat_pack(w));
      else if (hold) held_dat.push_back(dat_pack(w));
      else env.mesh.send(CH_DAT, id, dat_pack(w));
    end
  endfunction

  function void serve_snoop(snp_t s);
    rsp_t r = '{default: 0};
    line_t line = s.line;
    bit [2:0] st = state(line);
    bit dirty = is_dirty(st);
    bit no_wb = !busy(line);
    bit may_be_late = st == VH_ST_SC && (no_wb || late_busy) &&
        s.opc inside {VH_SNP_UNIQUE, VH_SNP_MAKE_INVALID, VH_SNP_CLEAN_INVALID};
    r.opc  = VH_RSP_SNP_RESP;
    r.src  = 7'(id);
    r.tgt  = env.home_id;
    r.htid = s.htid;
    snp_seen[s.opc[2:0]]++;
    if ((s.opc == VH_SNP_SHARED_FWD || s.opc == VH_SNP_UNIQUE_FWD) &&
        (s.fwd_node >= VH_RQ_N || s.fwd_node == id))
      env.fail($sformatf("forwarding snoop to node %0d names requester %0d", id, s.fwd_node));

    if (wbs.exists(line)) begin
      // Served from the writeback buffer. Every snoop but SnpOnce leaves the line invalid,
      // so the writeback data must then go out with inval set, taken or not.
      vh_tb_wb wb = wbs[line];
      bit has = wb.has_data && !wb.inval;
      bit wdirty = is_dirty(wb.st);
      r.resp   = VH_ST_I;
      r.wbpend = 1;
      wbpend_sent++;
      case (s.opc)
        VH_SNP_SHARED_FWD:
        if (has) begin
          send_to(s.fwd_node, VH_DAT_COMP_DATA, s, VH_ST_SC, 0, wb.data, wb.psn);
          r.fwd = 1;
          if (wdirty) begin
            send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 1, wb.data, wb.psn);
            r.dhome  = 1;
            r.pdirty = 1;
          end
          wb.inval = 1;
        end
        VH_SNP_UNIQUE_FWD:
        if (has) begin
          send_to(s.fwd_node, VH_DAT_COMP_DATA, s, wdirty ? VH_ST_UD : VH_ST_UC, 0, wb.data,
                  wb.psn);
          r.fwd = 1;
          r.pdirty = wdirty;
          wb.inval = 1;
        end
        VH_SNP_UNIQUE, VH_SNP_CLEAN_INVALID, VH_SNP_CLEAN_SHARED:
        if (has) begin
          if (wdirty) begin
            send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 1, wb.data, wb.psn);
            r.dhome  = 1;
            r.pdirty = 1;
          end
          wb.inval = 1;
        end
        VH_SNP_MAKE_INVALID: if (has) wb.inval = 1;
        VH_SNP_ONCE:
        if (has && wdirty) begin
          // The writeback still carries the dirty data, so it stays valid
          send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 0, wb.data, wb.psn);
          r.dhome = 1;
        end
        default: env.fail($sformatf("node %0d got snoop opcode %0d", id, s.opc));
      endcase
    end else begin
      vh_tb_cline cl = lines.exists(line) ? lines[line] : null;
      r.resp = st;
      case (s.opc)
        VH_SNP_SHARED_FWD:
        if (dirty && no_fwd_next > 0) begin
          no_fwd_next--;
          send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 1, cl.data, cl.psn);
          r.dhome  = 1;
          r.pdirty = 1;
          r.resp   = VH_ST_I;
          drop_line(line);
        end else if (st != VH_ST_I) begin
          send_to(s.fwd_node, VH_DAT_COMP_DATA, s, VH_ST_SC, 0, cl.data, cl.psn);
          r.fwd  = 1;
          r.resp = dirty ? VH_ST_SD : VH_ST_SC;
          set_line_state(line, r.resp);
        end
        VH_SNP_UNIQUE_FWD:
        if (st != VH_ST_I) begin
          send_to(s.fwd_node, VH_DAT_COMP_DATA, s, dirty ? VH_ST_UD : VH_ST_UC, 0, cl.data, cl.psn);
          r.fwd = 1;
          r.pdirty = dirty;
          r.resp = VH_ST_I;
          drop_line(line);
        end
        VH_SNP_UNIQUE, VH_SNP_CLEAN_INVALID:
        if (st != VH_ST_I && s.opc == VH_SNP_UNIQUE && !dirty && keep_next > 0) begin
          // The home lists a core that keeps the line through SnpUnique as a sharer only, so
          // we hold the copy as SC from here on and never write it
          keep_next--;
          set_line_state(line, VH_ST_SC);
        end else if (st != VH_ST_I) begin
          if (dirty) begin
            send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 1, cl.data, cl.psn);
            r.dhome  = 1;
            r.pdirty = 1;
          end
          r.resp = VH_ST_I;
          drop_line(line);
        end
        VH_SNP_CLEAN_SHARED:
        if (dirty) begin
          send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 1, cl.data, cl.psn);
          r.dhome  = 1;
          r.pdirty = 1;
          r.resp   = (st == VH_ST_UD) ? VH_ST_UC : VH_ST_SC;
          set_line_state(line, r.resp);
        end
        VH_SNP_MAKE_INVALID: begin
          r.resp = VH_ST_I;
          drop_line(line);
        end
        VH_SNP_ONCE:
        if (dirty) begin
          send_to(env.home_id, VH_DAT_SNP_DATA, s, VH_ST_I, 0, cl.data, cl.psn);
          r.dhome = 1;
        end
        default: env.fail($sformatf("node %0d got snoop opcode %0d", id, s.opc));
      endcase
    end
    if (bad_state_next != 0) begin
      r.resp = bad_state_next;
      bad_state_htid = s.htid;
      bad_state_next = 0;
    end
    if (hold_rsp_next > 0) begin
      hold_rsp_next--;
      held_rsp.push_back(r);
      held_snp.push_back(s);
      return;
    end
    if (late_pct > 0 && may_be_late && env.rng.chance(late_pct)) begin
      late_q.push_back(r);
      late_due.push_back(env.now + env.rng.range(late_min, late_max));
      late_count++;
      return;
    end
    send_rsp(r);
    if (dup_snp_resp > 0) begin
      dup_snp_resp--;
      env.mesh.send(CH_RSP, id, fbits_t'(rsp_pack(r)));
      env.injected[VH_EV_RSP_STRAY]++;
    end
  endfunction
endclass
