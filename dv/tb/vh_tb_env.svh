// Environment that owns the models and runs them once per clock
class vh_tb_env;
  virtual vh_tb_if vif;
  vh_tb_rng rng;
  vh_tb_mesh mesh;
  vh_tb_mem mem;
  vh_tb_apb apb;
  vh_tb_check chk;
  vh_tb_arrays arrays;
  vh_tb_traffic gen;
  vh_tb_node nodes[VH_RQ_N];

  string test_name;
  bit [6:0] home_id;
  bit [4:0] slice;
  int set_w;
  longint now;
  longint watchdog;
  bit [47:0] stamp;
  bit failed;
  bit verbose;
  bit trace;
  bit noref;

  // Reset and initialization state
  bit init_seen;
  bit strict_init;
  longint reset_release;
  int quiet_violations;

  // REQ send times, for latency figures
  longint req_time[int];

  // Malformed and unexpected messages sent, by event class
  int injected[VH_EV_N];

  // GRANT_RECLAIM drawn for random traffic: the smallest value the slice stored
  bit reclaim_draw;
  bit reclaim_drawn;
  int unsigned reclaim_min;

  function new(virtual vh_tb_if vif, bit [63:0] seed, string test_name);
    this.vif = vif;
    this.test_name = test_name;
    rng = new(seed);
    home_id = 7'd64;
    slice = 5'd9;
    set_w = VH_SET_W_FULL;
    watchdog = 200000;
    mesh = new(this);
    mem = new(this);
    apb = new(this);
    chk = new(this);
    arrays = new(this);
    gen = new(this);
    for (int n = 0; n < VH_RQ_N; n++) nodes[n] = new(this, n);
    verbose = $test$plusargs("verbose");
    trace = $test$plusargs("trace");
    noref = $test$plusargs("noref");
    reclaim_draw = $test$plusargs("draw_reclaim");
    void'($value$plusargs("watchdog=%d", watchdog));
  endfunction

  function void fail(string msg);
    if (failed) return;
    failed = 1;
    $display("TEST FAILED %s: %s (cycle %0d)", test_name, msg, now);
    vh_cov_write();
    $fatal(1);
  endfunction

  function void pass();
    $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  function void note(string msg);
    if (verbose) $display("[%0d] %s", now, msg);
  endfunction

  function void trace_flit(string dir, int ch, fbits_t bits);
    string s;
    case (ch)
      CH_REQ: begin
        req_t r = req_unpack(bits[VH_REQ_W-1:0]);
        s = $sformatf(
            "REQ %s src %0d txn %0d qos %0d crd %0d size %0d addr %h",
            opc_name(
                r.opc
            ),
            r.src,
            r.txnid,
            r.qos,
            r.credited,
            r.size,
            r.addr
        );
      end
      CH_SNP: begin
        snp_t n = snp_unpack(bits[VH_SNP_W-1:0]);
        s = $sformatf(
            "SNP opc %0d tgt %0d htid %h line %h fwd %0d/%0d",
            n.opc,
            n.tgt,
            n.htid,
            n.line,
            n.fwd_node,
            n.fwd_txnid
        );
      end
      CH_RSP: begin
        rsp_t r = rsp_unpack(bits[VH_RSP_W-1:0]);
        s = $sformatf(
            "RSP opc %0d src %0d tgt %0d txn %0d htid %h resp %s err %0d fwd %0d dhome %0d pd %0d wbp %0d qos %0d",
            r.opc,
            r.src,
            r.tgt,
            r.txnid,
            r.htid,
            st_name(
                r.resp
            ),
            r.err,
            r.fwd,
            r.dhome,
            r.pdirty,
            r.wbpend,
            r.qos
        );
      end
      default: begin
        dat_t d = dat_unpack(bits);
        s = $sformatf(
            "DAT opc %0d src %0d tgt %0d txn %0d htid %h resp %s err %0d inval %0d pd %0d beat %0d be %h psn %h data %h",
            d.opc,
            d.src,
            d.tgt,
            d.txnid,
            d.htid,
            st_name(
                d.resp
            ),
            d.err,
            d.inval,
            d.pdirty,
            d.beat,
            d.be,
            d.psn,
            d.data[63:0]
        );
      end
    endcase
    $display("[%0d] %s %s", now, dir, s);
  endfunction

  function void note_req_sent(flit_t f);
    req_t r = req_unpack(f.bits[VH_REQ_W-1:0]);
    req_time[int'(r.src)*256+int'(r.txnid)] = now;
    if (r.src < VH_RQ_N && nodes[r.src].txns.exists(int'(r.txnid))) begin
      vh_tb_txn t = nodes[r.src].txns[int'(r.txnid)];
      if (t.t_wire < 0) t.t_wire = now;
    end
  endfunction

  function void on_done(vh_tb_txn t);
    gen.on_done(t);
  endfunction

  // Drive at the falling edge, sample just after
  task run();
    forever begin
      @(negedge vif.clk);
      act();
      #1;
      observe();
      now++;
    end
  endtask

  function void act();
    if (!vif.rst_n) begin
      mesh.drive_idle();
      mem.drive_idle();
      vif.apb_psel = 0;
      vif.apb_penable = 0;
      return;
    end
    foreach (nodes[n]) nodes[n].step();
    gen.step();
    mesh.act();
    mem.act();
    apb.act();
  endfunction

  function void quiet(bit cond, string what);
    if (cond)
      fail($sformatf("%s while %s", what, vif.rst_n ? "the arrays initialize" : "rst_n is low"));
  endfunction

  function void observe();
    if (!vif.rst_n || (strict_init && !init_seen)) begin
      quiet(vif.axi_arvalid, "ARVALID high");
      quiet(vif.axi_awvalid, "AWVALID high");
      quiet(vif.axi_wvalid, "WVALID high");
      quiet(vif.axi_rready, "RREADY high");
      quiet(vif.axi_bready, "BREADY high");
      quiet(vif.snp_out_valid || vif.rsp_out_valid || vif.dat_out_valid, "mesh flit sent");
    end
    if (!vif.rst_n) begin
      quiet(vif.req_in_crd || vif.snp_in_crd || vif.rsp_in_crd || vif.dat_in_crd,
            "link credit given");
      quiet(vif.apb_pready, "PREADY high");
      return;
    end
    if (vif.req_in_crd || vif.snp_in_crd || vif.rsp_in_crd || vif.dat_in_crd) init_seen = 1;
    mesh.observe();
    mem.observe();
    apb.observe();
    if (chk.llc_holder) chk.check_llc_dirty();
    // A late completion would otherwise only show at the watchdog
    if (!noref && vif.ref_errors !== 32'd0)
      fail("the reference monitor found an error (REF-ERROR above)");
    if (now > watchdog) fail({"watchdog; still busy:", busy_summary()});
  endfunction

  // Reset every model together with the slice
  task reset_slice(int cycles);
    @(negedge vif.clk);
    vif.rst_n  = 0;
    init_seen  = 0;
    gen.enable = 0;
    chk.reset();
    foreach (nodes[n]) nodes[n].reset();
    gen.locked.delete();
    mesh.reset();
    mem.reset();
    apb.reset();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    reset_release = now;
  endtask

  task cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  task wait_init();
    while (!(mesh.crd[CH_REQ] == VH_ING_DEPTH && mesh.crd[CH_RSP] == VH_ING_DEPTH &&
             mesh.crd[CH_DAT] == VH_ING_DEPTH))
      @(posedge vif.clk);
    if (reclaim_draw) draw_grant_reclaim();
  endtask

  // Half the draws are below 0x400, where a resend held up by backpressure can lose its grant,
  // and some are below the floor of 0x100 that the slice stores instead
  task draw_grant_reclaim();
    bit [31:0] value;
    int unsigned stored;
    if (rng.chance(50)) value = 32'(rng.range(0, 16'h3ff));
    else value = 32'(rng.range(16'h400, 16'h1000));
    stored = (value < 32'h100) ? 32'h100 : value;
    if (!reclaim_drawn || stored < reclaim_min) reclaim_min = stored;
    reclaim_drawn = 1;
    $display("GRANT_RECLAIM written %h, stored %h", value, stored);
    apb_write(VH_REG_GRANT_RECLAIM, value);
  endtask

  // Every credited resend follows one grant, so at drain each reclaimed grant has been
  // matched by exactly one credited resend that found no live grant
  task check_reclaims();
    bit [31:0] reclaimed;
    bit [31:0] late;
    bit err;
    bit err2;
    apb_read(err_cnt_addr(VH_EV_GRANT_RECLAIM), reclaimed, err);
    apb_read(err_cnt_addr(VH_EV_LATE_GRANT), late, err2);
    if (err || err2) fail("ERR_CNT read returned PSLVERR");
    $display("GRANT_RECLAIM %0d grants reclaimed, %0d late credited resends", reclaimed, late);
    if (late != reclaimed)
      fail($sformatf(
           "%0d grants reclaimed but %0d credited resends found no live grant", reclaimed, late));
  endtask

  task wait_done(vh_tb_txn t);
    while (!t.done) @(posedge vif.clk);
  endtask

  task wait_all(vh_tb_txn ts[$]);
    foreach (ts[i]) while (!ts[i].done) @(posedge vif.clk);
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit err);
    int tag = apb.push(0, addr, 0);
    while (apb.done_tag < tag) @(posedge vif.clk);
    data = apb.last_rdata;
    err  = apb.last_err;
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    int tag = apb.push(1, addr, data, strb);
    while (apb.done_tag < tag) @(posedge vif.clk);
  endtask

  task apb_write_resp(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata,
                      output bit err);
    int tag = apb.push(1, addr, data, strb);
    while (apb.done_tag < tag) @(posedge vif.clk);
    rdata = apb.last_rdata;
    err   = apb.last_err;
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    apb_read(addr, data, err);
    if (err) fail($sformatf("APB read of %h returned PSLVERR", addr));
  endtask

  function bit [11:0] err_cnt_addr(int c);
    return 12'(VH_REG_ERR_CNT_BASE + 4 * c);
  endfunction

  function bit models_idle();
    foreach (nodes[n]) if (!nodes[n].idle()) return 0;
    return mesh.idle() && mem.idle();
  endfunction

  function string busy_summary();
    string s = "";
    foreach (nodes[n])
    if (!nodes[n].idle()) begin
      foreach (nodes[n].txns[k]) begin
        s = {s, " ", nodes[n].txns[k].describe()};
        if (nodes[n].txns[k].wait_grant) s = {s, " (waiting for a grant)"};
        break;
      end
      if (nodes[n].snpq.size() > 0) s = {s, $sformatf(" node %0d snoops queued", n)};
    end
    if (mem.rd_out || mem.wr_out)
      s = {s, $sformatf(" AXI %0d reads %0d writes outstanding", mem.rd_out, mem.wr_out)};
    return s;
  endfunction

  // Wait for every request to finish and every credit to come home
  task drain(int limit = 50000);
    longint start = now;
    gen.enable = 0;
    while (!models_idle()) begin
      @(posedge vif.clk);
      if (now - start > limit) fail({"drain timed out:", busy_summary()});
    end
    cycles(200);
    if (!models_idle()) fail({"activity after drain:", busy_summary()});
    for (int c = 0; c < 4; c++)
      if (mesh.crd[c] != VH_ING_DEPTH)
        fail($sformatf(
             "inbound channel %0d holds %0d credits at drain, expected %0d",
             c,
             mesh.crd[c],
             VH_ING_DEPTH
             ));
  endtask

  // Tracker busy cycles stop growing once every tracker is free
  task check_trackers_free();
    bit [31:0] first;
    bit [31:0] second;
    bit err;
    apb_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_TRK_BUSY), first, err);
    cycles(64);
    apb_read(12'(VH_REG_PERF_BASE + 4 * VH_PERF_TRK_BUSY), second, err);
    if (err) fail("PERF tracker-busy read returned PSLVERR");
    if (second != first)
      fail($sformatf("trackers still busy at drain (busy-cycle count moved by %0d)", second - first
           ));
  endtask

  // The reference monitor checks the UNCONTAINED count and every log record as they are read
  task read_ras_log();
    bit [31:0] count;
    bit [31:0] word;
    bit err;
    apb_read(err_cnt_addr(VH_EV_UNCONTAINED), word, err);
    apb_read(VH_REG_RAS_LOG_CTRL, count, err);
    for (int i = 0; i < 8 && i < int'(count[3:0]); i++)
      for (int w = 0; w < 4; w++)
        if (w != 2) apb_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4 * w), word, err);
    apb_read(VH_REG_RAS_FIRST_INFO, word, err);
    apb_read(VH_REG_RAS_FIRST_ADDR_LO, word, err);
    apb_read(VH_REG_RAS_FIRST_SYN, word, err);
  endtask

  task finish();
    bit [31:0] ras;
    bit err;
    drain();
    chk.check_deferred();
    check_trackers_free();
    if (reclaim_drawn) check_reclaims();
    read_ras_log();
    // Read for the cover points, which see the classes raised through the APB port
    apb_read(VH_REG_RAS_STATUS, ras, err);
    apb_read(VH_REG_RAS_LOG_CTRL, ras, err);
    if (!noref) begin
      if (vif.ref_errors !== 32'd0)
        fail($sformatf("reference monitor reported %0d errors", vif.ref_errors));
    end
    note($sformatf(
         "reads checked %0d, writes %0d, reference checks %0d",
         chk.reads_checked,
         chk.writes_seen,
         vif.ref_checked
         ));
    pass();
  endtask

  function void check_atomic(vh_tb_txn t);
    int n = 1 << t.size;
    int off = int'(t.addr[5:0]);
    ldata_t cur = chk.current(t.line);
    lpsn_t p = chk.current_psn(t.line);
    bit [63:0] mask = (t.size == 3) ? '1 : 64'h0000_0000_ffff_ffff;
    bit [63:0] old_exp = get_bytes(cur, off, n);
    bit [63:0] old = t.data[63:0] & mask;
    bit [63:0] newv;
    if ((t.data[255:0] >> (n * 8)) != 0)
      fail($sformatf("%s: atomic CompData has bits set above the old value", t.describe()));
    if (p[off/8]) begin
      if (!t.psn[0])
        fail($sformatf("%s: atomic on a poisoned chunk returned no poison", t.describe()));
      chk.home_end(t.line, cur, p, t.t_issue);
      return;
    end
    if (t.psn != 0) fail($sformatf("%s: atomic returned poison %b", t.describe(), t.psn));
    if (old != old_exp)
      fail($sformatf("%s: atomic old value %h, latest value is %h", t.describe(), old, old_exp));
    newv = atomic_apply(t.opc, t.size, old, t.operand, t.compare);
    for (int i = 0; i < n; i++) cur[(off+i)*8+:8] = newv[i*8+:8];
    chk.home_end(t.line, cur, p, t.t_issue);
  endfunction

  // Lines of this slice by set and tag
  function line_t line_at(int set, int tag);
    bit [VH_SLA_W-1:0] sla = (VH_SLA_W'(tag) << set_w) | VH_SLA_W'(set);
    return line_of(sla, slice);
  endfunction
endclass
