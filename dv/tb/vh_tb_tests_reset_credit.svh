// Link credits and flits in the first cycles after reset

// Wait for a request with a limit, so that a lost credit fails here rather than at the watchdog
task wait_done_within(vh_tb_txn t, int limit, string what);
  int waited = 0;
  while (!t.done && waited < limit) begin
    @(posedge env.vif.clk);
    waited++;
  end
  expect_that(t.done, $sformatf("%s not done after %0d cycles", what, limit));
endtask

// Reset with one credit per outbound channel. The mesh model returns the credits of the
// other channels as usual, and we pulse the credit of the channel under test ourselves so
// that it is sampled at the given edge after rst_n rises.
task reset_credit_at(int channel, int edge_number);
  env.mesh.limit = '{1, 1, 1};
  env.mesh.limit[channel] = 0;
  env.reset_slice(8);

  // rst_n rose at this falling edge, so a pulse driven now is sampled at the first edge
  repeat (edge_number - 1) @(negedge env.vif.clk);
  #2;
  case (channel)
    OUT_SNP: env.vif.snp_out_crd = 1'b1;
    OUT_RSP: env.vif.rsp_out_crd = 1'b1;
    default: env.vif.dat_out_crd = 1'b1;
  endcase
  env.mesh.held[channel]  = 1;
  env.mesh.limit[channel] = 1;
  @(negedge env.vif.clk);
  env.wait_init();
endtask

// A read, a snoop with forwarding and a writeback use every outbound channel
task reset_credit_traffic(int channel, int edge_number, int round);
  line_t x = env.line_at(200 + round, 1);
  string what = $sformatf("channel %0d, credit at edge %0d", channel, edge_number);
  vh_tb_txn t;

  t = nd[0].read_unique(x);
  wait_done_within(t, 2000, {what, ": ReadUnique"});
  nd[0].write_local(x);
  t = nd[1].read_shared(x);
  wait_done_within(t, 2000, {what, ": ReadShared with a dirty owner"});
  expect_src(t, 0, {what, ": ReadShared with a dirty owner"});
  t = nd[0].evict_line(x, WB_DIRTY);
  wait_done_within(t, 2000, {what, ": WriteBackDirty"});
  settle();
endtask

task t_reset_credit();
  int round = 0;
  start();
  for (int channel = 0; channel < 3; channel++) begin
    for (int edge_number = 1; edge_number <= 4; edge_number++) begin
      reset_credit_at(channel, edge_number);
      reset_credit_traffic(channel, edge_number, round);
      round++;
    end
  end
  env.finish();
endtask

// Flits sent without a credit in the first cycles after reset. Before the internal reset
// is released (the first two edges) a flit is ignored, later it is logged as NO_CREDIT.
task t_reset_flit_no_credit();
  bit [31:0] count;
  bit err;
  vh_tb_txn t;
  int expected = 0;
  start();
  for (int edge_number = 1; edge_number <= 4; edge_number++) begin
    env.reset_slice(8);
    repeat (edge_number - 1) @(negedge env.vif.clk);
    #2;
    env.vif.rsp_in_valid = 1'b1;
    env.vif.rsp_in_flit  = '0;
    @(negedge env.vif.clk);
    #2;
    env.vif.rsp_in_valid = 1'b0;
    env.wait_init();
    env.apb_read(env.err_cnt_addr(VH_EV_NO_CREDIT), count, err);
    expected = (edge_number >= 3) ? 1 : 0;
    expect_that(!err && count == expected, $sformatf(
                "flit without credit at edge %0d: ERR_CNT[NO_CREDIT] %0d, expected %0d",
                edge_number,
                count,
                expected
                ));
  end
  t = nd[2].read_shared(env.line_at(210, 1));
  wait_done_within(t, 2000, "ReadShared after the resets");
  env.finish();
endtask
