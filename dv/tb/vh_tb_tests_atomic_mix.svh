// Atomic contention over more QoS class mixes and grant-register settings, included in vh_tb_tests

typedef enum int {
  MIX_ALL_HIGH,
  MIX_HALF,
  MIX_ONE_LOW,
  MIX_MOD4,
  MIX_PER_REQUEST,
  MIX_PAIR,
  MIX_SAME,
  MIX_ONE_HIGH
} class_mix_e;

// Chunk state after the latest completion seen, the source of CAS compare values
bit [63:0] mix_seen[8];

// Classes of the even and odd cores in MIX_PAIR, and of every core in MIX_SAME
bit [1:0] mix_pair[2];

function bit [1:0] mix_class(class_mix_e mix, int core, int low_core);
  case (mix)
    MIX_ALL_HIGH: return 2'd3;
    MIX_HALF: return (core % 2 == 0) ? 2'd3 : 2'd0;
    MIX_ONE_LOW: return (core == low_core) ? 2'd0 : 2'd3;
    MIX_MOD4: return 2'(core % 4);
    MIX_PAIR: return mix_pair[core%2];
    MIX_SAME: return mix_pair[0];
    MIX_ONE_HIGH: return (core == low_core) ? 2'd3 : 2'd0;
    default: return 2'(env.rng.range(0, 3));
  endcase
endfunction

function bit [63:0] lane_value(bit [63:0] chunk, bit [47:0] addr, bit [2:0] size);
  bit [63:0] v = chunk >> (8 * addr[2:0]);
  return (size == 3) ? v : 64'(v[31:0]);
endfunction

function bit [63:0] lane_store(bit [63:0] chunk, bit [47:0] addr, bit [2:0] size, bit [63:0] value);
  if (size == 3) return value;
  if (addr[2]) return {value[31:0], chunk[31:0]};
  return {chunk[63:32], value[31:0]};
endfunction

// Any of the seven operations on a random chunk, 8 bytes or either 4-byte half
function vh_tb_txn mix_op(int core, line_t line);
  bit [4:0] opcodes[7] = '{
      VH_REQ_ATOM_ADD,
      VH_REQ_ATOM_SWAP,
      VH_REQ_ATOM_CAS,
      VH_REQ_ATOM_SMIN,
      VH_REQ_ATOM_SMAX,
      VH_REQ_ATOM_UMIN,
      VH_REQ_ATOM_UMAX
  };
  bit [4:0] opc = opcodes[env.rng.range(0, 6)];
  bit [2:0] size = env.rng.chance(50) ? 3'd3 : 3'd2;
  int chunk = env.rng.range(0, 7);
  bit [47:0] addr = addr_of(line) | 48'(8 * chunk);
  bit [63:0] operand = env.rng.next();
  bit [63:0] compare;

  if (size == 2 && env.rng.chance(50)) addr = addr | 48'd4;
  compare = lane_value(mix_seen[chunk], addr, size);
  if (size == 2) operand = 64'(operand[31:0]);
  return nd[core].atomic(opc, addr, size, operand, compare);
endfunction

// Replay every chunk's atomics in an order in which each CompData is the value before its
// atomic. A candidate that leaves the chunk unchanged is taken first, because it can sit at
// any point with that value and taking it never hides a later match.
function bit [63:0] replay_chunk(int chunk, bit [63:0] start_value, vh_tb_txn ops[$],
                                 ref int swapped);
  bit [63:0] value = start_value;
  vh_tb_txn left[$] = ops;

  left.sort with (item.t_done);
  while (left.size() > 0) begin
    int pick = -1;
    bit [63:0] result;

    foreach (left[i]) begin
      vh_tb_txn t = left[i];
      bit [63:0] old = lane_value(value, t.addr, t.size);
      if (t.data[63:0] == old) begin
        bit [63:0] after = lane_store(
            value, t.addr, t.size, atomic_apply(t.opc, t.size, old, t.operand, t.compare)
        );
        if (after == value) begin
          pick = i;
          break;
        end
        if (pick < 0) pick = i;
      end
    end
    if (pick < 0) begin
      env.fail($sformatf(
               "chunk %0d: no atomic left returns the value %h, %0d left, first %s returned %h",
               chunk,
               value,
               left.size(),
               left[0].describe(),
               left[0].data[63:0]
               ));
      return value;
    end

    begin
      vh_tb_txn t = left[pick];
      bit [63:0] old = lane_value(value, t.addr, t.size);
      result = atomic_apply(t.opc, t.size, old, t.operand, t.compare);
      if (t.opc == VH_REQ_ATOM_CAS && old == t.compare) swapped++;
      value = lane_store(value, t.addr, t.size, result);
      left.delete(pick);
    end
  end
  return value;
endfunction

