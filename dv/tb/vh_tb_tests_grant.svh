// Grant order tests, included in vh_tb_tests

// Reads of all four classes with every tracker busy, first with every share 0 and then with
// class 3 holding a share of 64, so that the reference monitor knows at every grant which
// classes had room. QOS_AGING is drawn from 1 to 4 and lowered from 8 to 1 while the second
// round waits for grants.
task t_grant_order_classes();
  int unsigned aging = env.rng.range(1, 4);
  string what;
  start();
  foreach (nd[n]) begin
    nd[n].qos = 2'(n % 4);
    nd[n].l2_ways = 1000;
  end
  env.mem.rd_lat_min = 200;
  env.mem.rd_lat_max = 400;

  what = $sformatf("every share 0, QOS_AGING %0d", aging);
  env.apb_write(VH_REG_QOS_SHARE, 32'h0);
  env.apb_write(VH_REG_QOS_AGING, 32'(aging));
  issue_reads(4, 6, 120, 30000);
  expect_all_served(240, 30000, what);
  report_classes(what);

  // Classes 0 to 2 now share the one pool tracker, so memory answers faster
  what = "class 3 share 64, QOS_AGING lowered from 8 to 1";
  load.delete();
  settle();
  env.mem.rd_lat_min = 40;
  env.mem.rd_lat_max = 80;
  env.apb_write(VH_REG_QOS_SHARE, 32'h4000_0000);
  env.apb_write(VH_REG_QOS_AGING, 32'd8);
  issue_reads(4, 6, 121, 60000);
  env.apb_write(VH_REG_QOS_AGING, 32'd1);
  expect_all_served(240, 60000, what);
  report_classes(what);

  expect_count(VH_EV_GRANT_RECLAIM, 0, "grant order");
  expect_count(VH_EV_LATE_GRANT, 0, "grant order");
  env.mem.rd_lat_min = 8;
  env.mem.rd_lat_max = 40;
  settle();
  env.apb_write(VH_REG_QOS_SHARE, 32'h0808_0808);
  env.apb_write(VH_REG_QOS_AGING, 32'(VH_RST_QOS_AGING));
  env.finish();
endtask
