// Outbound link credits given in the first cycles after reset, included in vh_tb_tests

// Posedges with rst_n high, counted from its rise, at which each outbound credit was seen
longint link_reset_seen[3];

task link_reset_sample();
  longint edge_index = 0;
  for (int c = 0; c < 3; c++) link_reset_seen[c] = -1;
  @(posedge env.vif.rst_n);
  repeat (8) begin
    @(posedge env.vif.clk);
    if (env.vif.snp_out_crd && link_reset_seen[OUT_SNP] < 0) link_reset_seen[OUT_SNP] = edge_index;
    if (env.vif.rsp_out_crd && link_reset_seen[OUT_RSP] < 0) link_reset_seen[OUT_RSP] = edge_index;
    if (env.vif.dat_out_crd && link_reset_seen[OUT_DAT] < 0) link_reset_seen[OUT_DAT] = edge_index;
    edge_index++;
  end
endtask

// One credit on channel c, pulsed so that the slice samples it at the given edge after rst_n
// rises (edge 0 is the first). The mesh model gives none of its own, because its limit is 0
// until the pulse, and afterwards it returns that one credit after each flit.
task link_reset_pulse(int c, int edge_index);
  repeat (edge_index) @(negedge env.vif.clk);
  // After the environment has driven this cycle's inputs
  #2;
  case (c)
    OUT_SNP: env.vif.snp_out_crd = 1'b1;
    OUT_RSP: env.vif.rsp_out_crd = 1'b1;
    default: env.vif.dat_out_crd = 1'b1;
  endcase
  env.mesh.held[c]++;
  env.mesh.limit[c] = 1;
endtask

task link_reset_wait(vh_tb_txn t, int base[3], string what);
  longint since = env.now;
  while (!t.done) begin
    @(posedge env.vif.clk);
    if (env.now - since > 5000) begin
      env.fail($sformatf(
               "%s not done after 5,000 cycles; flits sent since reset SNP %0d RSP %0d DAT %0d",
               what,
               env.mesh.recv[OUT_SNP] - base[OUT_SNP],
               env.mesh.recv[OUT_RSP] - base[OUT_RSP],
               env.mesh.recv[OUT_DAT] - base[OUT_DAT]
               ));
      return;
    end
  end
endtask

// A reset with the credit of channel c pulsed at edge offset[c], then traffic that needs each
// channel at least twice, so that the one credit must also come back and be used again
task link_reset_round(int round, int offset[3]);
  line_t x = env.line_at(40 + round, 3);
  vh_tb_txn t;
  int base[3];
  string what;

  env.mesh.limit = '{0, 0, 0};
  fork
    link_reset_sample();
  join_none
  env.reset_slice(8);
  for (int c = 0; c < 3; c++) begin
    fork
      automatic int channel = c;
      automatic int edge_index = offset[c];
      link_reset_pulse(channel, edge_index);
    join_none
  end
  env.wait_init();
  for (int c = 0; c < 3; c++) begin
    expect_that(link_reset_seen[c] == offset[c], $sformatf(
                "round %0d: the credit of outbound channel %0d reached the slice at edge %0d, not %0d",
                round,
                c,
                link_reset_seen[c],
                offset[c]
                ));
    base[c] = env.mesh.recv[c];
  end
  what = $sformatf(
      "round %0d (SNP, RSP, DAT credits at edges %0d, %0d, %0d)",
      round,
      offset[0],
      offset[1],
      offset[2]
  );

  // DAT twice, then SNP and RSP, then all three again
  t = nd[1].read_unique(x);
  link_reset_wait(t, base, {what, ": ReadUnique miss"});
  nd[1].write_local(x);
  t = nd[2].read_shared(x);
  link_reset_wait(t, base, {what, ": ReadShared forwarded by the owner"});
  t = nd[2].evict_line(x, WB_EVICT);
  link_reset_wait(t, base, {what, ": Evict"});
  t = nd[3].read_unique(x);
  link_reset_wait(t, base, {what, ": ReadUnique of an owned line"});
  t = nd[3].evict_line(x, WB_DIRTY);
  link_reset_wait(t, base, {what, ": WriteBackDirty"});
  t = nd[4].read_shared(x);
  link_reset_wait(t, base, {what, ": ReadShared LLC hit"});
  settle();

  for (int c = 0; c < 3; c++)
    expect_that(env.mesh.recv[c] - base[c] >= 2, $sformatf(
                "%s: outbound channel %0d sent %0d flits", what, c, env.mesh.recv[c] - base[c]));
  $display("link_reset %s: SNP %0d RSP %0d DAT %0d flits", what,
           env.mesh.recv[OUT_SNP] - base[OUT_SNP], env.mesh.recv[OUT_RSP] - base[OUT_RSP],
           env.mesh.recv[OUT_DAT] - base[OUT_DAT]);
endtask

// Every channel at each of the first four edges, all together and then staggered
task t_link_reset_credit();
  int offset[3];
  for (int round = 0; round < 8; round++) begin
    for (int c = 0; c < 3; c++) offset[c] = (round < 4) ? round : (round + c) % 4;
    link_reset_round(round, offset);
  end
  env.finish();
endtask