// 32 cores keep depth atomics each in flight on one line. Every atomic must complete within
// 3,000 cycles of its REQ flit first going out, retries included.
task t_atomic_mix(string name, class_mix_e mix, int depth, int share = -1, int aging = -1);
  line_t z = env.line_at(702, 21);
  int per_core = 16;
  int low_core = 0;
  int issued[VH_CORE_N];
  vh_tb_txn all[$];
  vh_tb_txn open[$];
  vh_tb_txn by_chunk[8][$];
  ldata_t init_d;
  ldata_t expect_d;
  longint first = -1;
  longint worst[4] = '{default: -1};
  vh_tb_txn worst_txn[4];
  int worst_class = 0;
  int count[4] = '{default: 0};
  int cas = 0;
  int swapped = 0;
  int seed = 1;
  string classes = "";
  string drawn = "";
  bit [1:0] pair_high[5] = '{3, 3, 2, 2, 1};
  bit [1:0] pair_low[5] = '{2, 1, 1, 0, 0};
  bit [31:0] value;
  vh_tb_txn t;

  void'($value$plusargs("per_core=%d", per_core));
  start();

  // Grant registers, read back
  if (share >= 0) begin
    env.apb_write(VH_REG_QOS_SHARE, 32'(share));
    env.reg_read(VH_REG_QOS_SHARE, value);
    expect_that(value == 32'(share), $sformatf("QOS_SHARE reads %h", value));
  end
  if (aging >= 0) begin
    env.apb_write(VH_REG_QOS_AGING, 32'(aging));
    env.reg_read(VH_REG_QOS_AGING, value);
    expect_that(value == 32'(aging), $sformatf("QOS_AGING reads %0d", value));
  end

  // The seed picks the classes, so that seeds 1 to 5 of MIX_PAIR cover every pair other than
  // 3 and 0, and seeds 1 to 4 of MIX_SAME every class
  void'($value$plusargs("seed=%d", seed));
  mix_pair[0] = pair_high[(seed-1)%5];
  mix_pair[1] = pair_low[(seed-1)%5];
  if (mix == MIX_SAME) mix_pair[0] = 2'(seed % 4);
  low_core = env.rng.range(0, VH_CORE_N - 1);
  case (mix)
    MIX_ONE_LOW: drawn = $sformatf(", core %0d in class 0", low_core);
    MIX_ONE_HIGH: drawn = $sformatf(", core %0d in class 3", low_core);
    MIX_PAIR: drawn = $sformatf(", classes %0d and %0d", mix_pair[0], mix_pair[1]);
    MIX_SAME: drawn = $sformatf(", class %0d", mix_pair[0]);
    default: drawn = "";
  endcase
  watch_grants();
  init_d = env.chk.current(z);
  for (int w = 0; w < 8; w++) mix_seen[w] = init_d[w*64+:64];
  foreach (issued[c]) issued[c] = 0;

  // Issue, topping every core up to its depth
  forever begin
    bit more = 0;
    for (int c = 0; c < VH_CORE_N; c++) begin
      while (nd[c].outstanding() < depth && issued[c] < per_core) begin
        nd[c].qos = mix_class(mix, c, low_core);
        t = mix_op(c, z);
        all.push_back(t);
        open.push_back(t);
        issued[c]++;
      end
      if (issued[c] < per_core) more = 1;
    end
    for (int i = open.size() - 1; i >= 0; i--) begin
      vh_tb_txn a = open[i];
      if (a.done) begin
        bit [63:0] result = atomic_apply(a.opc, a.size, a.data[63:0], a.operand, a.compare);
        mix_seen[a.addr[5:3]] = lane_store(mix_seen[a.addr[5:3]], a.addr, a.size, result);
        open.delete(i);
      end
    end
    if (!more) break;
    @(posedge env.vif.clk);
  end
  env.wait_all(all);

  // Latency from the first time the flit went out, retries included
  foreach (all[i]) begin
    vh_tb_txn a = all[i];
    longint   lat = a.t_done - a.t_wire;
    expect_that(a.t_wire >= 0, $sformatf("%s never reached the link", a.describe()));
    expect_that(a.psn == 0, $sformatf("%s: poison %b", a.describe(), a.psn));
    expect_that((a.data >> ((1 << a.size) * 8)) == 0, $sformatf(
                "%s: CompData has bits set above the old value", a.describe()));
    if (first < 0 || a.t_wire < first) first = a.t_wire;
    count[a.qos]++;
    if (lat > worst[a.qos]) begin
      worst[a.qos] = lat;
      worst_txn[a.qos] = a;
    end
    if (a.opc == VH_REQ_ATOM_CAS) cas++;
    by_chunk[a.addr[5:3]].push_back(a);
  end
  for (int q = 0; q < 4; q++) if (worst[q] > worst[worst_class]) worst_class = q;

  // Worst of every class
  for (int q = 3; q >= 0; q--)
    if (count[q] > 0) classes = {classes, $sformatf(" class%0d %0d/%0d", q, worst[q], count[q])};
  $display("FIGURE %s %0d cycles target <= 3000 (%s, class %0d, %0d retries) worst/atomics:%s",
           name, worst[worst_class], worst_txn[worst_class].describe(), worst_class,
           worst_txn[worst_class].retries, classes);

  // Old values and final line against a serial order, after the figure so a data fault
  // still reports the latency
  expect_d = init_d;
  for (int w = 0; w < 8; w++)
    expect_d[w*64+:64] = replay_chunk(w, init_d[w*64+:64], by_chunk[w], swapped);
  env.chk.home_end(z, expect_d, env.chk.current_psn(z), first);
  t = nd[0].read_shared(z);
  env.wait_done(t);
  expect_that(t.data == expect_d, "line after the atomics differs from the serial replay");
  $display("NOTE %s: %0d atomics, %0d CAS of which %0d swapped%s", name, all.size(), cas, swapped,
           drawn);
  book_report(name);

  expect_that(worst[worst_class] <= 3000, $sformatf(
              "atomic completion took %0d cycles (%s, class %0d), over the target of 3000",
              worst[worst_class],
              worst_txn[worst_class].describe(),
              worst_class
              ));
  book_check();
  env.finish();
endtask
