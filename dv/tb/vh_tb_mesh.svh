// Mesh link model with credited channels and core-to-core data
class vh_tb_mesh;
  vh_tb_env env;

  // Toward the slice
  int crd[4];
  vh_tb_flit_q inq[4];
  longint last_due[5][64];
  int send_stall_pct;
  int send_delay_max;
  int sent[4];
  int src_sent[64];

  // One flit per channel to send while the slice has given no credit
  bit nocrd_armed[4];
  fbits_t nocrd_bits[4];
  // Send it in the cycle of a credit pulse, before that credit may be used
  bit nocrd_on_pulse[4];

  // From the slice: credits the slice holds, and credits we still owe it
  int held[3];
  int limit[3];
  longint owed[3][$];
  int ret_delay_min;
  int ret_delay_max;
  int hold_pct;
  longint hold_until[3];
  // Return no credit before the slice advertises its own after initialization
  bit crd_after_init;
  int recv[3];
  longint last_recv_dat;

  // Outbound flits reach their node 0 to deliver_delay_max cycles after the port, in order per
  // channel and node. The credit still returns as if the flit had been delivered at once.
  int deliver_delay_max;
  flit_t outq[$];
  longint last_deliver[3][VH_RQ_N];

  // Outbound RSP flits, kept while log_rsp is set
  bit log_rsp;
  rsp_t rsp_seen[$];

  // Core to core
  vh_tb_flit_q p2p;

  function new(vh_tb_env env);
    this.env = env;
    for (int c = 0; c < 4; c++) inq[c] = new();
    p2p = new();
    for (int c = 0; c < 3; c++) limit[c] = VH_EGR_CRD_MAX;
    ret_delay_min = 0;
    ret_delay_max = 2;
    hold_pct = 0;
    send_stall_pct = 0;
    send_delay_max = 0;
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < 4; c++) begin
      crd[c] = 0;
      inq[c].q.delete();
      for (int s = 0; s < 64; s++) last_due[c][s] = 0;
    end
    for (int s = 0; s < 64; s++) last_due[CH_P2P][s] = 0;
    p2p.q.delete();
    outq.delete();
    for (int c = 0; c < 3; c++) begin
      for (int n = 0; n < VH_RQ_N; n++) last_deliver[c][n] = 0;
      held[c] = 0;
      hold_until[c] = 0;
      owed[c].delete();
      for (int k = 0; k < limit[c]; k++) owed[c].push_back(0);
    end
  endfunction

  function int src_slot(int src);
    return (src < 64) ? src : 63;
  endfunction

  // Queue a flit toward the slice; one source keeps its order on a channel
  function void send(int ch, int src, fbits_t bits, int delay = -1);
    flit_t  f;
    longint due;
    if (delay < 0) delay = env.rng.range(0, send_delay_max);
    due = env.now + delay;
    if (due < last_due[ch][src_slot(src)]) due = last_due[ch][src_slot(src)];
    last_due[ch][src_slot(src)] = due;
    f.ch = ch;
    f.src = src;
    f.tgt = env.home_id;
    f.bits = bits;
    f.due = due;
    inq[ch].q.push_back(f);
    src_sent[src_slot(src)]++;
  endfunction

  // Core-to-core data (forwarded CompData)
  function void send_p2p(int src, int tgt, fbits_t bits);
    flit_t  f;
    longint due;
    due = env.now + env.rng.range(1, 3 + send_delay_max);
    if (due < last_due[CH_P2P][src_slot(src)]) due = last_due[CH_P2P][src_slot(src)];
    last_due[CH_P2P][src_slot(src)] = due;
    f.ch = CH_DAT;
    f.src = src;
    f.tgt = tgt;
    f.bits = bits;
    f.due = due;
    p2p.q.push_back(f);
  endfunction

  function bit idle();
    for (int c = 0; c < 4; c++) if (inq[c].q.size() != 0) return 0;
    return p2p.q.size() == 0 && outq.size() == 0;
  endfunction

  function int pending();
    int n = p2p.q.size() + outq.size();
    for (int c = 0; c < 4; c++) n += inq[c].q.size();
    return n;
  endfunction

  // Drive one cycle
  function void act();
    int pick;
    bit stall;

    for (int c = 0; c < 4; c++) begin
      pick  = -1;
      stall = (send_stall_pct > 0) && env.rng.chance(send_stall_pct);
      if (crd[c] > 0 && !stall)
        foreach (inq[c].q[i])
        if (inq[c].q[i].due <= env.now) begin
          pick = i;
          break;
        end
      if (nocrd_armed[c] && crd[c] == 0 && (!nocrd_on_pulse[c] || pulse_in(c))) begin
        flit_t f;
        f.bits = nocrd_bits[c];
        nocrd_armed[c] = 0;
        env.injected[VH_EV_NO_CREDIT]++;
        inq[c].q.push_front(f);
        pick = 0;
        // The slice must drop this flit, so it costs no credit here
        crd[c]++;
      end
      case (c)
        CH_REQ: begin
          env.vif.req_in_valid = (pick >= 0);
          env.vif.req_in_flit  = (pick >= 0) ? inq[c].q[pick].bits[VH_REQ_W-1:0] : '0;
        end
        CH_SNP: begin
          env.vif.snp_in_valid = (pick >= 0);
          env.vif.snp_in_flit  = (pick >= 0) ? inq[c].q[pick].bits[VH_SNP_W-1:0] : '0;
        end
        CH_RSP: begin
          env.vif.rsp_in_valid = (pick >= 0);
          env.vif.rsp_in_flit  = (pick >= 0) ? inq[c].q[pick].bits[VH_RSP_W-1:0] : '0;
        end
        default: begin
          env.vif.dat_in_valid = (pick >= 0);
          env.vif.dat_in_flit  = (pick >= 0) ? inq[c].q[pick].bits : '0;
        end
      endcase
      if (pick >= 0) begin
        if (c == CH_REQ) env.note_req_sent(inq[c].q[pick]);
        if (env.trace) env.trace_flit("in ", c, inq[c].q[pick].bits);
        inq[c].q.delete(pick);
        crd[c]--;
        sent[c]++;
      end
    end

    // Credit return toward the slice's egress
    for (int c = 0; c < 3; c++) begin
      bit pulse = 0;
      if (hold_pct > 0 && env.now >= hold_until[c] && env.rng.range(0, 999) < hold_pct * 10)
        hold_until[c] = env.now + env.rng.range(10, 150);
      if (env.now >= hold_until[c] && held[c] < limit[c] && owed[c].size() > 0 &&
          owed[c][0] <= env.now && (!crd_after_init || env.init_seen)) begin
        void'(owed[c].pop_front());
        held[c]++;
        pulse = 1;
      end
      case (c)
        OUT_SNP: env.vif.snp_out_crd = pulse;
        OUT_RSP: env.vif.rsp_out_crd = pulse;
        default: env.vif.dat_out_crd = pulse;
      endcase
    end

    // Core-to-core delivery
    for (int i = 0; i < p2p.q.size();) begin
      if (p2p.q[i].due <= env.now) begin
        flit_t f = p2p.q[i];
        p2p.q.delete(i);
        if (env.trace) env.trace_flit("p2p", CH_DAT, f.bits);
        env.nodes[f.tgt].receive_dat(dat_unpack(f.bits), 1);
      end else i++;
    end
  endfunction

  function bit pulse_in(int c);
    case (c)
      CH_REQ:  return env.vif.req_in_crd;
      CH_SNP:  return env.vif.snp_in_crd;
      CH_RSP:  return env.vif.rsp_in_crd;
      default: return env.vif.dat_in_crd;
    endcase
  endfunction

  function void drive_idle();
    env.vif.req_in_valid = 0;
    env.vif.req_in_flit  = '0;
    env.vif.snp_in_valid = 0;
    env.vif.snp_in_flit  = '0;
    env.vif.rsp_in_valid = 0;
    env.vif.rsp_in_flit  = '0;
    env.vif.dat_in_valid = 0;
    env.vif.dat_in_flit  = '0;
    env.vif.snp_out_crd  = 0;
    env.vif.rsp_out_crd  = 0;
    env.vif.dat_out_crd  = 0;
  endfunction

  function void take_outbound(int c);
    held[c]--;
    recv[c]++;
    owed[c].push_back(env.now + env.rng.range(ret_delay_min, ret_delay_max));
  endfunction

  // Sample one cycle after the drive
  function void observe();
    if (env.vif.req_in_crd) crd[CH_REQ]++;
    if (env.vif.snp_in_crd) crd[CH_SNP]++;
    if (env.vif.rsp_in_crd) crd[CH_RSP]++;
    if (env.vif.dat_in_crd) crd[CH_DAT]++;
    for (int c = 0; c < 4; c++)
    if (crd[c] > VH_ING_DEPTH)
      env.fail($sformatf("slice gave %0d credits on inbound channel %0d", crd[c], c));

    if (env.vif.snp_out_valid) begin
      snp_t s = snp_unpack(env.vif.snp_out_flit);
      if (env.trace) env.trace_flit("out", CH_SNP, fbits_t'(env.vif.snp_out_flit));
      if (held[OUT_SNP] <= 0) env.fail("SNP flit sent without a credit");
      take_outbound(OUT_SNP);
      if (s.src != env.home_id) env.fail($sformatf("SNP flit with src %0d", s.src));
      if (s.tgt >= VH_CORE_N) env.fail($sformatf("snoop to node %0d, which is no core", s.tgt));
      else deliver(OUT_SNP, s.tgt, fbits_t'(env.vif.snp_out_flit));
    end
    if (env.vif.rsp_out_valid) begin
      rsp_t r = rsp_unpack(env.vif.rsp_out_flit);
      if (env.trace) env.trace_flit("out", CH_RSP, fbits_t'(env.vif.rsp_out_flit));
      if (held[OUT_RSP] <= 0) env.fail("RSP flit sent without a credit");
      take_outbound(OUT_RSP);
      if (log_rsp) rsp_seen.push_back(r);
      if (r.src != env.home_id) env.fail($sformatf("RSP flit with src %0d", r.src));
      if (r.tgt >= VH_RQ_N) env.fail($sformatf("RSP flit to node %0d", r.tgt));
      else deliver(OUT_RSP, r.tgt, fbits_t'(env.vif.rsp_out_flit));
    end
    if (env.vif.dat_out_valid) begin
      dat_t d = dat_unpack(env.vif.dat_out_flit);
      if (env.trace) env.trace_flit("out", CH_DAT, env.vif.dat_out_flit);
      if (held[OUT_DAT] <= 0) env.fail("DAT flit sent without a credit");
      take_outbound(OUT_DAT);
      last_recv_dat = env.now;
      if (d.src != env.home_id) env.fail($sformatf("DAT flit with src %0d", d.src));
      if (d.opc != VH_DAT_COMP_DATA) env.fail($sformatf("outbound DAT opcode %0d", d.opc));
      if (d.tgt >= VH_RQ_N) env.fail($sformatf("DAT flit to node %0d", d.tgt));
      else deliver(OUT_DAT, d.tgt, env.vif.dat_out_flit);
    end

    for (int i = 0; i < outq.size();) begin
      if (outq[i].due <= env.now) begin
        flit_t f = outq[i];
        outq.delete(i);
        hand_over(f.ch, f.tgt, f.bits);
      end else i++;
    end
  endfunction

  function void deliver(int ch, int tgt, fbits_t bits);
    flit_t f;
    if (deliver_delay_max == 0) begin
      hand_over(ch, tgt, bits);
      return;
    end
    f.ch   = ch;
    f.src  = env.home_id;
    f.tgt  = tgt;
    f.bits = bits;
    f.due  = env.now + env.rng.range(0, deliver_delay_max);
    if (f.due < last_deliver[ch][tgt]) f.due = last_deliver[ch][tgt];
    last_deliver[ch][tgt] = f.due;
    outq.push_back(f);
  endfunction

  function void hand_over(int ch, int tgt, fbits_t bits);
    case (ch)
      OUT_SNP: env.nodes[tgt].receive_snp(snp_unpack(bits[VH_SNP_W-1:0]));
      OUT_RSP: env.nodes[tgt].receive_rsp(rsp_unpack(bits[VH_RSP_W-1:0]));
      default: env.nodes[tgt].receive_dat(dat_unpack(bits), 0);
    endcase
  endfunction
endclass
