// Atomics on poisoned, uncorrectable and failed data, included in vh_tb_tests

// One atomic, judged by the memory-value checker, and the poison of its old value
task amo_expect(int n, bit [4:0] opc, line_t line, int off, bit [2:0] size, bit [63:0] operand,
                bit [63:0] compare, bit want_poison, string what);
  vh_tb_txn t;
  string name = opc_name(opc);
  env.chk.home_begin(line);
  t = nd[n].atomic(opc, addr_of(line) | 48'(off), size, operand, compare);
  t.home_write = 1;
  env.wait_done(t);
  expect_that(t.psn[0] == want_poison, $sformatf(
              "%s: %s at offset %0d of line %h returned poison %b, expected %0d",
              what,
              name,
              off,
              line,
              t.psn,
              want_poison
              ));
endtask

// Core n reads the line while memory answers it with SLVERR, so every chunk comes back
// poisoned, and then stores to one chunk, which clears the poison of that chunk only
task poisoned_owner(int n, line_t line, output int good);
  vh_tb_txn t;
  env.mem.rerr[line] = 1;
  void'(env.chk.get(line));
  t = nd[n].read_unique(line);
  env.wait_done(t);
  expect_that(t.psn == 8'hff, $sformatf("read with SLVERR returned poison %b", t.psn));
  env.mem.rerr.delete(line);
  nd[n].write_local(line);
  good = -1;
  for (int c = 0; c < 8; c++) if (!nd[n].lines[line].psn[c]) good = c;
  expect_that(good >= 0, $sformatf("core %0d holds line %h with no good chunk", n, line));
endtask

function bit llc_holds(line_t line, bit dirty);
  return env.arrays.llt_way(line) >= 0 && env.arrays.llc_dirty(line) == dirty;
endfunction

// Atomics on a dirty LLC line with one good chunk, on a line that memory answers with
// SLVERR, on a poisoned line Modified in a core, on LLC lines with an uncorrectable chunk
// and behind a victim write that fails
task t_atomic_poison_chunks();
  line_t p = env.line_at(950, 3);
  line_t q = env.line_at(951, 3);
  line_t r = env.line_at(952, 3);
  line_t s = env.line_at(953, 3);
  line_t u = env.line_at(954, 3);
  line_t v;
  int good;
  int bad;
  int reads;
  bit [63:0] old;
  ldata_t mem_line;
  lpsn_t mem_psn;
  start();
  env.chk.llc_holder = 1;

  // Dirty LLC line, every chunk but one poisoned
  poisoned_owner(0, p, good);
  bad = (good + 3) % 8;
  writeback(0, p, WB_DIRTY);
  settle();
  expect_that(llc_holds(p, 1), "poisoned writeback did not fill the LLC dirty");
  amo_expect(32, VH_REQ_ATOM_ADD, p, good * 8, 3'd3, 64'h11, 0, 0, "good chunk");
  amo_expect(1, VH_REQ_ATOM_SWAP, p, good * 8 + 4, 3'd2, 64'h5a5a_0001, 0, 0, "good chunk");
  old = get_bytes(env.chk.current(p), bad * 8, 8);
  amo_expect(33, VH_REQ_ATOM_CAS, p, bad * 8, 3'd3, 64'h77, old, 1, "poisoned chunk");
  amo_expect(2, VH_REQ_ATOM_UMAX, p, bad * 8 + 4, 3'd2, '1, 0, 1, "poisoned chunk");
  read_expect(3, p, VH_ST_SC, env.home_id, "read of a partly poisoned LLC line");
  amo_expect(4, VH_REQ_ATOM_SMIN, p, good * 8, 3'd3, 64'h8000_0000_0000_0000, 0, 0,
             "good chunk with a sharer");
  expect_that(nd[3].state(p) == VH_ST_I, "sharer kept its copy over an atomic");
  expect_that(llc_holds(p, 1), "LLC lost the partly poisoned line");

  // Memory answers SLVERR, so the line is never allocated
  env.mem.rerr[q] = 1;
  void'(env.chk.get(q));
  amo_expect(34, VH_REQ_ATOM_ADD, q, 0, 3'd3, 64'd5, 0, 1, "read with SLVERR");
  expect_that(env.arrays.llt_way(q) < 0, "atomic on a poisoned memory line allocated it");
  amo_expect(5, VH_REQ_ATOM_SWAP, q, 12, 3'd2, 64'd9, 0, 1, "read with SLVERR");
  expect_that(env.arrays.llt_way(q) < 0, "atomic on a poisoned memory line allocated it");
  expect_count_min(VH_EV_AXI_RERR, 2, "atomics on a line read with SLVERR");

  // With memory good again the next atomic must see memory's data
  env.mem.rerr.delete(q);
  env.mem.peek(q, mem_line, mem_psn);
  env.chk.home_begin(q);
  env.chk.home_end(q, mem_line, mem_psn, env.now);
  old = get_bytes(env.chk.current(q), 16, 8);
  amo_expect(35, VH_REQ_ATOM_CAS, q, 16, 3'd3, 64'h1234, ~old, 0, "compare that fails");
  expect_that(env.arrays.llt_way(q) < 0, "compare-and-swap that failed allocated its line");
  amo_expect(35, VH_REQ_ATOM_CAS, q, 16, 3'd3, 64'h1234, old, 0, "compare that matches");
  expect_that(llc_holds(q, 1), "compare-and-swap that matched left no dirty LLC line");

  // Poisoned line Modified in a core: the dirty data comes home and fills the LLC
  poisoned_owner(6, r, good);
  bad = (good + 5) % 8;
  amo_expect(36, VH_REQ_ATOM_UMIN, r, bad * 8, 3'd3, 64'd0, 0, 1, "poisoned dirty data home");
  expect_that(nd[6].state(r) == VH_ST_I, "owner kept its copy over an atomic");
  expect_that(llc_holds(r, 1), "dirty data that came home for an atomic left no dirty LLC line");
  amo_expect(7, VH_REQ_ATOM_SMAX, r, good * 8, 3'd3, 64'h7fff_0000_0000_0000, 0, 0,
             "good chunk after the owner's data came home");
  read_expect(8, r, VH_ST_SC, env.home_id, "read of the poisoned line after atomics");

  // Dirty LLC line with two bits flipped in chunk 2: that chunk is poisoned from now on
  plant_bad_line(9, s, 1, 0, 2);
  amo_expect(37, VH_REQ_ATOM_ADD, s, 16, 3'd3, 64'd3, 0, 1, "uncorrectable dirty chunk");
  amo_expect(37, VH_REQ_ATOM_ADD, s, 40, 3'd3, 64'd3, 0, 0, "good chunk of a dirty line");
  read_expect(10, s, VH_ST_SC, env.home_id, "read of a dirty line with a bad chunk");
  expect_count(VH_EV_LLD_UE, 1, "one uncorrectable chunk in a dirty line");

  // Clean LLC line with two bits flipped in chunk 7: dropped, and memory serves the atomic
  plant_bad_line(11, u, 0, 1, 3);
  reads = rd_count(u);
  amo_expect(38, VH_REQ_ATOM_SWAP, u, 56, 3'd3, 64'hfeed, 0, 0, "uncorrectable clean chunk");
  expect_that(rd_count(u) == reads + 1, "atomic on a bad clean line did not read memory");
  expect_count(VH_EV_LLD_UE, 2, "uncorrectable chunks in a dirty and a clean line");

  // Behind a victim write that fails, the atomic's read gets every chunk poisoned
  env.mem.wr_lat_min = 1500;
  env.mem.wr_lat_max = 1500;
  fill_llc_set(955, 30);
  for (int k = 0; k < 40; k++) env.mem.berr[env.line_at(955, 30+k)] = 1;
  failed_victim(955, 30 + VH_WAY_N, v);
  expect_that(env.mem.berr_seen == 0, "B error came before the atomic was sent");
  amo_expect(39, VH_REQ_ATOM_ADD, v, 8, 3'd3, 64'd7, 0, 1, "read held behind a failed write");
  expect_that(env.mem.berr_seen == 1, "atomic completed before the B response of its line");
  settle();
  amo_expect(12, VH_REQ_ATOM_SWAP, v, 24, 3'd3, 64'd1, 0, 1, "line restored poisoned");
  read_restored(13, v, "read after atomics on a failed line");
  expect_count(VH_EV_AXI_BERR, 1, "victim write with a B error");
  restore_memory_latency();
  env.finish();
endtask

// Non-cacheable and cacheable requests on one line
// ---------------------------------------------------------------------------

// Put a line into one of six states: memory, LLC clean, LLC dirty, Modified in a core,
// shared by two cores, or SD in one core beside an SC copy
task place_line(line_t line, int kind, int a, int b);
  case (kind)
    0: ;
    1: begin
      own_clean(a, line);
      writeback(a, line, WB_CLEAN);
    end
    2: begin
      own_dirty(a, line);
      writeback(a, line, WB_DIRTY);
    end
    3: own_dirty(a, line);
    4: begin
      own_clean(a, line);
      read_expect(b, line, VH_ST_SC, a, "second sharer");
    end
    default: begin
      own_dirty(a, line);
      read_expect(b, line, VH_ST_SC, a, "sharer beside a dirty owner");
    end
  endcase
  settle();
endtask

// An I/O write, and core reads of its line sent the cycle its CompDBIDResp arrives. Every
// request accepted after that response must see the written bytes.
task t_io_write_order();
  int rounds = 36;
  start();
  for (int r = 0; r < rounds; r++) begin
    line_t line = env.line_at(930 + r % 16, 60 + r);
    int kind = env.rng.range(0, 5);
    int holder = env.rng.range(0, 7);
    int sharer = 8 + env.rng.range(0, 7);
    int reader = 16 + env.rng.range(0, 7);
    int writer = 32 + env.rng.range(0, 3);
    bit [2:0] size = 3'(env.rng.range(0, 6));
    int off = env.rng.range(0, (64 >> size) - 1) << size;
    bit [4:0] opc;
    vh_tb_txn w;
    vh_tb_txn rd;
    string name;
    int pick = env.rng.range(0, 3);
    place_line(line, kind, holder, sharer);
    case (pick)
      0: opc = VH_REQ_RD_SHARED;
      1: opc = VH_REQ_RD_UNIQUE;
      2: opc = VH_REQ_EXCL_LOAD;
      default: opc = VH_REQ_PREFETCH;
    endcase
    name = opc_name(opc);
    w = start_home_write(writer, line, off, size);
    env.wait_done(w);
    rd = nd[reader].request(opc, addr_of(line), VH_SIZE_LINE);
    env.wait_done(rd);
    if (!rd.declined) begin
      bit differ = rd.psn != w.expect_psn;
      for (int c = 0; c < 8; c++)
      if (!rd.psn[c] && rd.data[c*64+:64] != w.expect_data[c*64+:64]) differ = 1;
      expect_that(!differ, $sformatf(
                  "round %0d: %s at the CompDBIDResp of a %0d-byte write at offset %0d to line %h (state %0d) missed the write",
                  r,
                  name,
                  1 << size,
                  off,
                  line,
                  kind
                  ));
    end
    settle();
  end
  env.finish();
endtask

// I/O writes whose WrData carries poison in chunks that they cover completely, to lines in
// every state of place_line. The poison must reach the LLC or memory and every later reader.
task t_io_write_poison();
  int rounds = 24;
  start();
  for (int r = 0; r < rounds; r++) begin
    line_t line = env.line_at(940 + r % 8, 80 + r);
    int kind = env.rng.range(0, 5);
    bit [2:0] size = 3'(env.rng.range(3, 6));
    int off = env.rng.range(0, (64 >> size) - 1) << size;
    lpsn_t mask = '0;
    vh_tb_txn w;
    place_line(line, kind, env.rng.range(0, 7), 8 + env.rng.range(0, 7));
    w = start_home_write(32 + env.rng.range(0, 3), line, off, size);
    for (int c = off / 8; c < (off + (1 << size)) / 8; c++) mask[c] = env.rng.chance(50);
    if (mask == '0) mask[off/8] = 1;
    w.wpsn = mask;
    w.expect_psn |= mask;
    env.wait_done(w);
    settle();
    read_expect(16 + env.rng.range(0, 7), line, -1, -1, "read after a poisoned I/O write");
    if (env.rng.chance(50)) begin
      vh_tb_txn t = nd[32].request(VH_REQ_MAKE_INVALID, addr_of(line), VH_SIZE_LINE);
      env.wait_done(t);
      settle();
    end
  end
  env.finish();
endtask

// A core sends an atomic to a line that it holds itself, Modified, clean unique, shared
// beside another sharer, SD beside a sharer, or SC beside a dirty owner. The requester is
// snooped like every other holder, so it ends without a copy, and the atomic runs on the
// newest data.
task t_atomic_own_line();
  start();
  for (int r = 0; r < 20; r++) begin
    line_t line = env.line_at(960 + r % 8, 90 + r);
    int kind = r % 5;
    int a = env.rng.range(0, 15);
    int b = 16 + env.rng.range(0, 15);
    int requester = a;
    bit [2:0] size = env.rng.chance(50) ? 3'd3 : 3'd2;
    int off = env.rng.range(0, (64 >> size) - 1) << size;
    bit [4:0] opc = 5'(VH_REQ_ATOM_ADD + env.rng.range(0, 6));
    bit [63:0] compare = env.rng.next();
    case (kind)
      0: own_dirty(a, line);
      1: own_clean(a, line);
      2: begin
        own_clean(a, line);
        read_expect(b, line, VH_ST_SC, a, "second sharer");
      end
      3: begin
        own_dirty(a, line);
        read_expect(b, line, VH_ST_SC, a, "sharer beside a dirty owner");
      end
      default: begin
        own_dirty(a, line);
        read_expect(b, line, VH_ST_SC, a, "sharer beside a dirty owner");
        requester = b;
      end
    endcase
    settle();
    if (env.rng.chance(50)) compare = get_bytes(env.chk.current(line), off, 1 << size);
    amo_expect(requester, opc, line, off, size, env.rng.next(), compare, 0,
               "atomic from a holder of the line");
    expect_that(nd[a].state(line) == VH_ST_I && nd[b].state(line) == VH_ST_I, $sformatf(
                "round %0d: a core kept line %h over an atomic", r, line));
    read_expect(31, line, -1, -1, "read after the atomic");
    settle();
  end
  env.finish();
endtask
