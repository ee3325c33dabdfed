// Grant reclaim tests, included in vh_tb_tests

// A PCrdGrant that waits in RSP egress for a mesh credit is not reclaimed there, because its
// GRANT_RECLAIM time starts only when it leaves the slice
task t_grant_reclaim_egress_held();
  vh_tb_txn fill[$];
  vh_tb_txn t;
  line_t x = env.line_at(1004, 12);
  longint fills_done;
  longint held_to;

  // One RSP credit, so that holding back its return stops RSP egress. The mesh gives it only
  // after initialization, because the slice does not count a credit pulse before then.
  env.mesh.limit[OUT_RSP] = 0;
  start();
  env.mesh.limit[OUT_RSP] = 1;
  env.mesh.owed[OUT_RSP].push_back(env.now);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h100);
  env.mem.rd_lat_min = 800;
  env.mem.rd_lat_max = 800;
  foreach (nd[n]) nd[n].l2_ways = 1000;

  // Every tracker busy, then a read that gets RetryAck
  for (int k = 0; k < 64; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(1005, k)));
  env.cycles(100);
  t = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  for (int k = 0; k < 300 && t.retries == 0; k++) @(posedge env.vif.clk);
  expect_that(t.retries == 1, "read with every tracker busy was not retried");

  // The RetryAck used the only RSP credit. We keep it from coming back while the trackers
  // free, so the grant waits in egress for far longer than GRANT_RECLAIM.
  held_to = env.now + 3000;
  env.mesh.hold_until[OUT_RSP] = held_to;
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.wait_all(fill);
  fills_done = env.now;
  expect_that(held_to - fills_done > 4 * 32'h100, $sformatf(
              "trackers freed %0d cycles before the RSP credit returns, too late for the test",
              held_to - fills_done
              ));
  expect_that(nd[33].grant_count == 0, "PCrdGrant left while RSP egress held no credit");

  // The grant leaves once the credit is back, and the resend takes it
  env.wait_done(t);
  expect_that(nd[33].grant_count == 1, $sformatf(
              "node 33 got %0d PCrdGrant, expected 1", nd[33].grant_count));
  expect_that(t.credited && t.t_send >= held_to, "credited resend went out before the hold ended");
  expect_that(t.retries == 1, $sformatf(
              "credited resend was retried (%0d RetryAck in all)", t.retries));
  expect_count(VH_EV_GRANT_RECLAIM, 0, "grant held in RSP egress");
  expect_count(VH_EV_LATE_GRANT, 0, "grant held in RSP egress");

  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask
