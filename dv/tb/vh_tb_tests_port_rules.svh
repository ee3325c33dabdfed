// Reset, link credit and register rules seen at the ports, included in vh_tb_tests

// Manual APB driving
// ---------------------------------------------------------------------------

// The APB model drives its signals at every falling edge, so we drive ours 2 time units later
task port_apb_drive(bit sel, bit en, bit wr, bit [11:0] addr, bit [31:0] data);
  env.vif.apb_psel = sel;
  env.vif.apb_penable = en;
  env.vif.apb_pwrite = sel ? wr : 1'b0;
  env.vif.apb_paddr = sel ? addr : '0;
  env.vif.apb_pwdata = sel ? data : '0;
  env.vif.apb_pstrb = (sel && wr) ? 4'hf : 4'h0;
  env.vif.apb_pprot = '0;
endtask

// One transfer started right after a falling edge. PREADY is sampled once our drive has
// settled, and waits is -1 when the transfer did not complete within 64 access cycles.
task port_apb_now(bit wr, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata, output bit err,
                  output int waits);
  waits = -1;
  #2;
  port_apb_drive(1, 0, wr, addr, data);
  for (int cycle = 0; cycle < 64; cycle++) begin
    @(negedge env.vif.clk);
    #2;
    port_apb_drive(1, 1, wr, addr, data);
    #1;
    if (env.vif.apb_pready) begin
      rdata = env.vif.apb_prdata;
      err   = env.vif.apb_pslverr;
      waits = cycle;
      return;
    end
  end
endtask

// Outbound credits while rst_n is low
// ---------------------------------------------------------------------------

// Pulse every outbound credit in each cycle in which rst_n is low, from the cycle it falls
task port_pulse_in_reset();
  wait (!env.vif.rst_n);
  forever begin
    #2;
    if (env.vif.rst_n) break;
    env.vif.snp_out_crd = 1'b1;
    env.vif.rsp_out_crd = 1'b1;
    env.vif.dat_out_crd = 1'b1;
    @(negedge env.vif.clk);
  end
endtask

// Cycle in which a flit of channel c was first on the port. Cycles are counted at falling
// edges, and outputs are sampled just after them, as the models do.
longint port_flit_cycle[3];
longint port_cycle;

task port_watch_flits();
  port_cycle = 0;
  for (int c = 0; c < 3; c++) port_flit_cycle[c] = -1;
  forever begin
    @(negedge env.vif.clk);
    port_cycle++;
    #1;
    if (env.vif.snp_out_valid && port_flit_cycle[OUT_SNP] < 0)
      port_flit_cycle[OUT_SNP] = port_cycle;
    if (env.vif.rsp_out_valid && port_flit_cycle[OUT_RSP] < 0)
      port_flit_cycle[OUT_RSP] = port_cycle;
    if (env.vif.dat_out_valid && port_flit_cycle[OUT_DAT] < 0)
      port_flit_cycle[OUT_DAT] = port_cycle;
  end
endtask

// One credit on channel c in cycle p. A flit may use it in cycle p + 2 at the earliest.
task port_credit_then_flit(int c, string what);
  longint pulse_cycle;
  @(negedge env.vif.clk);
  #2;
  case (c)
    OUT_SNP: env.vif.snp_out_crd = 1'b1;
    OUT_RSP: env.vif.rsp_out_crd = 1'b1;
    default: env.vif.dat_out_crd = 1'b1;
  endcase
  env.mesh.held[c]++;
  env.mesh.limit[c] = 1;
  pulse_cycle = port_cycle;
  port_flit_cycle[c] = -1;
  for (int k = 0; k < 200 && port_flit_cycle[c] < 0; k++) @(posedge env.vif.clk);
  expect_that(port_flit_cycle[c] >= 0, $sformatf(
              "%s: no flit on channel %0d after its credit", what, c));
  expect_that(port_flit_cycle[c] >= pulse_cycle + 2, $sformatf(
              "%s: credit of channel %0d in cycle %0d carried a flit in cycle %0d",
              what,
              c,
              pulse_cycle,
              port_flit_cycle[c]
              ));
  env.note($sformatf(
           "%s: credit of channel %0d used %0d cycles after its pulse",
           what,
           c,
           port_flit_cycle[c] - pulse_cycle
           ));
