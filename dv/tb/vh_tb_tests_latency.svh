// LLC-hit latency with an LLC data write-back pending

// A read of line x finds a single-bit error in its data, and the corrected beat waits in the
// write-back queue, which holds every demand read of the data array until it has drained.
// A second core's LLC-hit read of line y follows d cycles later, for d from 0 to 8. We report
// the latency of each such read, and of the same pair without the error for comparison.
// This is a measurement, the latency target applies to the unloaded read only.
task t_lat_llc_hit_wb_pending();
  longint worst[2] = '{0, 0};
  int worst_offset[2] = '{-1, -1};
  start();
  for (int round = 0; round < 18; round++) begin
    int with_error = (round < 9) ? 1 : 0;
    int offset = round % 9;
    line_t x = env.line_at(900 + 2 * round, 14);
    line_t y = env.line_at(901 + 2 * round, 14);
    int set = 900 + 2 * round;
    int way;
    int prior;
    vh_tb_txn first;
    vh_tb_txn t;
    longint lat;

    own_dirty(0, x);
    writeback(0, x, WB_DIRTY);
    own_dirty(0, y);
    writeback(0, y, WB_DIRTY);
    settle();
    way = env.arrays.llt_way(x);
    expect_that(way >= 0 && env.arrays.llt_way(y) >= 0, "lines not in the LLC");
    if (way < 0) continue;
    if (with_error) env.arrays.lld_flip(set, way, offset % 2, offset % 4, 11);
    env.cycles(50);

    prior = rd_count(x) + rd_count(y);
    first = nd[1].read_shared(x);
    env.cycles(offset);
    t = nd[2].read_shared(y);
    env.wait_done(first);
    env.wait_done(t);
    expect_grant(t, VH_ST_SC, "LLC-hit read behind a write-back");
    expect_src(t, env.home_id, "LLC-hit read behind a write-back");
    expect_that(rd_count(x) + rd_count(y) == prior, "LLC-hit reads went to memory");
    expect_that(first.psn == 0 && t.psn == 0, "LLC-hit reads with a correctable error poisoned");
    lat = t.t_first_data - env.req_time[2*256+int'(t.txnid)];
    if (with_error)
      $display("FIGURE llc_hit_latency_wb_pending_offset_%0d %0d cycles", offset, lat);
    else $display("FIGURE llc_hit_latency_pair_offset_%0d %0d cycles", offset, lat);
    if (lat > worst[with_error]) begin
      worst[with_error] = lat;
      worst_offset[with_error] = offset;
    end
    settle();
  end
  $display("FIGURE llc_hit_latency_wb_pending %0d cycles (second read %0d cycles after the first)",
           worst[1], worst_offset[1]);
  $display("FIGURE llc_hit_latency_pair %0d cycles without the write-back (offset %0d)", worst[0],
           worst_offset[0]);
  expect_count(VH_EV_LLD_CE, 9, "LLC data correctable errors, one per first read");
  env.finish();
endtask
