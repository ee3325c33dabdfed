// Memory errors, poison, registers, log records and credits at the ports, included in
// vh_tb_tests

typedef struct {
  bit [31:0] info;
  bit [31:0] addr_lo;
  bit [31:0] addr_hi;
  bit [31:0] syn;
} audit_record_t;

// Log entries of the last audit_read_log, kept here rather than passed by reference
audit_record_t audit_log[$];

task audit_read_log();
  bit [31:0] count;
  audit_log.delete();
  env.reg_read(VH_REG_RAS_LOG_CTRL, count);
  for (int i = 0; i < 8 && i < int'(count[3:0]); i++) begin
    audit_record_t r;
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i), r.info);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 4), r.addr_lo);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 8), r.addr_hi);
    env.reg_read(12'(VH_REG_RAS_LOG_BASE + 16 * i + 12), r.syn);
    audit_log.push_back(r);
  end
endtask

function int audit_find(int cls, int from);
  for (int i = from; i < audit_log.size(); i++)
  if (audit_log[i].info[4:0] == 5'(cls) && audit_log[i].info[31]) return i;
  return -1;
endfunction

function string audit_show(int i);
  return $sformatf(
      "info %h addr %h_%h syn %h",
      audit_log[i].info,
      audit_log[i].addr_hi,
      audit_log[i].addr_lo,
      audit_log[i].syn
  );
endfunction

// Every word of one record, reserved bits included
function void audit_expect_record(int i, int cls, int node, bit [47:0] addr, bit [15:0] syn,
                                  bit [15:0] mask, string what);
  bit [31:0] info = 32'h8000_0000 | (32'(node) << 8) | 32'(cls);
  if (i < 0) begin
    env.fail($sformatf("%s: no log record of class %0d", what, cls));
    return;
  end
  if (audit_log[i].info != info || audit_log[i].addr_lo != addr[31:0] ||
      audit_log[i].addr_hi != {16'h0, addr[47:32]} || audit_log[i].syn[31:16] != 0 ||
      (audit_log[i].syn[15:0] & mask) != (syn & mask))
    env.fail($sformatf(
             "%s: record %0d is %s, expected class %0d node %0d addr %h syn %h under %h",
             what,
             i,
             audit_show(
                 i
             ),
             cls,
             node,
             addr,
             syn,
             mask
             ));
endfunction

task audit_records_of(int cls, int want, string what);
  int n = 0;
  foreach (audit_log[i]) if (audit_log[i].info[4:0] == 5'(cls)) n++;
  expect_that(n == want, $sformatf("%s: %0d records of class %0d, expected %0d", what, n, cls, want
              ));
endtask

task audit_wait_berr(int seen, string what);
  longint limit = env.now + 5000;
  while (env.mem.berr_seen <= seen && env.now < limit) @(posedge env.vif.clk);
  expect_that(env.mem.berr_seen > seen, $sformatf("%s: no B error within 5000 cycles", what));
endtask

// AXI read errors
// ---------------------------------------------------------------------------

// One request whose memory read memory answers with an error on both beats. Each beat is one
// AXI_RERR event, and its record names the tracker, the read ID, the response and the beat.
task audit_rerr_round(int round, int kind, bit [1:0] code);
  line_t x = env.line_at(600 + round, 70 + kind);
  int n = round % 8;
  int io = 32 + round % 8;
  vh_tb_txn t;
  int prior;
  int after;
  int first;
  int second;
  int rid;
  bit [5:0] tracker;
  bit [2:0] size;
  int off;
  ldata_t d;
  lbe_t be;
  string what;
  env.mem.rerr_code = code;
  env.mem.rerr[x]   = 1;
  void'(env.chk.get(x));
  read_count(VH_EV_AXI_RERR, prior);
  clear_log();
  case (kind)
    0: begin
      what = "ReadShared";
      t = nd[n].read_shared(x);
      env.wait_done(t);
      expect_grant(t, VH_ST_UC, what);
    end
    1: begin
      what = "ReadUnique";
      t = nd[n].read_unique(x);
      env.wait_done(t);
      expect_that(is_unique(t.resp), $sformatf("%s granted %s", what, st_name(t.resp)));
    end
    2: begin
      what = "ExclLoad";
      t = nd[n].request(VH_REQ_EXCL_LOAD, addr_of(x), VH_SIZE_LINE);
      env.wait_done(t);
      expect_that(t.err == VH_ERR_EXOK, $sformatf("%s with a read error: err %0d", what, t.err));
    end
    3: begin
      what = "PrefetchRead";
      t = nd[n].prefetch(x);
      env.wait_done(t);
      expect_that(!t.declined, "PrefetchRead declined on an idle slice");
    end
    4: begin
      what = "ReadNoSnp";
      t = nd[io].read_nosnp(addr_of(x) | 48'd20, 3'd2);
      env.wait_done(t);
    end
    5: begin
      // Only the covered chunk loses the poison of the failed fill
      what = "WriteNoSnpPtl";
      size = 3'd3;
      off  = 16;
      be   = '0;
      for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
      for (int i = 0; i < 8; i++) be[off+i] = 1;
      env.chk.home_begin(x);
      t = nd[io].write_nosnp(addr_of(x) | 48'(off), size, d, be);
      env.wait_done(t);
      while (env.mem.rd_count.exists(
          x
      ) == 0 || env.mem.rd_busy[env.mem.last_rid[x]])
      @(posedge env.vif.clk);
      env.mem.rerr.delete(x);
      settle();
      begin
        ldata_t   cur = env.chk.current(x);
        vh_tb_txn rb;
        for (int i = 0; i < 8; i++) cur[(off+i)*8+:8] = d[(off+i)*8+:8];
        env.chk.home_end(x, cur, 8'b1111_1011, t.t_issue);
        rb = nd[io].read_nosnp(addr_of(x), VH_SIZE_LINE);
        rb.readback = 1;
        rb.expect_data = cur;
        rb.expect_psn = 8'b1111_1011;
        env.wait_done(rb);
      end
    end
    default: begin
      what = "AtomicUMax";
      env.chk.home_begin(x);
      t = nd[io].atomic(VH_REQ_ATOM_UMAX, addr_of(x) | 48'd36, 3'd2, 64'h1234, 0);
      t.home_write = 1;
      env.wait_done(t);
      expect_that(t.psn[0], $sformatf("%s with RRESP %0d returned no poison", what, code));
    end
  endcase
  if (kind < 5) begin
    expect_that(t.psn == 8'hff, $sformatf("%s with RRESP %0d returned poison %b", what, code, t.psn
                ));
    if (kind != 3)
      expect_that(t.err == (kind == 2 ? VH_ERR_EXOK : VH_ERR_OK), $sformatf(
                  "%s with RRESP %0d carries err %0d", what, code, t.err));
  end
  env.mem.rerr.delete(x);
  settle();
  env.cycles(20);
  read_count(VH_EV_AXI_RERR, after);
  expect_that(after == prior + 2, $sformatf(
              "%s with RRESP %0d on both beats counted %0d AXI_RERR events, expected 2",
              what,
              code,
              after - prior
              ));
  rid = env.mem.last_rid[x];
  audit_read_log();
  audit_records_of(VH_EV_AXI_RERR, 2, what);
  first   = audit_find(VH_EV_AXI_RERR, 0);
  second  = (first < 0) ? -1 : audit_find(VH_EV_AXI_RERR, first + 1);
  tracker = t.htid[5:0];
  audit_expect_record(first, VH_EV_AXI_RERR, 0, addr_of(x), {tracker, 6'(rid), code, 1'b0, 1'b0},
                      16'hffff, {what, ": AXI_RERR record of beat 0"});
  audit_expect_record(second, VH_EV_AXI_RERR, 0, addr_of(x), {tracker, 6'(rid), code, 1'b1, 1'b0},
                      16'hffff, {what, ": AXI_RERR record of beat 1"});
endtask

task t_audit_axi_rerr_records();
  start();
  env.mem.check_ready = 1;
  for (int round = 0; round < 14; round++)
    audit_rerr_round(round, round % 7, round < 7 ? 2'b10 : 2'b11);
  env.mem.rerr_code = 2'b10;
  env.finish();
endtask

// AXI write errors
// ---------------------------------------------------------------------------

// The AXI_BERR record and the UNCONTAINED record after it name the line, the response and the
// write slot
task audit_berr_records(line_t x, int slot, bit [1:0] code, string what);
  int berr;
  int unc;
  env.cycles(30);
  audit_read_log();
  berr = audit_find(VH_EV_AXI_BERR, 0);
  unc  = (berr < 0) ? -1 : audit_find(VH_EV_UNCONTAINED, berr + 1);
  audit_expect_record(berr, VH_EV_AXI_BERR, 0, addr_of(x), {9'h0, code, 5'(slot)}, 16'hffff, {
                      what, ": AXI_BERR record"});
  audit_expect_record(unc, VH_EV_UNCONTAINED, 0, addr_of(x), {9'h0, code, 5'(slot)}, 16'hffff, {
                      what, ": UNCONTAINED record after AXI_BERR"});
endtask

// An I/O write that misses goes to memory, and its B error puts the line into the LLC dirty with
// every chunk poisoned
task audit_berr_io(int round, bit full, bit [1:0] code);
  line_t x = env.line_at(640 + round, 75);
  int io = 32 + round % 8;
  int seen = env.mem.berr_seen;
  int berr0;
  int unc0;
  int berr1;
  int unc1;
  bit [2:0] size = full ? VH_SIZE_LINE : 3'd4;
  int off = full ? 0 : 16;
  ldata_t d;
  lbe_t be = '0;
  vh_tb_txn w;
  vh_tb_txn rb;
  string what = full ? "WriteNoSnpFull" : "WriteNoSnpPtl";
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
  env.mem.berr_code = code;
  env.mem.berr_once = 1;
  env.mem.berr[x]   = 1;
  read_count(VH_EV_AXI_BERR, berr0);
  read_count(VH_EV_UNCONTAINED, unc0);
  clear_log();
  env.chk.home_begin(x);
  w = nd[io].write_nosnp(addr_of(x) | 48'(off), size, d, be);
  env.wait_done(w);
  audit_wait_berr(seen, what);
  env.chk.home_end(x, d, 8'hff, env.now);
  settle();
  audit_berr_records(x, env.mem.berr_slot, code, what);
  read_count(VH_EV_AXI_BERR, berr1);
  read_count(VH_EV_UNCONTAINED, unc1);
  expect_that(berr1 == berr0 + 1 && unc1 == unc0 + 1, $sformatf(
              "%s with BRESP %0d: AXI_BERR went up by %0d and UNCONTAINED by %0d, expected 1 each",
              what,
              code,
              berr1 - berr0,
              unc1 - unc0
              ));
  expect_that(env.arrays.llt_way(x) >= 0 && env.arrays.llc_dirty(x), $sformatf(
              "%s with BRESP %0d: line %h is not dirty in the LLC", what, code, x));
  rb = nd[io].read_nosnp(addr_of(x), VH_SIZE_LINE);
  env.wait_done(rb);
  expect_that(rb.psn == 8'hff, $sformatf(
              "%s with BRESP %0d: later ReadNoSnp has poison %b", what, code, rb.psn));
  read_expect(round % 8, x, 3'd7, env.home_id, {what, ": ReadShared after the failed write"});
endtask

task t_audit_axi_berr_records();
  line_t v;
  int seen;
  start();
  env.mem.check_ready = 1;
  audit_berr_io(0, 1, 2'b11);
  audit_berr_io(1, 0, 2'b10);
  audit_berr_io(2, 1, 2'b10);
  audit_berr_io(3, 0, 2'b11);

  // Victim write of a full LLC set
  env.mem.berr_once = 0;
  env.mem.berr_code = 2'b11;
  fill_llc_set(660, 40);
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(660, 40+k)] = 1;
  clear_log();
  seen = env.mem.berr_seen;
  failed_victim(660, 40 + VH_WAY_N, v);
  audit_wait_berr(seen, "victim write");
  settle();
  audit_berr_records(v, env.mem.berr_slot, 2'b11, "victim write");
  env.mem.berr.delete();
  env.mem.berr_budget = -1;
  read_restored(9, v, "read after a failed victim write");
  env.finish();
endtask

// Poison under partial writes
// ---------------------------------------------------------------------------

// An I/O write with the given WrData poison, closed by the read-back of the home write
task audit_io_write(int n, line_t line, int off, bit [2:0] size, lpsn_t wpsn);
  vh_tb_txn w = start_home_write(n, line, off, size);
  w.wpsn = wpsn;
  w.expect_psn |= wpsn;
  env.wait_done(w);
  settle();
endtask

// Writes smaller than a chunk keep its poison, whole chunks clear it, and a WrData poison bit
// poisons its chunk also when the write enables no byte of it
task t_audit_partial_poison();
  line_t x = env.line_at(680, 80);
  int good;
  int bad;
  start();

  // Dirty LLC line with every chunk but one poisoned
  poisoned_owner(0, x, good);
  writeback(0, x, WB_DIRTY);
  settle();
  expect_that(llc_holds(x, 1), "poisoned writeback did not fill the LLC dirty");
  bad = (good + 1) % 8;
  audit_io_write(32, x, bad * 8 + 3, 3'd0, '0);
  audit_io_write(33, x, bad * 8 + 6, 3'd1, '0);
  audit_io_write(34, x, bad * 8 + 4, 3'd2, '0);
  audit_io_write(35, x, bad * 8, 3'd2, '0);
  bad = (good + 2) % 8;
  audit_io_write(36, x, bad * 8, 3'd3, '0);
  bad = ((good + 4) % 8) & ~1;
  audit_io_write(37, x, bad * 8, 3'd4, '0);
  read_expect(1, x, 3'd7, -1, "read of the partly cleaned line");

  // Poison bits on chunks without an enabled byte, on a line in each place
  for (int r = 0; r < 12; r++) begin
    line_t y = env.line_at(690 + r % 4, 81 + r);
    int kind = r % 6;
    bit [2:0] size = 3'(r % 3);
    int chunk = env.rng.range(0, 7);
    int off = chunk * 8 + (env.rng.range(0, (8 >> size) - 1) << size);
    int other = (chunk + 1 + env.rng.range(0, 6)) % 8;
    lpsn_t wpsn = '0;
    wpsn[other] = 1;
    if (r >= 6) wpsn[chunk] = 1;
    place_line(y, kind, env.rng.range(0, 7), 8 + env.rng.range(0, 7));
    audit_io_write(32 + r % 8, y, off, size, wpsn);
    read_expect(16 + r % 8, y, 3'd7, -1, "read after a poisoned partial write");
  end
  env.finish();
endtask

// Atomics with poisoned operands
// ---------------------------------------------------------------------------

// The old value returns as read, and the result is written with its chunk poisoned
task audit_amo_poisoned_operand(int n, bit [4:0] opc, line_t line, int off, bit [2:0] size,
                                bit [63:0] operand, lpsn_t wpsn, string what);
  vh_tb_txn t;
  vh_tb_txn rb;
  ldata_t cur = env.chk.current(line);
  lpsn_t p = env.chk.current_psn(line);
  bit [63:0] mask = (size == 3'd3) ? '1 : 64'h0000_0000_ffff_ffff;
  bit [63:0] old = get_bytes(cur, off, 1 << size);
  string name = $sformatf("%s %s of %0d bytes at offset %0d", what, opc_name(opc), 1 << size, off);
  env.chk.home_begin(line);
  t = nd[n].atomic(opc, addr_of(line) | 48'(off), size, operand, old);
  t.wpsn = wpsn;
  env.wait_done(t);
  expect_that(t.psn == '0, $sformatf("%s: old value returned with poison %b", name, t.psn));
  expect_that((t.data[63:0] & mask) == old && (t.data >> (8 << size)) == 0, $sformatf(
              "%s: returned %h, expected %h", name, t.data[63:0], old));
  p[off/8] = 1;
  env.chk.home_end(line, cur, p, t.t_issue);
  settle();
  expect_that(llc_holds(line, 1), $sformatf("%s: line %h is not dirty in the LLC", name, line));
  rb = nd[32+n%8].read_nosnp(addr_of(line), VH_SIZE_LINE);
  rb.readback = 1;
  rb.expect_data = cur;
  rb.expect_psn = p;
  env.wait_done(rb);
  expect_that(rb.psn[off/8], $sformatf("%s: chunk %0d not poisoned after the write", name, off / 8
              ));
endtask

task t_audit_atomic_poison();
  start();
  for (int k = 0; k < 7; k++)
    for (int s = 0; s < 3; s++) begin
      line_t x = env.line_at(700 + k, 82 + s);
      bit [4:0] opc = 5'(VH_REQ_ATOM_ADD + k);
      bit [2:0] size = (s == 0) ? 3'd3 : 3'd2;
      int off = 8 * env.rng.range(0, 7) + ((s == 2) ? 4 : 0);
      int n = (k + s) % 2 ? 32 + k : k;
      if (s == 1) begin
        own_dirty(8 + k, x);
        writeback(8 + k, x, WB_DIRTY);
      end
      audit_amo_poisoned_operand(n, opc, x, off, size, env.rng.next(), 8'b0000_0001,
                                 "poisoned operand");
    end

  // Compare value poisoned, on a line from memory and on a line Modified in a core
  audit_amo_poisoned_operand(33, VH_REQ_ATOM_CAS, env.line_at(708, 82), 24, 3'd3, 64'h55,
                             8'b0000_0010, "poisoned compare");
  own_dirty(20, env.line_at(709, 82));
  audit_amo_poisoned_operand(21, VH_REQ_ATOM_CAS, env.line_at(709, 82), 44, 3'd2, 64'h66,
                             8'b0000_0010, "poisoned compare");

  // A compare that fails on a memory line of either size writes and allocates nothing
  for (int s = 0; s < 3; s++) begin
    line_t q = env.line_at(710, 83 + s);
    bit [2:0] size = (s == 0) ? 3'd3 : 3'd2;
    int off = 8 * s + ((s == 2) ? 4 : 0);
    bit [63:0] old = get_bytes(env.chk.current(q), off, 1 << size);
    amo_expect(34 + s, VH_REQ_ATOM_CAS, q, off, size, 64'h1234_5678_9abc_def0, ~old, 0,
               "compare that fails");
    expect_that(env.arrays.llt_way(q) < 0, $sformatf(
                "compare-and-swap of %0d bytes that failed allocated its line", 1 << size));
  end
  env.finish();
endtask

// Registers
// ---------------------------------------------------------------------------

task audit_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit expect_err, string what);
  bit [31:0] rdata;
  bit err;
  env.apb_write_resp(addr, data, strb, rdata, err);
  expect_that(err == expect_err && rdata == 0, $sformatf(
              "%s: write of %h returned PRDATA %h PSLVERR %0d", what, addr, rdata, err));
  expect_that(env.apb.last_waits == 1, $sformatf(
              "%s: write of %h took %0d wait states", what, addr, env.apb.last_waits));
endtask

task audit_reg(bit [11:0] addr, bit [31:0] value, string what);
  expect_reg(addr, value, what);
  expect_that(env.apb.last_waits == 1, $sformatf(
              "%s: read of %h took %0d wait states", what, addr, env.apb.last_waits));
endtask

// Fields not read back elsewhere: the fence registers, the floors after the byte merge, the
// interrupt enables, writes to read-only words, PPROT, wait states and STATUS during
// initialization
task t_audit_register_fields();
  int tag;
  bit [31:0] v;
  bit [11:0] ro[6] = '{
      VH_REG_ID,
      VH_REG_STRAP,
      VH_REG_STATUS,
      VH_REG_FENCE_CORES,
      VH_REG_FENCE_IO,
      VH_REG_RAS_FIRST_SYN
  };
  bit [31:0] ro_value[6];

  // STATUS during and after initialization
  env.strict_init = 1;
  env.reset_slice(8);
  tag = env.apb.push(0, VH_REG_STATUS, 0);
  while (env.apb.done_tag < tag) @(posedge env.vif.clk);
  expect_that(!env.apb.last_err && env.apb.last_rdata == 0, $sformatf(
              "STATUS read in the first cycle after reset returned %h PSLVERR %0d",
              env.apb.last_rdata,
              env.apb.last_err
              ));
  env.cycles(300);
  expect_that(!env.init_seen, "link credits given 300 cycles after reset");
  audit_reg(VH_REG_STATUS, 0, "STATUS while the arrays initialize");
  env.wait_init();
  audit_reg(VH_REG_STATUS, 1, "STATUS once link credits are given");

  // Reset values of the fence registers
  audit_reg(VH_REG_FENCE_LIMIT, 32'h400, "FENCE_LIMIT");
  audit_reg(VH_REG_FENCE_CORES, 0, "FENCE_CORES");
  audit_reg(VH_REG_FENCE_IO, 0, "FENCE_IO");

  // Reserved bits, floors and byte merges
  audit_write(VH_REG_FENCE_LIMIT, '1, 4'hf, 0, "FENCE_LIMIT");
  audit_reg(VH_REG_FENCE_LIMIT, 32'hfff, "FENCE_LIMIT after a write of ones");
  audit_write(VH_REG_FENCE_LIMIT, 32'h3f, 4'hf, 0, "FENCE_LIMIT");
  audit_reg(VH_REG_FENCE_LIMIT, 32'h40, "FENCE_LIMIT after a write of 0x3f");
  env.apb_write(VH_REG_FENCE_LIMIT, 32'h400);
  audit_write(VH_REG_FENCE_LIMIT, 32'h0000_0010, 4'h1, 0, "FENCE_LIMIT");
  audit_reg(VH_REG_FENCE_LIMIT, 32'h410, "FENCE_LIMIT after a write of byte 0 only");
  audit_write(VH_REG_FENCE_LIMIT, 32'h0000_0025, 4'h2, 0, "FENCE_LIMIT");
  audit_reg(VH_REG_FENCE_LIMIT, 32'h40, "FENCE_LIMIT after a byte-1 write that leaves 0");
  env.apb_write(VH_REG_FENCE_LIMIT, 32'h400);

  audit_write(VH_REG_GRANT_RECLAIM, 32'h0000_00ff, 4'hf, 0, "GRANT_RECLAIM");
  audit_reg(VH_REG_GRANT_RECLAIM, 32'h100, "GRANT_RECLAIM after a write of 0xff");
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  audit_write(VH_REG_GRANT_RECLAIM, 32'hffff_0034, 4'h2, 0, "GRANT_RECLAIM");
  audit_reg(VH_REG_GRANT_RECLAIM, 32'h100, "GRANT_RECLAIM after a byte-1 write that leaves 0");
  audit_write(VH_REG_GRANT_RECLAIM, 32'h0000_0034, 4'h1, 0, "GRANT_RECLAIM");
  audit_reg(VH_REG_GRANT_RECLAIM, 32'h134, "GRANT_RECLAIM after a byte-0 write");
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);

  audit_write(VH_REG_QOS_AGING, 32'hffff_ff00, 4'hf, 0, "QOS_AGING");
  audit_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after a write whose field is 0");
  audit_write(VH_REG_QOS_AGING, 32'h0000_0007, 4'h0, 0, "QOS_AGING");
  audit_reg(VH_REG_QOS_AGING, 32'h1, "QOS_AGING after a write without strobes");

  for (int b = 0; b < 3; b++) begin
    audit_write(VH_REG_BI_TIMEOUT, 32'hffff_fff0 | 32'(b), 4'hf, 0, "BI_TIMEOUT");
    audit_reg(VH_REG_BI_TIMEOUT, 32'h3, $sformatf("BI_TIMEOUT after a write of %0d", b));
  end
  audit_write(VH_REG_BI_TIMEOUT, 32'h4, 4'hf, 0, "BI_TIMEOUT");
  audit_reg(VH_REG_BI_TIMEOUT, 32'h4, "BI_TIMEOUT after a write of 4");
  env.apb_write(VH_REG_BI_TIMEOUT, 32'hf);

  audit_write(VH_REG_RAS_IRQ_EN, '1, 4'hf, 0, "RAS_IRQ_EN");
  audit_reg(VH_REG_RAS_IRQ_EN, '1, "RAS_IRQ_EN after a write of ones");
  env.cycles(2);
  expect_that(!env.vif.irq, "irq high with every enable set and no event");
  audit_write(VH_REG_RAS_IRQ_EN, 32'h0, 4'h5, 0, "RAS_IRQ_EN");
  audit_reg(VH_REG_RAS_IRQ_EN, 32'hff00_ff00, "RAS_IRQ_EN after a write of bytes 0 and 2");
  env.apb_write(VH_REG_RAS_IRQ_EN, 32'h0);

  audit_write(VH_REG_PF_THRESH, 32'hffff_ff85, 4'h1, 0, "PF_THRESH");
  audit_reg(VH_REG_PF_THRESH, 32'h05, "PF_THRESH after a byte-0 write with bit 7 set");
  env.apb_write(VH_REG_PF_THRESH, 32'h8);

  // Read-only words ignore writes, and PRDATA is 0 for every write
  foreach (ro[i]) env.reg_read(ro[i], ro_value[i]);
  foreach (ro[i]) begin
    audit_write(ro[i], ~ro_value[i], 4'hf, 0, "read-only word");
    audit_reg(ro[i], ro_value[i], "read-only word after a write");
  end
  audit_write(VH_REG_RAS_LOG_CTRL, 32'h7fff_ffff, 4'hf, 0, "RAS_LOG_CTRL");
  audit_reg(VH_REG_RAS_LOG_CTRL, 0, "RAS_LOG_CTRL after a write without bit 31");
  audit_write(12'h0fc, '1, 4'hf, 1, "hole");
  audit_write(12'h03a, '1, 4'hf, 1, "unaligned offset");
  audit_write(12'(VH_REG_PERF_BASE + 4 * VH_PERF_N), '1, 4'hf, 1, "word after PERF");

  // PPROT changes nothing
  env.apb.prot = 3'b111;
  audit_reg(VH_REG_ID, VH_ID_VALUE, "ID read with PPROT 7");
  audit_write(VH_REG_PF_THRESH, 32'h21, 4'hf, 0, "PF_THRESH with PPROT 7");
  env.apb.prot = 3'b010;
  audit_reg(VH_REG_PF_THRESH, 32'h21, "PF_THRESH written and read with PPROT set");
  env.apb.prot = 3'b000;
  env.apb_write(VH_REG_PF_THRESH, 32'h8);
  env.finish();
endtask

// Log records of ingress events
// ---------------------------------------------------------------------------

task audit_one_record(int cls, int node, bit [47:0] addr, bit [15:0] syn, string what);
  env.cycles(40);
  audit_read_log();
  expect_that(audit_log.size() == 1, $sformatf(
              "%s: %0d log records, expected 1", what, audit_log.size()));
  audit_expect_record(0, cls, node, addr, syn, 16'hffff, what);
  clear_log();
  env.cycles(4);
endtask

task t_audit_ingress_records();
  line_t x = env.line_at(720, 84);
  line_t other = line_of(sla_of(x), env.slice + 5'd1);
  vh_tb_txn t;
  req_t q = '{default: 0};
  snp_t s = '{default: 0};
  rsp_t r = '{default: 0};
  dat_t w = '{default: 0};
  bit [31:0] v;
  start();
  clear_log();

  t = nd[6].request(VH_REQ_RD_SHARED, addr_of(x) | 48'd8, 3'd3);
  t.expect_err = 1;
  env.wait_done(t);
  audit_one_record(VH_EV_BAD_SIZE, 6, addr_of(x) | 48'd8, {3'd0, VH_REQ_RD_SHARED, t.txnid},
                   "ReadShared of eight bytes");

  t = nd[33].request(VH_REQ_RD_NOSNP, addr_of(other) | 48'd32, 3'd5);
  t.expect_err = 1;
  env.wait_done(t);
  audit_one_record(VH_EV_WRONG_SLICE, 33, addr_of(other) | 48'd32, {3'd0, VH_REQ_RD_NOSNP, t.txnid},
                   "ReadNoSnp of another slice");

  t = nd[7].request(VH_REQ_WR_NOSNP_FULL, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  expect_that(t.got_comp && t.htid == 0, $sformatf(
              "core WriteNoSnpFull: Comp %0d htid %h", t.got_comp, t.htid));
  audit_one_record(VH_EV_BAD_SRC_KIND, 7, addr_of(x), {3'd0, VH_REQ_WR_NOSNP_FULL, t.txnid},
                   "WriteNoSnpFull from a core");

  t = nd[34].request(VH_REQ_EXCL_LOAD, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  audit_one_record(VH_EV_BAD_SRC_KIND, 34, addr_of(x), {3'd0, VH_REQ_EXCL_LOAD, t.txnid},
                   "ExclLoad from an I/O agent");

  t = nd[35].request(5'h1e, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);
  audit_one_record(VH_EV_UNKNOWN_OPC, 35, addr_of(x), {3'd0, 5'h1e, t.txnid}, "REQ opcode 0x1e");

  // Malformed flits sent raw
  q.opc   = VH_REQ_RD_UNIQUE;
  q.src   = 7'd45;
  q.tgt   = env.home_id;
  q.txnid = 8'h5a;
  q.size  = VH_SIZE_LINE;
  q.addr  = addr_of(x);
  env.mesh.send(CH_REQ, 45, fbits_t'(req_pack(q)), 0);
  audit_one_record(VH_EV_BAD_NODE, 45, addr_of(x), {3'd0, VH_REQ_RD_UNIQUE, 8'h5a},
                   "ReadUnique from node 45");

  s.opc  = VH_SNP_UNIQUE;
  s.src  = 7'd4;
  s.tgt  = env.home_id;
  s.htid = 9'h1a5;
  s.line = x;
  env.mesh.send(CH_SNP, 4, fbits_t'(snp_pack(s)), 0);
  audit_one_record(VH_EV_SNP_IN, 4, addr_of(x), {2'd1, 1'b0, 5'(VH_SNP_UNIQUE), 8'ha5},
                   "snoop sent to the slice");

  r.opc  = VH_RSP_COMP;
  r.src  = 7'd2;
  r.tgt  = env.home_id;
  r.htid = 9'h0c3;
  env.mesh.send(CH_RSP, 2, fbits_t'(rsp_pack(r)), 0);
  audit_one_record(VH_EV_UNKNOWN_OPC, 2, 48'h0, {2'd2, 1'b0, 5'(VH_RSP_COMP), 8'hc3},
                   "inbound Comp");

  w.opc  = VH_DAT_COMP_DATA;
  w.src  = 7'd3;
  w.tgt  = env.home_id;
  w.htid = 9'h155;
  w.be   = '1;
  env.mesh.send(CH_DAT, 3, dat_pack(w), 0);
  audit_one_record(VH_EV_UNKNOWN_OPC, 3, 48'h0, {2'd3, 1'b0, 5'(VH_DAT_COMP_DATA), 8'h55},
                   "inbound CompData");

  w.opc  = VH_DAT_WR_DATA;
  w.src  = 7'd7;
  w.htid = 9'd12;
  w.beat = 1;
  env.mesh.send(CH_DAT, 7, dat_pack(w), 0);
  audit_one_record(VH_EV_DAT_STRAY, 7, 48'h0, {3'(VH_DAT_WR_DATA), 1'b1, 3'd0, 9'd12},
                   "WrData beat 1 for a free tracker");

  raw_rsp_txn(35, VH_RSP_COMP_ACK, 9'h01a, 8'd0);
  audit_one_record(VH_EV_ACK_STRAY, 35, 48'h0, 16'h001a, "CompAck from an I/O agent");

  r.opc  = VH_RSP_SNP_RESP;
  r.src  = 7'd3;
  r.htid = 9'h00d;
  r.resp = VH_ST_I;
  env.mesh.send(CH_RSP, 3, fbits_t'(rsp_pack(r)), 0);
  audit_one_record(VH_EV_RSP_STRAY, 3, 48'h0, 16'h000d, "SnpResp for a free tracker");

  r.resp = 3'd6;
  r.htid = 9'h10e;
  env.mesh.send(CH_RSP, 3, fbits_t'(rsp_pack(r)), 0);
  audit_one_record(VH_EV_RSP_STRAY, 3, 48'h0, {3'd0, 3'd6, 1'b0, 9'h10e}, "SnpResp in state 6");

  // The first record after a clear matches its log entry
  r.resp = VH_ST_I;
  r.src  = 7'd5;
  r.htid = 9'h00b;
  env.mesh.send(CH_RSP, 5, fbits_t'(rsp_pack(r)), 0);
  env.cycles(40);
  expect_reg(VH_REG_RAS_FIRST_INFO, 32'h8000_0000 | (32'd5 << 8) | VH_EV_RSP_STRAY,
             "RAS_FIRST_INFO of a stray SnpResp");
  expect_reg(VH_REG_RAS_FIRST_ADDR_LO, 0, "RAS_FIRST_ADDR_LO of a stray SnpResp");
  expect_reg(VH_REG_RAS_FIRST_ADDR_HI, 0, "RAS_FIRST_ADDR_HI of a stray SnpResp");
  expect_reg(VH_REG_RAS_FIRST_SYN, 32'h0000_000b, "RAS_FIRST_SYN of a stray SnpResp");
  env.reg_read(VH_REG_RAS_LOG_CTRL, v);
  expect_that(v == 1, $sformatf("RAS_LOG_CTRL reads %h after one event", v));

  // Every credit came home
  own_dirty(0, x);
  read_expect(1, x, VH_ST_SC, 0, "read after the malformed flits");
  env.finish();
endtask

// A grant held past GRANT_RECLAIM: the reclaim names the requester and class, and the late
// resend names the request
task t_audit_grant_records();
  vh_tb_txn fill[$];
  vh_tb_txn t;
  vh_tb_txn late;
  line_t x = env.line_at(730, 85);
  int reclaim;
  int lateg;
  start();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h0);
  env.mem.rd_lat_min = 800;
  env.mem.rd_lat_max = 800;
  foreach (nd[n]) nd[n].l2_ways = 1000;
  for (int k = 0; k < 64; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(731, k)));
  env.cycles(100);
  nd[36].qos = 2'd2;
  nd[36].hold_grants = 1;
  t = nd[36].read_nosnp(addr_of(x) | 48'd48, 3'd4);
  env.cycles(50);
  expect_that(t.retries == 1, "read with every tracker busy was not retried");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  while (nd[36].held_grants.size() == 0) @(posedge env.vif.clk);
  clear_log();
  env.cycles(400);
  nd[36].hold_grants = 0;
  late = nd[36].held_grants.pop_front();
  nd[36].send_req(late);
  env.wait_done(late);
  env.wait_all(fill);
  settle();
  audit_read_log();
  reclaim = audit_find(VH_EV_GRANT_RECLAIM, 0);
  lateg   = audit_find(VH_EV_LATE_GRANT, 0);
  audit_expect_record(reclaim, VH_EV_GRANT_RECLAIM, 36, 48'h0, {2'd2, 8'h0, 6'h0}, 16'hffc0,
                      "grant left unused");
  audit_expect_record(lateg, VH_EV_LATE_GRANT, 36, addr_of(x) | 48'd48, {
                      2'd2, 1'b0, VH_REQ_RD_NOSNP, late.txnid}, 16'hffff,
                      "credited resend after the reclaim");
  nd[36].qos = 2'd0;
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask

// Outbound credits
// ---------------------------------------------------------------------------

// The mesh returns more credits than the counter holds before any flit is due. The slice may
// use 15 of them, and the rest only once the mesh returns credits again.
task audit_credit_max(int ch);
  vh_tb_txn ts[$];
  int prior;
  int sent;
  int want = (ch == OUT_RSP) ? 20 : 10;
  int flits = (ch == OUT_RSP) ? 1 : 2;
  string name = (ch == OUT_RSP) ? "RSP" : "DAT";
  while (env.mesh.held[ch] < 20) @(posedge env.vif.clk);
  env.mesh.hold_until[ch] = env.now + 100000;
  prior = env.mesh.recv[ch];
  for (int k = 0; k < want; k++) begin
    line_t l = env.line_at(740 + ch, 86 + k);
    if (ch == OUT_RSP)
      ts.push_back(nd[32+k%8].request(VH_REQ_MAKE_INVALID, addr_of(l), VH_SIZE_LINE));
    else ts.push_back(nd[32+k%8].read_nosnp(addr_of(l), VH_SIZE_LINE));
  end
  env.cycles(1500);
  sent = env.mesh.recv[ch] - prior;
  expect_that(
      sent == VH_EGR_CRD_MAX, $sformatf(
      "%s: %0d flits sent on %0d returned credits, expected %0d", name, sent, 20, VH_EGR_CRD_MAX));
  expect_that(env.mesh.held[ch] == 20 - sent, "mesh credit count out of step");
  env.mesh.hold_until[ch] = env.now;
  env.wait_all(ts);
  expect_that(env.mesh.recv[ch] - prior == want * flits, $sformatf(
              "%s: %0d flits after credits resumed, expected %0d",
              name,
              env.mesh.recv[ch] - prior,
              want * flits
              ));
endtask

task t_audit_credit_max();
  env.mesh.limit[OUT_RSP] = 20;
  env.mesh.limit[OUT_DAT] = 20;
  start();
  audit_credit_max(OUT_RSP);
  settle();
  env.mesh.limit[OUT_RSP] = VH_EGR_CRD_MAX;
  audit_credit_max(OUT_DAT);
  env.mesh.limit[OUT_DAT] = VH_EGR_CRD_MAX;
  env.finish();
endtask

// Fields of outbound RSP flits
// ---------------------------------------------------------------------------

function void audit_check_rsp(rsp_t r);
  string name = $sformatf("RSP opcode %0d to node %0d txnid %0d", r.opc, r.tgt, r.txnid);
  if (r.fwd || r.dhome || r.pdirty || r.wbpend)
    env.fail($sformatf("%s: SnpResp flags %b%b%b%b set", name, r.fwd, r.dhome, r.pdirty, r.wbpend));
  case (r.opc)
    VH_RSP_COMP: if (r.qos != 0) env.fail($sformatf("%s: qos %0d", name, r.qos));
    VH_RSP_COMP_DBID, VH_RSP_DBID:
    if (r.qos != 0 || r.resp != 0) env.fail($sformatf("%s: qos %0d resp %0d", name, r.qos, r.resp));
    VH_RSP_RETRY_ACK, VH_RSP_DECLINED:
    if (r.htid != 0 || r.resp != 0 || r.err != 0)
      env.fail($sformatf("%s: htid %h resp %0d err %0d", name, r.htid, r.resp, r.err));
    VH_RSP_PCRD_GRANT:
    if (r.txnid != 0 || r.htid != 0 || r.resp != 0 || r.err != 0)
      env.fail($sformatf(
               "%s: txnid %0d htid %h resp %0d err %0d", name, r.txnid, r.htid, r.resp, r.err));
    default: env.fail($sformatf("%s: opcode not sent by a home", name));
  endcase
endfunction

task t_audit_rsp_fields();
  line_t x = env.line_at(750, 87);
  line_t y = env.line_at(751, 87);
  vh_tb_txn t;
  vh_tb_txn ts[$];
  int kinds[9];
  start();
  env.mesh.log_rsp = 1;

  // Comp, CompDBIDResp and DBIDResp of every kind of request that gets one
  own_clean(0, x);
  read_expect(1, x, VH_ST_SC, 0, "sharer setup");
  t = nd[1].upgrade(x);
  env.wait_done(t);
  writeback(1, x, WB_DIRTY);
  own_clean(2, y);
  writeback(2, y, WB_EVICT);
  t = nd[32].clean_shared(x);
  env.wait_done(t);
  t = nd[33].request(VH_REQ_MAKE_INVALID, addr_of(x), VH_SIZE_LINE);
  env.wait_done(t);
  io_write(34, y, 8, 3'd3);
  amo_expect(35, VH_REQ_ATOM_ADD, y, 16, 3'd3, 64'd3, 0, 0, "atomic");
  t = nd[36].request(VH_REQ_EVICT, addr_of(x), VH_SIZE_LINE);
  t.expect_err = 1;
  env.wait_done(t);

  // Declined, with the class of the request
  env.apb_write(VH_REG_PF_THRESH, 32'h7f);
  nd[3].qos = 2'd2;
  t = nd[3].prefetch(env.line_at(752, 87));
  env.wait_done(t);
  expect_that(t.declined, "PrefetchRead with PF_THRESH above 64 was not declined");
  nd[3].qos = 2'd0;
  env.apb_write(VH_REG_PF_THRESH, 32'h8);

  // RetryAck and PCrdGrant: class 1 has no share and the pool holds one tracker
  env.apb_write(VH_REG_QOS_SHARE, 32'h3f00_0000);
  env.mem.rd_lat_min = 300;
  env.mem.rd_lat_max = 300;
  for (int k = 0; k < 6; k++) begin
    nd[4+k].qos = 2'd1;
    ts.push_back(nd[4+k].read_shared(env.line_at(753, 87 + k)));
  end
  env.wait_all(ts);
  for (int k = 0; k < 6; k++) nd[4+k].qos = 2'd0;
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  settle();

  foreach (env.mesh.rsp_seen[i]) begin
    rsp_t r = env.mesh.rsp_seen[i];
    audit_check_rsp(r);
    if (r.opc <= 8) kinds[r.opc]++;
    if (r.opc == VH_RSP_DECLINED)
      expect_that(r.qos == 2, $sformatf("Declined carries class %0d, expected 2", r.qos));
  end
  for (int o = VH_RSP_COMP; o <= VH_RSP_DECLINED; o++)
    expect_that(kinds[o] > 0, $sformatf("no RSP flit of opcode %0d was seen", o));
  env.mesh.log_rsp = 0;
  env.finish();
endtask

// B and R for IDs that name nothing outstanding
// ---------------------------------------------------------------------------

function int audit_free_id(bit busy[64], int count);
  for (int k = 0; k < count; k++) if (!busy[k]) return k;
  return -1;
endfunction

task audit_wait_strays(int want, string what);
  longint limit = env.now + 2000;
  while (env.mem.strays_taken < want && env.now < limit) @(posedge env.vif.clk);
  expect_that(env.mem.strays_taken == want, $sformatf(
              "%s: the slice took %0d stray beats, expected %0d", what, env.mem.strays_taken, want
              ));
endtask

// A stray R burst beside a slow read: both beats are dropped and logged as AXI_LATE with address
// and tracker 0, an error response also counts AXI_RERR, and the read gets its own data
task audit_stray_r(line_t z, int n, bit [1:0] rresp, int taken);
  vh_tb_txn t;
  int late0;
  int rerr0;
  int late1;
  int rerr1;
  int id;
  int first;
  int second;
  read_count(VH_EV_AXI_LATE, late0);
  read_count(VH_EV_AXI_RERR, rerr0);
  clear_log();
  t = nd[n].read_shared(z);
  while (env.mem.rd_out == 0) @(posedge env.vif.clk);
  id = audit_free_id(env.mem.rd_busy, VH_AXI_RD_N);
  env.mem.stray_rresp = rresp;
  env.mem.stray_r_id = id;
  audit_wait_strays(taken + 2, "R burst for an unknown ID");
  env.wait_done(t);
  expect_that(t.psn == 0, $sformatf("read beside a stray R burst has poison %b", t.psn));
  env.cycles(30);
  read_count(VH_EV_AXI_LATE, late1);
  read_count(VH_EV_AXI_RERR, rerr1);
  expect_that(late1 == late0 + 2, $sformatf(
              "two stray R beats counted %0d AXI_LATE events, expected 2", late1 - late0));
  expect_that(rerr1 == rerr0 + (rresp[1] ? 2 : 0), $sformatf(
              "two stray R beats with RRESP %0d counted %0d AXI_RERR events", rresp, rerr1 - rerr0
              ));
  audit_read_log();
  audit_records_of(VH_EV_AXI_RERR, 0, "stray R beats");
  audit_records_of(VH_EV_AXI_LATE, 2, "stray R beats");
  first  = audit_find(VH_EV_AXI_LATE, 0);
  second = (first < 0) ? -1 : audit_find(VH_EV_AXI_LATE, first + 1);
  audit_expect_record(first, VH_EV_AXI_LATE, 0, 48'h0, {6'd0, 6'(id), rresp, 1'b0, 1'b0}, 16'hffff,
                      "AXI_LATE record of stray beat 0");
  audit_expect_record(second, VH_EV_AXI_LATE, 0, 48'h0, {6'd0, 6'(id), rresp, 1'b1, 1'b0}, 16'hffff,
                      "AXI_LATE record of stray beat 1");
endtask

task t_audit_axi_stray();
  line_t x = env.line_at(760, 88);
  line_t y = env.line_at(761, 88);
  vh_tb_txn w;
  vh_tb_txn v;
  int id;
  start();
  env.mem.check_ready = 1;
  env.arrays.bd.ref_stray_axi(1);

  // A B for an unknown ID while an I/O write waits for its own. The write's slot stays busy, so
  // the read-back of the line waits for the real B.
  env.mem.wr_lat_min = 400;
  env.mem.wr_lat_max = 400;
  w = start_home_write(32, x, 0, VH_SIZE_LINE);
  while (env.mem.wr_out == 0) @(posedge env.vif.clk);
  id = audit_free_id(env.mem.wr_busy, VH_AXI_WR_N);
  env.mem.stray_b_id = id;
  audit_wait_strays(1, "B for an unknown ID");
  env.cycles(50);
  expect_that(rd_count(x) == 0 && env.mem.wr_out == 1, $sformatf(
              "after a stray B: %0d reads of the line and %0d writes outstanding",
              rd_count(
                  x
              ),
              env.mem.wr_out
              ));

  // The slot the stray named is then used by a write of its own
  v = start_home_write(33, y, 0, VH_SIZE_LINE);
  env.wait_done(w);
  env.wait_done(v);
  settle();
  env.mem.wr_lat_min = 8;
  env.mem.wr_lat_max = 40;

  // R bursts for unknown IDs beside slow reads
  env.mem.rd_lat_min = 400;
  env.mem.rd_lat_max = 400;
  audit_stray_r(env.line_at(762, 88), 5, 2'b10, 1);
  audit_stray_r(env.line_at(763, 88), 6, 2'b00, 3);
  audit_stray_r(env.line_at(764, 88), 7, 2'b11, 5);
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  read_expect(8, x, 3'd7, -1, "read of the line written beside a stray B");
  read_expect(9, y, 3'd7, -1, "read of the line written after a stray B");
  env.arrays.bd.ref_stray_axi(0);
  env.finish();
endtask
