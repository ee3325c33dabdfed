// Atomic contention with the cores spread over the QoS classes

// Core c sends in class c mod classes, four atomics outstanding per core. The line's values
// are checked by t_atomic_contention; here we check the latency and give it per class.
task t_atomic_contention_classes(int classes);
  line_t z = env.line_at(700, 21);
  int per_core = 8;
  int depth = 4;
  int issued[VH_CORE_N];
  vh_tb_txn all[$];
  longint worst[4];
  vh_tb_txn worst_txn[4];
  longint first = -1;
  ldata_t init_d;
  lpsn_t init_p;
  ldata_t expect_d;
  bit [63:0] sum;
  bit [31:0] umax;
  bit signed [63:0] smin;

  start();
  init_d = env.chk.current(z);
  init_p = env.chk.current_psn(z);
  foreach (issued[c]) begin
    issued[c] = 0;
    nd[c].qos = 2'(c % classes);
  end
  foreach (worst[k]) worst[k] = -1;

  forever begin
    bit more = 0;
    for (int c = 0; c < VH_CORE_N; c++) begin
      while (nd[c].outstanding() < depth && issued[c] < per_core) begin
        all.push_back(contention_op(c, issued[c], z));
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
    expect_that(all[i].psn == 0, $sformatf("%s: poison %b", all[i].describe(), all[i].psn));
    if (first < 0 || all[i].t_wire < first) first = all[i].t_wire;
    if (lat > worst[all[i].qos]) begin
      worst[all[i].qos] = lat;
      worst_txn[all[i].qos] = all[i];
    end
  end
  for (int k = 0; k < classes; k++)
    $display(
        "FIGURE atomic_worst_class_%0d %0d cycles (wire %0d accept %0d done %0d retries %0d)",
        k,
        worst[k],
        worst_txn[k].t_wire,
        worst_txn[k].t_accept,
        worst_txn[k].t_done,
        worst_txn[k].retries
    );

  // Final line from the operands, whatever the order
  sum  = get_bytes(init_d, 0, 8);
  umax = 32'(get_bytes(init_d, 8, 4));
  smin = get_bytes(init_d, 16, 8);
  foreach (all[i]) begin
    case (all[i].opc)
      VH_REQ_ATOM_ADD: sum += all[i].operand;
      VH_REQ_ATOM_UMAX: if (all[i].operand[31:0] > umax) umax = all[i].operand[31:0];
      default: if ($signed(all[i].operand) < smin) smin = all[i].operand;
    endcase
  end
  expect_d = init_d;
  expect_d[63:0] = sum;
  expect_d[95:64] = umax;
  expect_d[191:128] = smin;
  env.chk.home_end(z, expect_d, init_p, first);
  for (int k = 0; k < classes; k++)
    expect_that(worst[k] <= 3000, $sformatf(
                "class %0d atomic took %0d cycles, over the target of 3000", k, worst[k]));
  env.finish();
endtask
