// Completions held in egress for link credit, included in vh_tb_tests

// Counts of the classes these tests watch
typedef struct {
  int timeouts;
  int ack_strays;
  int dat_strays;
  int late;
} credit_counts_t;

task credit_counts(output credit_counts_t c);
  read_count(VH_EV_TRK_TIMEOUT, c.timeouts);
  read_count(VH_EV_ACK_STRAY, c.ack_strays);
  read_count(VH_EV_DAT_STRAY, c.dat_strays);
  read_count(VH_EV_AXI_LATE, c.late);
endtask

// Every symptom goes into one message, so a failure shows the whole case
task credit_expect_quiet(credit_counts_t earlier, string what, string more = "");
  credit_counts_t later;
  string found = more;
  credit_counts(later);
  if (later.timeouts != earlier.timeouts)
    found = {found, $sformatf(", %0d TRK_TIMEOUT", later.timeouts - earlier.timeouts)};
  if (later.ack_strays != earlier.ack_strays)
    found = {found, $sformatf(", %0d ACK_STRAY", later.ack_strays - earlier.ack_strays)};
  if (later.dat_strays != earlier.dat_strays)
    found = {found, $sformatf(", %0d DAT_STRAY", later.dat_strays - earlier.dat_strays)};
  if (later.late != earlier.late)
    found = {found, $sformatf(", %0d AXI_LATE", later.late - earlier.late)};
  if (found != "")
    env.fail({
             what,
             ", while the slice waited only for its own link credit: ",
             found.substr(2, found.len() - 1)
             });
endtask

// The mesh hands out `count` credits of the channel once initialization is over. A test that
// wants to hold the channel empty later sets the limit to 0 and spends what the slice holds.
task credit_give(int ch, int count);
  env.mesh.limit[ch] = count;
  for (int k = 0; k < count; k++) env.mesh.owed[ch].push_back(env.now);
endtask

// One I/O write spends a single RSP credit (its CompDBIDResp), one ReadNoSnp two DAT credits
task credit_spend(int ch, int index);
  line_t scratch = env.line_at(560 + index, 40);
  vh_tb_txn t;
  env.mesh.limit[ch] = 0;
  while (env.mesh.held[ch] > 0) begin
    if (ch == OUT_RSP) io_write(34, scratch, 0, VH_SIZE_LINE);
    else begin
      t = nd[33].read_nosnp(addr_of(scratch), VH_SIZE_LINE);
      env.wait_done(t);
    end
  end
  settle();
  expect_that(env.mesh.held[ch] == 0, "the slice kept link credit that the test meant to spend");
endtask

// Give the credit back `hold` cycles after the request went out
task credit_release(vh_tb_txn t, int ch, int count, int hold);
  while (t.t_wire < 0 || env.now < t.t_wire + hold) @(posedge env.vif.clk);
  expect_that(!t.done, "the request completed while the slice held no link credit");
  env.mesh.limit[ch] = count;
endtask

// ReadShared misses, memory answers within 30 cycles, and the CompData waits for DAT credit
// past the tracker timeout. The beats taken from R complete the read, so the requester must
// get memory's line without poison, and the tracker must wait for the CompAck.
task t_credit_wait_read();
  int holds[2] = '{142, 250};
  line_t x;
  credit_counts_t earlier;
  vh_tb_txn t;
  ldata_t d;
  lpsn_t p;
  string what;
  string symptom;
  env.mesh.limit[OUT_DAT] = 0;
  start();
  credit_give(OUT_DAT, 2);
  set_timeout(64, 2);
  env.mem.rd_lat_min = 24;
  env.mem.rd_lat_max = 24;
  foreach (holds[r]) begin
    x = env.line_at(520 + r, 30);
    what = $sformatf("ReadShared with DAT credit held %0d cycles", holds[r]);
    credit_spend(OUT_DAT, r);
    credit_counts(earlier);
    t = nd[3].read_shared(x);
    t.timeout_ok = 1;
    credit_release(t, OUT_DAT, 2, holds[r]);
    env.wait_done(t);
    env.cycles(300);
    settle();
    env.mem.peek(x, d, p);
    $display("credit_wait_read: hold %0d, CompData psn %b, beat 1 %s", holds[r], t.psn,
             t.data[511:256] == d[511:256] ? "memory's" : "other");
    symptom = "";
    if (t.psn != 0 || t.data != d)
      symptom = $sformatf(
          ", CompData psn %b, data %s memory's line",
          t.psn,
          t.data == d ? "equal to" : "differs from"
      );
    credit_expect_quiet(earlier, what, symptom);
  end
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// Upgrade of a listed sharer whose Comp waits 384 cycles for RSP credit. The tracker must
// keep the line until the CompAck, which comes after the Comp.
task t_credit_wait_comp();
  line_t x = env.line_at(530, 30);
  credit_counts_t earlier;
  vh_tb_txn t;
  env.mesh.limit[OUT_RSP] = 0;
  start();
  credit_give(OUT_RSP, 1);
  set_timeout(64, 2);
  own_clean(0, x);
  read_expect(1, x, VH_ST_SC, 0, "second sharer");
  credit_spend(OUT_RSP, 0);
  credit_counts(earlier);
  t = nd[1].upgrade(x);
  credit_release(t, OUT_RSP, 1, 384);
  env.wait_done(t);
  env.cycles(300);
  settle();
  expect_that(t.got_comp, "Upgrade of a listed sharer got no Comp");
  credit_expect_quiet(earlier, "Upgrade with RSP credit held 384 cycles");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask

// WriteNoSnpFull and an atomic whose DBID response waits 384 cycles for RSP credit. The agent
// sends its data as soon as the response arrives, so nothing is missing.
task t_credit_wait_dbid();
  line_t y = env.line_at(540, 30);
  line_t z = env.line_at(541, 30);
  credit_counts_t earlier;
  vh_tb_txn t;
  ldata_t d;
  env.mesh.limit[OUT_RSP] = 0;
  start();
  credit_give(OUT_RSP, 1);
  set_timeout(64, 2);

  // Full I/O write, read back by the traffic model once its CompDBIDResp is in
  credit_spend(OUT_RSP, 0);
  credit_counts(earlier);
  for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
  env.chk.home_begin(y);
  t = nd[35].write_nosnp(addr_of(y), VH_SIZE_LINE, d, '1);
  t.home_write = 1;
  t.expect_data = d;
  t.expect_psn = '0;
  credit_release(t, OUT_RSP, 1, 384);
  env.wait_done(t);
  env.cycles(300);
  settle();
  credit_expect_quiet(earlier, "WriteNoSnpFull with RSP credit held 384 cycles");

  // AtomicAdd; the traffic model checks the old value and the line
  credit_spend(OUT_RSP, 1);
  credit_counts(earlier);
  env.chk.home_begin(z);
  t = nd[36].atomic(VH_REQ_ATOM_ADD, addr_of(z) | 48'd8, 3'd3, 64'h1111_2222_3333_4444, 0);
  t.home_write = 1;
  credit_release(t, OUT_RSP, 1, 384);
  env.wait_done(t);
  env.cycles(300);
  settle();
  expect_that(t.psn == 0, $sformatf("AtomicAdd with its DBIDResp held returned poison %b", t.psn));
  credit_expect_quiet(earlier, "AtomicAdd with RSP credit held 384 cycles");
  read_expect(4, z, -1, -1, "read after the atomic");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask
