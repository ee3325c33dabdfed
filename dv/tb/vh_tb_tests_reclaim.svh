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

// Node 33 resends a read whose grant was reclaimed while the PCrdGrant of its second retried
// read still waits in RSP egress. The late resend finds no live grant and no free tracker, so
// it must be retried, and the second read, resent as soon as its grant arrives, must be
// accepted into the tracker held for that grant.
task t_grant_egress_late_resend();
  vh_tb_txn fill[$];
  vh_tb_txn first;
  vh_tb_txn second;
  vh_tb_txn late;
  line_t x = env.line_at(1006, 12);
  line_t y = env.line_at(1006, 13);
  longint grant_at;
  longint held_to;
  int retried = 0;

  env.mesh.limit[OUT_RSP] = 0;
  start();
  env.mesh.limit[OUT_RSP] = 1;
  env.mesh.owed[OUT_RSP].push_back(env.now);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h400);
  env.mem.rd_lat_min = 800;
  env.mem.rd_lat_max = 800;
  foreach (nd[n]) nd[n].l2_ways = 1000;

  // First read retried, and its grant kept back by the node
  for (int k = 0; k < 64; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(1007, k)));
  env.cycles(100);
  nd[33].hold_grants = 1;
  first = nd[33].read_nosnp(addr_of(x), VH_SIZE_LINE);
  for (int k = 0; k < 300 && first.retries == 0; k++) @(posedge env.vif.clk);
  expect_that(first.retries == 1, "read with every tracker busy was not retried");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  while (nd[33].held_grants.size() == 0) @(posedge env.vif.clk);
  grant_at = env.now;
  env.wait_all(fill);
  env.cycles(60);

  // Every other tracker busy again, then the second read retried
  fill.delete();
  env.mem.rd_lat_min = 1500;
  env.mem.rd_lat_max = 1500;
  for (int k = 0; k < 63; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(1008, k)));
  env.cycles(100);
  foreach (fill[i]) retried += fill[i].retries;
  expect_that(retried == 0, $sformatf("%0d reads of 63 retried with 63 trackers free", retried));
  second = nd[33].read_nosnp(addr_of(y), VH_SIZE_LINE);
  for (int k = 0; k < 300 && second.retries == 0; k++) @(posedge env.vif.clk);
  expect_that(second.retries == 1, "second read with every tracker busy was not retried");

  // The RetryAck took the only RSP credit, so the grant that the reclaim frees waits in egress
  held_to = env.now + 3000;
  env.mesh.hold_until[OUT_RSP] = held_to;
  expect_that(env.now - grant_at < 32'h400, $sformatf(
              "second read retried %0d cycles after the first grant, too late for the test",
              env.now - grant_at
              ));
  while (env.now < grant_at + 32'h400 + 100) @(posedge env.vif.clk);
  expect_count(VH_EV_GRANT_RECLAIM, 1, "first grant left unused");

  // The late resend must not take the grant still in egress
  nd[33].hold_grants = 0;
  late = nd[33].held_grants.pop_front();
  nd[33].send_req(late);
  env.cycles(300);
  expect_that(rd_count(x) == 0 && !late.done,
              "late credited resend accepted into the tracker owed to the second read");
  expect_that(nd[33].grant_count == 1, "PCrdGrant left while RSP egress held no credit");

  // The grant leaves and the second read takes it
  env.mesh.hold_until[OUT_RSP] = env.now;
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  env.wait_done(second);
  env.wait_done(late);
  env.wait_all(fill);
  expect_that(second.retries == 1, $sformatf(
              "credited resend of the second read was retried (%0d RetryAck in all)", second.retries
              ));
  expect_that(late.retries == 2, $sformatf(
              "late credited resend got %0d RetryAck in all, expected 2", late.retries));
  expect_count(VH_EV_LATE_GRANT, 1, "late credited resend");

  env.apb_write(VH_REG_GRANT_RECLAIM, 32'h1000);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.finish();
endtask
