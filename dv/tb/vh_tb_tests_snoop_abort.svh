// Snoops of a job that wait for SNP credit, included in vh_tb_tests

// Cores 0 and 2 share x from the LLC, and the slice holds no SNP credit. Core 1's ReadUnique
// must snoop both, and the mesh returns four SNP credits 384 cycles after the request, far
// beyond the timeout. The SnpResp wait opens only once the last snoop has been picked for the
// SNP egress register, so the credit hold alone times nothing out: both snoops leave, their
// answers are taken, and neither sharer keeps the line beside core 1. The slice has one DAT
// credit, which the mesh keeps back after the first CompData beat until both sharers have
// answered, so core 1 takes the line after them.
task t_snoop_abort_credit();
  line_t x = env.line_at(660, 97);
  int sharers[$] = '{0, 2};
  int seen[$];
  int strays;
  int prior;
  vh_tb_txn t;
  env.mesh.limit[OUT_SNP] = 0;
  env.mesh.limit[OUT_DAT] = 1;
  start();
  own_dirty(0, x);
  writeback(0, x, WB_DIRTY);
  read_expect(0, x, VH_ST_SC, env.home_id, "read of a line the LLC holds alone");
  read_expect(2, x, VH_ST_SC, env.home_id, "second reader served by the LLC");
  settle();
  foreach (sharers[k]) seen.push_back(nd[sharers[k]].snp_seen[VH_SNP_UNIQUE[2:0]]);
  read_count(VH_EV_RSP_STRAY, strays);
  timeouts_now(prior);
  set_timeout(64, 2);

  env.mesh.hold_until[OUT_DAT] = env.now + 520;
  t = nd[1].read_unique(x);
  while (env.now < t.t_issue + 384) @(posedge env.vif.clk);
  env.mesh.limit[OUT_SNP] = 4;
  for (int k = 0; k < 4; k++) env.mesh.owed[OUT_SNP].push_back(env.now);
  env.wait_done(t);
  settle();

  foreach (sharers[k]) begin
    int n = sharers[k];
    expect_that(nd[n].snp_seen[VH_SNP_UNIQUE[2:0]] == seen[k] + 1, $sformatf(
                "core %0d got %0d SnpUnique after SNP credit returned, expected 1",
                n,
                nd[n].snp_seen[VH_SNP_UNIQUE[2:0]] - seen[k]
                ));
    expect_that(nd[n].state(x) == VH_ST_I, $sformatf(
                "core %0d holds line %h in %s beside core 1", n, x, st_name(nd[n].state(x))));
  end
  expect_that(is_unique(t.resp), $sformatf("ReadUnique granted %s", st_name(t.resp)));
  expect_count(VH_EV_TRK_TIMEOUT, prior, "snoop job waiting for SNP credit");
  expect_count(VH_EV_RSP_STRAY, strays, "answers to snoops sent after the credit hold");
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask
