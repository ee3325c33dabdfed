// CleanShared with the owner's data missing in part

// Core 0 holds a line in M and answers the SnpCleanShared of an I/O agent with UC and the
// data promised home, but sends only its first beat. The tracker timeout closes the buffer,
// and the line is written to memory with chunks 4 to 7 poisoned, because core 0 now holds it
// clean. The Comp carries DERR and the timeout is logged. Core 0 still forwards its copy,
// and once it drops the line silently a reader gets the poisoned half from memory.
task t_clean_shared_half_data();
  line_t x = env.line_at(671, 41);
  vh_tb_txn t;
  ldata_t d;
  int writes;
  start();
  set_timeout(64, 2);
  own_dirty(0, x);
  d = nd[0].lines[x].data;
  settle();
  clear_log();
  writes = wr_count(x);

  nd[0].snp_data_left = 1;
  nd[0].snp_data_mask = 2'b01;
  t = nd[32].clean_shared(x);
  t.expect_err = 1;
  env.wait_done(t);
  settle();
  expect_that(nd[0].cut_count == 1 && nd[0].cut_line == x, $sformatf(
              "core 0 did not cut its SnpData of line %h", x));
  expect_that(t.err == VH_ERR_DERR, $sformatf(
              "CleanShared with half the owner's data completes with err %0d, expected DERR", t.err
              ));
  expect_that(wr_count(x) == writes + 1, $sformatf(
              "CleanShared with half the owner's data wrote line %h %0d times, expected once",
              x,
              wr_count(
                  x
              ) - writes
              ));
  expect_that(env.mem.data.exists(x
              ) && env.mem.psn[x] == 8'hf0 && env.mem.data[x][255:0] == d[255:0], $sformatf(
              "memory holds line %h with poison %b, expected the owner's first beat and 11110000",
              x,
              env.mem.psn.exists(
                  x
              ) ? env.mem.psn[x] : 8'h0
              ));
  expect_that(
      nd[0].state(x) == VH_ST_UC, $sformatf(
      "owner of line %h is in %s after the SnpCleanShared, expected UC", x, st_name(nd[0].state(x))
      ));
  expect_count(VH_EV_TRK_TIMEOUT, 1, "CleanShared with half the owner's data");
  expect_log(VH_EV_TRK_TIMEOUT, 32'(addr_of(x)), 16'h0, 16'h0,
             "CleanShared with half the owner's data");

  // The owner is still listed and forwards its good copy
  read_expect(3, x, VH_ST_SC, 0, "read after the CleanShared with half the data");

  // Once every core has dropped the line, memory's poison reaches the next reader
  nd[0].silent_drop(x);
  nd[3].silent_drop(x);
  env.chk.home_end(x, d, 8'hf0, env.now);
  t = nd[5].read_shared(x);
  env.wait_done(t);
  expect_that(t.psn == 8'hf0, $sformatf(
              "read of line %h from memory has poison %b, expected 11110000", x, t.psn));
  set_timeout(VH_RST_TICK_DIV, VH_RST_TIMEOUT);
  env.finish();
endtask