endtask

// A reset with every outbound credit pulsed while rst_n is low. Those pulses must not be
// counted, so with requests waiting the slice sends nothing until the mesh returns credits,
// which it then does one channel at a time.
task port_reset_round(int round, bit traffic);
  line_t x = env.line_at(1100 + round, 7);
  line_t y = env.line_at(1104 + round, 7);
  string what = traffic ? "reset in mid-traffic" : "reset of an idle slice";
  vh_tb_txn read;
  vh_tb_txn write;
  vh_tb_txn fwd;
  int base[3];
  ldata_t d;

  if (traffic) begin
    env.gen.build(64, 128, 16, 8, 8);
    foreach (nd[n]) begin
      nd[n].l2_sets = 16;
      nd[n].l2_ways = 4;
      env.gen.rate_pct[n] = 10;
    end
    env.gen.enable = 1;
    env.cycles(1500 + env.rng.range(0, 500));
  end
  env.mesh.limit = '{0, 0, 0};
  fork
    port_pulse_in_reset();
  join_none
  env.reset_slice(8);
  env.wait_init();

  // Nothing may leave on the pulses given in reset
  for (int c = 0; c < 3; c++) base[c] = env.mesh.recv[c];
  read = nd[0].read_unique(x);
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  env.chk.home_begin(y);
  write = nd[33].write_nosnp(addr_of(y), VH_SIZE_LINE, d, '1);
  write.home_write = 1;
  write.expect_data = d;
  write.expect_psn = '0;
  env.cycles(400);
  for (int c = 0; c < 3; c++)
    expect_that(env.mesh.recv[c] == base[c], $sformatf(
                "%s: %0d flits on outbound channel %0d without a credit",
                what,
                env.mesh.recv[c] - base[c],
                c
                ));

  // Then one credit per channel
  port_credit_then_flit(OUT_DAT, what);
  env.wait_done(read);
  nd[0].write_local(x);
  port_credit_then_flit(OUT_RSP, what);
  env.wait_done(write);
  fwd = nd[1].read_shared(x);
  port_credit_then_flit(OUT_SNP, what);
  env.wait_done(fwd);
  expect_src(fwd, 0, {what, ": ReadShared of a line Modified in core 0"});
  settle();
  read_expect(2, y, 3'd7, -1, {what, ": read of the I/O write"});
endtask

task t_reset_out_credit_low();
  fork
    port_watch_flits();
  join_none
  start();
  port_reset_round(0, 0);

  // The cache models change their geometry for the traffic, so they start empty
  env.mesh.limit = '{VH_EGR_CRD_MAX, VH_EGR_CRD_MAX, VH_EGR_CRD_MAX};
  start();
  port_reset_round(1, 1);
  env.finish();
endtask

// APB transfers around the reset release
// ---------------------------------------------------------------------------

// Reset, then start one transfer in cycle k after rst_n rises (k = 1 is the first)
task port_apb_after_reset(int k, bit wr, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata,
                          output bit err, output int waits);
  fork
    env.reset_slice(8);
  join_none
  @(posedge env.vif.rst_n);
  repeat (k - 1) @(negedge env.vif.clk);
  port_apb_now(wr, addr, data, rdata, err, waits);
endtask

// A transfer that starts in each of the first four cycles after rst_n rises completes, with
// wait states, and a write takes effect
task t_reset_apb_first_cycle();
  bit [31:0] rdata;
  bit err;
  int waits;
  string what;
  start();
  for (int k = 1; k <= 4; k++) begin
    what = $sformatf("transfer started in cycle %0d after rst_n rose", k);

    port_apb_after_reset(k, 1, VH_REG_PF_THRESH, 32'(8'h10 + k), rdata, err, waits);
    expect_that(
        waits >= 1 && !err && rdata == 0, $sformatf(
        "%s: PF_THRESH write waited %0d cycles, PSLVERR %0d PRDATA %h", what, waits, err, rdata));
    env.note($sformatf("%s: write with %0d wait states", what, waits));
    env.wait_init();
    expect_reg(VH_REG_PF_THRESH, 32'(8'h10 + k), {what, ": PF_THRESH"});

    port_apb_after_reset(k, 1, VH_REG_QOS_AGING, 32'h0, rdata, err, waits);
    expect_that(waits >= 1 && !err, $sformatf(
                "%s: QOS_AGING write waited %0d cycles, PSLVERR %0d", what, waits, err));
    env.wait_init();
    expect_reg(VH_REG_QOS_AGING, 32'h1, {what, ": QOS_AGING written 0"});

    port_apb_after_reset(k, 1, VH_REG_RAS_IRQ_EN, 32'h0000_0120, rdata, err, waits);
    expect_that(waits >= 1 && !err, $sformatf(
                "%s: RAS_IRQ_EN write waited %0d cycles, PSLVERR %0d", what, waits, err));
    env.wait_init();
    expect_reg(VH_REG_RAS_IRQ_EN, 32'h0000_0120, {what, ": RAS_IRQ_EN"});

    port_apb_after_reset(k, 0, VH_REG_ID, 32'h0, rdata, err, waits);
    expect_that(waits >= 1 && !err && rdata == VH_ID_VALUE, $sformatf(
                "%s: ID read waited %0d cycles, PSLVERR %0d data %h", what, waits, err, rdata));
    env.wait_init();

    port_apb_after_reset(k, 1, 12'h0fc, 32'hffff_ffff, rdata, err, waits);
    expect_that(waits >= 1 && err, $sformatf(
                "%s: write of a hole waited %0d cycles, PSLVERR %0d", what, waits, err));
    env.wait_init();
  end
  read_expect(3, env.line_at(1110, 7), VH_ST_UC, env.home_id, "ReadShared after the resets");
  env.finish();
endtask

// rst_n falls in the setup cycle, the first or the second access cycle of a write, with PSEL
// and PENABLE kept high through three cycles of the reset. PREADY must be low from the cycle
// rst_n falls, and afterwards the register holds its reset value.
task t_reset_apb_cut();
  bit [31:0] rdata;
  bit err;
  int waits;
  start();
  for (int phase = 0; phase < 3; phase++) begin
    string what = $sformatf("reset in cycle %0d of a PF_THRESH write", phase);
    bit ready_seen = 0;
    @(negedge env.vif.clk);
    if (phase > 0) begin
      #2;
      port_apb_drive(1, 0, 1, VH_REG_PF_THRESH, 32'h33);
    end
    for (int cycle = 1; cycle < phase; cycle++) begin
      @(negedge env.vif.clk);
      #2;
      port_apb_drive(1, 1, 1, VH_REG_PF_THRESH, 32'h33);
    end
    fork
      env.reset_slice(8);
    join_none
    for (int cycle = 0; cycle < 3; cycle++) begin
      @(negedge env.vif.clk);
      #2;
      expect_that(!env.vif.rst_n, {what, ": rst_n did not fall when expected"});
      port_apb_drive(1, phase > 0 || cycle > 0, 1, VH_REG_PF_THRESH, 32'h33);
      #1;
      if (env.vif.apb_pready) ready_seen = 1;
    end
    expect_that(!ready_seen, {what, ": PREADY high while rst_n is low"});
    env.wait_init();
    expect_reg(VH_REG_PF_THRESH, 32'h8, {what, ": PF_THRESH after the reset"});
    @(negedge env.vif.clk);
    port_apb_now(1, VH_REG_PF_THRESH, 32'h34, rdata, err, waits);
    expect_that(waits == 1 && !err, $sformatf(
                "%s: next write took %0d wait states, PSLVERR %0d", what, waits, err));
    expect_reg(VH_REG_PF_THRESH, 32'h34, {what, ": PF_THRESH after the next write"});
  end
  read_expect(4, env.line_at(1111, 7), VH_ST_UC, env.home_id, "ReadShared after the resets");
  env.finish();
endtask

// W1C against an event in the same cycle
// ---------------------------------------------------------------------------

bit port_irq_seen;

task port_watch_irq(int edges);
  port_irq_seen = 0;
  repeat (edges) begin
    @(negedge env.vif.clk);
    #1;
    if (env.vif.irq) port_irq_seen = 1;
  end
endtask

// A stray CompAck sent d cycles after a W1C write of ACK_STRAY starts, d from -16 to 10, with
// its interrupt enabled. The event must show, either as irq before the clear or as the bit
// still set after it, so a bit set in the cycle of the clear is never lost.
task t_ras_w1c_same_cycle();
  bit [31:0] status;
  int count;
  int prior;
  string outcome = "";
  int cleared = 0;
  int kept = 0;
  bit last_kept = 0;
  rsp_t r = '{default: 0};
  start();
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'(1 << VH_EV_ACK_STRAY));
  r.opc = VH_RSP_COMP_ACK;
  r.src = 7'd35;
  r.tgt = env.home_id;
  read_count(VH_EV_ACK_STRAY, prior);
  for (int d = -16; d <= 10; d++) begin
    string what = $sformatf("stray CompAck %0d cycles after the W1C starts", d);
    env.apb_write(VH_REG_RAS_STATUS, '1);
    env.cycles(4);
    expect_that(!env.vif.irq, {what, ": irq high before the round"});

    // The APB model starts the write at the falling edge after the push
    @(negedge env.vif.clk);
    #3;
    r.htid = 9'(d + 32);
    fork
      port_watch_irq(60);
    join_none
    if (d < 0) begin
      env.mesh.send(CH_RSP, 35, fbits_t'(rsp_pack(r)), 0);
      repeat (-d) @(negedge env.vif.clk);
      #3;
      void'(env.apb.push(1, VH_REG_RAS_STATUS, 32'(1 << VH_EV_ACK_STRAY)));
    end else begin
      void'(env.apb.push(1, VH_REG_RAS_STATUS, 32'(1 << VH_EV_ACK_STRAY)));
      env.mesh.send(CH_RSP, 35, fbits_t'(rsp_pack(r)), d);
    end
    env.cycles(62);
    env.reg_read(VH_REG_RAS_STATUS, status);
    read_count(VH_EV_ACK_STRAY, count);
    expect_that(count == prior + 1, $sformatf(
                "%s: ERR_CNT[ACK_STRAY] moved by %0d", what, count - prior));
    prior = count;
    expect_that(port_irq_seen || status[VH_EV_ACK_STRAY], {
                what, ": the event never showed in RAS_STATUS or irq"});
    expect_that(env.vif.irq == status[VH_EV_ACK_STRAY], $sformatf(
                "%s: irq %0d with the status bit %0d", what, env.vif.irq, status[VH_EV_ACK_STRAY]));
    if (status[VH_EV_ACK_STRAY]) kept++;
    else cleared++;
    expect_that(!(last_kept && !status[VH_EV_ACK_STRAY]), {
                what, ": cleared although an earlier event stayed set"});
    last_kept = status[VH_EV_ACK_STRAY];
    outcome   = {outcome, status[VH_EV_ACK_STRAY] ? "1" : "0"};
  end
  env.note($sformatf("status bit after the clear, d = -16 to 10: %s", outcome));
  expect_that(cleared > 0 && kept > 0, $sformatf(
              "the sweep did not cross the clear (%0d cleared, %0d kept)", cleared, kept));
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);
  env.finish();
endtask

// SNP credit counter saturation
// ---------------------------------------------------------------------------

// The mesh returns 20 SNP credits before any snoop is due. The slice may use 15 of them, and
// the rest only once the mesh returns credits again.
task t_credit_max_snp();
  vh_tb_txn ts[$];
  line_t lines[$];
  int prior;
  int sent;
  env.mesh.limit[OUT_SNP] = 20;
  start();
  for (int k = 0; k < 20; k++) begin
    lines.push_back(env.line_at(1120 + k, 7));
    own_clean(0, lines[k]);
  end
  while (env.mesh.held[OUT_SNP] < 20) @(posedge env.vif.clk);
  env.mesh.hold_until[OUT_SNP] = env.now + 100000;
  prior = env.mesh.recv[OUT_SNP];
  foreach (lines[k]) ts.push_back(nd[1+k%8].read_shared(lines[k]));
  env.cycles(1500);
  sent = env.mesh.recv[OUT_SNP] - prior;
  expect_that(sent == VH_EGR_CRD_MAX, $sformatf(
              "SNP: %0d snoops sent on 20 returned credits, expected %0d", sent, VH_EGR_CRD_MAX));
  expect_that(env.mesh.held[OUT_SNP] == 20 - sent, "mesh credit count out of step");
  env.mesh.hold_until[OUT_SNP] = env.now;
  env.wait_all(ts);
  expect_that(env.mesh.recv[OUT_SNP] - prior == 20, $sformatf(
              "SNP: %0d snoops after credits resumed, expected 20", env.mesh.recv[OUT_SNP] - prior
              ));
  foreach (ts[k]) expect_src(ts[k], 0, "ReadShared of a line owned clean by core 0");
  env.mesh.limit[OUT_SNP] = VH_EGR_CRD_MAX;
  env.finish();
endtask

// Inbound flits around the reset release
// ---------------------------------------------------------------------------

function fbits_t port_flit(int c, line_t x);
  case (c)
    CH_REQ: begin
      req_t q = '{default: 0};
      q.opc   = VH_REQ_RD_SHARED;
      q.src   = 7'd5;
      q.tgt   = env.home_id;
      q.txnid = 8'd77;
      q.size  = VH_SIZE_LINE;
      q.addr  = addr_of(x);
      return fbits_t'(req_pack(q));
    end
    CH_SNP: begin
      snp_t s = '{default: 0};
      s.opc  = VH_SNP_UNIQUE;
      s.src  = 7'd4;
      s.tgt  = env.home_id;
      s.htid = 9'd5;
      s.line = x;
      return fbits_t'(snp_pack(s));
    end
    CH_RSP: begin
      rsp_t r = '{default: 0};
      r.opc  = VH_RSP_COMP_ACK;
      r.src  = 7'd35;
      r.tgt  = env.home_id;
      r.htid = 9'd6;
      return fbits_t'(rsp_pack(r));
    end
    default: begin
      dat_t w = '{default: 0};
      w.opc  = VH_DAT_WR_DATA;
      w.src  = 7'd6;
      w.tgt  = env.home_id;
      w.htid = 9'd7;
      w.be   = '1;
      return dat_pack(w);
    end
  endcase
endfunction

task port_drive_in(int c, bit valid, fbits_t bits);
  case (c)
    CH_REQ: begin
      env.vif.req_in_valid = valid;
      env.vif.req_in_flit  = bits[VH_REQ_W-1:0];
    end
    CH_SNP: begin
      env.vif.snp_in_valid = valid;
      env.vif.snp_in_flit  = bits[VH_SNP_W-1:0];
    end
    CH_RSP: begin
      env.vif.rsp_in_valid = valid;
      env.vif.rsp_in_flit  = bits[VH_RSP_W-1:0];
    end
    default: begin
      env.vif.dat_in_valid = valid;
      env.vif.dat_in_flit  = bits;
    end
  endcase
endtask

// A REQ, SNP or DAT flit in each of the first four cycles after rst_n rises, one per reset.
// The first two are ignored, the others are dropped and logged NO_CREDIT, and nothing else
// is raised.
task t_reset_flit_channels();
  int chans[3] = '{CH_REQ, CH_SNP, CH_DAT};
  line_t x = env.line_at(1130, 7);
  bit [31:0] status;
  int count;
  start();
  foreach (chans[i]) begin
    for (int edge_number = 1; edge_number <= 4; edge_number++) begin
      string what = $sformatf(
          "channel %0d flit in cycle %0d after rst_n rose", chans[i], edge_number
      );
      fork
        env.reset_slice(8);
      join_none
      @(posedge env.vif.rst_n);
      repeat (edge_number - 1) @(negedge env.vif.clk);
      #2;
      port_drive_in(chans[i], 1, port_flit(chans[i], x));
      @(negedge env.vif.clk);
      #2;
      port_drive_in(chans[i], 0, '0);
      env.wait_init();
      env.cycles(20);
      read_count(VH_EV_NO_CREDIT, count);
      env.reg_read(VH_REG_RAS_STATUS, status);
      expect_that(count == (edge_number >= 3 ? 1 : 0), $sformatf(
                  "%s: ERR_CNT[NO_CREDIT] is %0d", what, count));
      expect_that(status == (edge_number >= 3 ? 32'(1 << VH_EV_NO_CREDIT) : 32'h0), $sformatf(
                  "%s: RAS_STATUS %h", what, status));
    end
  end
  read_expect(5, x, VH_ST_UC, env.home_id, "ReadShared of the line the flits named");
  env.finish();
endtask

// Cycles in which each inbound credit pulse was seen, from the watcher's start
longint port_pulses[4][$];

task port_watch_pulses(int count);
  longint cycle = 0;
  for (int c = 0; c < 4; c++) port_pulses[c].delete();
  repeat (count) begin
    @(negedge env.vif.clk);
    #1;
    if (env.vif.req_in_crd) port_pulses[CH_REQ].push_back(cycle);
    if (env.vif.snp_in_crd) port_pulses[CH_SNP].push_back(cycle);
    if (env.vif.rsp_in_crd) port_pulses[CH_RSP].push_back(cycle);
    if (env.vif.dat_in_crd) port_pulses[CH_DAT].push_back(cycle);
    cycle++;
  end
endtask

// Flits queued during initialization go in the cycle after the first credit pulse of their
// channel. Each must be taken and raise its own class, not NO_CREDIT, and the first eight
// pulses of every channel come in consecutive cycles.
task t_link_first_credit();
  line_t x = env.line_at(1131, 7);
  vh_tb_txn t;
  int sent[4];
  env.reset_slice(8);
  fork
    port_watch_pulses(3000);
  join_none
  for (int c = 0; c < 4; c++) sent[c] = env.mesh.sent[c];
  t = nd[33].request(5'h0e, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.mesh.send(CH_SNP, 4, port_flit(CH_SNP, x), 0);
  env.mesh.send(CH_RSP, 35, port_flit(CH_RSP, x), 0);
  env.mesh.send(CH_DAT, 6, port_flit(CH_DAT, x), 0);
  env.wait_init();
  env.wait_done(t);
  env.cycles(40);
  for (int c = 0; c < 4; c++) begin
    expect_that(env.mesh.sent[c] - sent[c] == 1, $sformatf(
                "channel %0d: %0d flits sent after reset", c, env.mesh.sent[c] - sent[c]));
    expect_that(port_pulses[c].size() >= 8, $sformatf(
                "channel %0d: %0d credit pulses", c, port_pulses[c].size()));
    if (port_pulses[c].size() >= 8)
      expect_that(port_pulses[c][7] - port_pulses[c][0] == 7, $sformatf(
                  "channel %0d: first eight credits in cycles %0d to %0d",
                  c,
                  port_pulses[c][0],
                  port_pulses[c][7]
                  ));
  end
  expect_count(VH_EV_NO_CREDIT, 0, "flits in the cycle after the first credit");
  expect_count(VH_EV_UNKNOWN_OPC, 1, "REQ opcode 0x0e");
  expect_count(VH_EV_SNP_IN, 1, "snoop sent to the slice");
  expect_count(VH_EV_ACK_STRAY, 1, "CompAck from an I/O agent");
  expect_count(VH_EV_DAT_STRAY, 1, "WrData for a free tracker");
  read_expect(5, x, VH_ST_UC, env.home_id, "ReadShared after the first flits");
  env.finish();
endtask

// Line buffer events oldest first
// ---------------------------------------------------------------------------

// Ten stray WrData beats on consecutive cycles. The log keeps the first eight in the order
// they came, sets overflow, and every beat is counted.
task t_dbuf_stray_order();
  dat_t w = '{default: 0};
  bit [31:0] v;
  start();
  clear_log();
  w.opc = VH_DAT_WR_DATA;
  w.src = 7'd6;
  w.tgt = env.home_id;
  w.be  = '1;
  @(negedge env.vif.clk);
  for (int k = 0; k < 10; k++) begin
    w.htid = 9'(3 + 5 * k);
    w.beat = k[0];
    env.mesh.send(CH_DAT, 6, dat_pack(w), k);
  end
  env.cycles(60);
  expect_count(VH_EV_DAT_STRAY, 10, "stray WrData beats");
  expect_reg(VH_REG_RAS_LOG_CTRL, 32'h108, "RAS_LOG_CTRL after ten strays");
  for (int k = 0; k < 8; k++) begin
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * k + 12), v);
    expect_that(v == {16'h0, 3'(VH_DAT_WR_DATA), 1'(k), 3'd0, 9'(3 + 5 * k)}, $sformatf(
                "RAS_LOG[%0d] info %h, expected the stray beat sent %0d-th", k, v[15:0], k));
  end
  env.finish();
endtask
