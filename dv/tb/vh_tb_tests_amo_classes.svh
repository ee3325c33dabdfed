// Atomic contention with the cores spread over the QoS classes, included in vh_tb_tests

// Each operation and size has a word of its own, and every one of them commutes with itself,
// so the final line does not depend on the order the slice chose
bit [63:0] amo_words[8];

function vh_tb_txn classes_op(int core, line_t line);
  int pick = env.rng.range(0, 7);
  bit [2:0] size = (pick % 2 == 0) ? 3'd3 : 3'd2;
  bit [63:0] operand = env.rng.next();
  bit [4:0] opc;
  case (pick / 2)
    0: opc = VH_REQ_ATOM_ADD;
    1: opc = VH_REQ_ATOM_UMAX;
    2: opc = VH_REQ_ATOM_SMIN;
    default: opc = (size == 3) ? VH_REQ_ATOM_UMIN : VH_REQ_ATOM_SMAX;
  endcase
  if (size == 2) operand = 64'(operand[31:0]);
  case (opc)
    VH_REQ_ATOM_ADD: amo_words[pick] = amo_words[pick] + operand;
    VH_REQ_ATOM_UMAX: if (operand > amo_words[pick]) amo_words[pick] = operand;
    VH_REQ_ATOM_UMIN: if (operand < amo_words[pick]) amo_words[pick] = operand;
    VH_REQ_ATOM_SMIN: begin
      if (size == 3 && $signed(operand) < $signed(amo_words[pick])) amo_words[pick] = operand;
      if (size == 2 && $signed(operand[31:0]) < $signed(amo_words[pick][31:0]))
        amo_words[pick] = operand;
    end
    default:
    if ($signed(operand[31:0]) > $signed(amo_words[pick][31:0]))
      amo_words[pick] = 64'(operand[31:0]);
  endcase
  if (size == 2) amo_words[pick] = 64'(amo_words[pick][31:0]);
  return nd[core].atomic(opc, addr_of(line) | 48'(8 * pick), size, operand, 0);
endfunction

// 32 cores keep four atomics each in flight on one line, core c in QoS class c mod 4, with
// the registers at reset. Every atomic must complete within 3,000 cycles of its REQ flit
// first going out, retries included.
task t_atomic_contention_classes();
  line_t z = env.line_at(701, 21);
  int per_core = 8;
  int issued[VH_CORE_N];
  vh_tb_txn all[$];
  ldata_t init_d;
  ldata_t expect_d;
  longint worst = 0;
  longint first = -1;
  vh_tb_txn worst_txn = null;
  vh_tb_txn t;
  void'($value$plusargs("per_core=%d", per_core));
  start();
  init_d = env.chk.current(z);
  for (int w = 0; w < 8; w++)
    amo_words[w] = (w % 2 == 0) ? init_d[w*64+:64] : 64'(init_d[w*64+:32]);
  foreach (issued[c]) begin
    issued[c] = 0;
    nd[c].qos = 2'(c % 4);
  end

  forever begin
    bit more = 0;
    for (int c = 0; c < VH_CORE_N; c++) begin
      while (nd[c].outstanding() < 4 && issued[c] < per_core) begin
        all.push_back(classes_op(c, z));
        issued[c]++;
      end
      if (issued[c] < per_core) more = 1;
    end
    if (!more) break;
    @(posedge env.vif.clk);
  end
  env.wait_all(all);

  foreach (all[i]) begin
    longint lat = all[i].t_done - all[i].t_wire;
    expect_that(all[i].t_wire >= 0, $sformatf("%s never reached the link", all[i].describe()));
    expect_that(all[i].psn == 0, $sformatf("%s: poison %b", all[i].describe(), all[i].psn));
    if (first < 0 || all[i].t_wire < first) first = all[i].t_wire;
    if (lat > worst) begin
      worst = lat;
      worst_txn = all[i];
    end
  end

  // Only the words the atomics touched change
  expect_d = init_d;
  for (int w = 0; w < 8; w++)
    if (w % 2 == 0) expect_d[w*64+:64] = amo_words[w];
    else expect_d[w*64+:32] = amo_words[w][31:0];
  env.chk.home_end(z, expect_d, env.chk.current_psn(z), first);
  t = nd[0].read_shared(z);
  env.wait_done(t);
  expect_that(t.data == expect_d, "line after the atomics differs from the ALU model");

  $display("FIGURE atomic_worst_classes %0d cycles target <= 3000 (%s, class %0d, %0d retries)",
           worst, worst_txn.describe(), worst_txn.qos, worst_txn.retries);
  expect_that(worst <= 3000, $sformatf(
              "atomic completion took %0d cycles (%s, class %0d), over the target of 3000",
              worst,
              worst_txn.describe(),
              worst_txn.qos
              ));
  env.finish();
endtask
