// Random traffic mixed with what the plain random test leaves out, included in vh_tb_tests

// Words that already hold a single-bit error, and the errors put in per array
bit mix_flipped[string];
int mix_flips[4];

// Same node, mesh and memory set-up as the random test
task mix_setup(int sets, bit backpressure);
  if (backpressure) begin
    env.mesh.limit = '{4, 6, 8};
    env.mesh.ret_delay_max = 6;
  end
  start();
  env.draw_grant_reclaim();
  env.gen.build(sets, 256, 32, 16, 16);
  foreach (nd[n]) begin
    nd[n].l2_sets = 16;
    nd[n].l2_ways = 4;
    nd[n].max_out = 4;
    nd[n].snp_delay_max = 12;
    nd[n].qos = 2'(env.rng.range(0, 3));
    env.gen.rate_pct[n] = 8;
  end
  if (backpressure) begin
    env.mesh.send_stall_pct = 10;
    env.mesh.send_delay_max = 3;
    env.mesh.hold_pct = 1;
    env.mem.ready_pct = 70;
    env.mem.gap_pct = 20;
  end
  env.mem.rd_lat_max = 120;
  env.mem.wr_lat_max = 120;
endtask

task mix_expect_none(int c, string what);
  expect_count(c, 0, what);
endtask

// QOS_SHARE fields from 0 to 24, now and then all large so that the pool keeps one tracker.
// Every share 0, or one class at 64 or more, lets the reference monitor see which classes
// have room, so it checks the grant order against them.
function bit [31:0] mix_random_shares();
  bit [31:0] v = '0;
  int top = env.rng.chance(25) ? 40 : 24;
  int pick = env.rng.range(0, 9);
  for (int c = 0; c < 4; c++) v[c*8+:7] = 7'(env.rng.range(0, top));
  if (pick < 2) v = '0;
  else if (pick == 2) v[env.rng.range(0, 3)*8+:7] = 7'(env.rng.range(64, 127));
  return v;
endfunction

task mix_write_qos();
  bit [31:0] shares = mix_random_shares();
  bit [31:0] aging = 32'(env.rng.range(0, 40));
  bit [31:0] thresh = 32'(env.rng.range(0, 70));
  $display("mix: QOS_SHARE %h QOS_AGING %0d PF_THRESH %0d", shares, aging, thresh);
  env.apb_write(VH_REG_QOS_SHARE, shares);
  env.draw_grant_reclaim();
  env.apb_write(VH_REG_QOS_AGING, aging);
  env.apb_write(VH_REG_PF_THRESH, thresh);
endtask

// One single-bit error in a word of the SF tags, SF state, LLC tags or LLC data of the
// traffic's sets. A word gets at most one, so every error stays correctable.
function void mix_flip(int sets);
  int kind = env.rng.range(0, 3);
  int set = env.rng.range(0, sets - 1);
  int way = env.rng.range(0, VH_WAY_N - 1);
  string key;
  case (kind)
    0: begin
      int copy = env.rng.range(0, 1);
      key = $sformatf("sf %0d %0d %0d", copy, set, way / 8);
      if (mix_flipped.exists(key)) return;
      env.arrays.sf_flip(copy, set, way, env.rng.range(0, env.arrays.sf_field_w() - 1));
    end
    1: begin
      int fw = env.arrays.bd.width(BD_SF_STATE) / 4;
      key = $sformatf("state %0d %0d", set, way / 4);
      if (mix_flipped.exists(key)) return;
      env.arrays.sf_state_flip(set, way, env.rng.range(0, fw - 1));
    end
    2: begin
      key = $sformatf("llt %0d %0d", set, way / 8);
      if (mix_flipped.exists(key)) return;
      env.arrays.llt_flip(set, way, env.rng.range(0, LLT_FIELD_W - 1));
    end
    default: begin
      int beat = env.rng.range(0, 1);
      int chunk = env.rng.range(0, 3);
      key = $sformatf("lld %0d %0d %0d %0d", set, way, beat, chunk);
      if (mix_flipped.exists(key)) return;
      env.arrays.lld_flip(set, way, beat, chunk, env.rng.range(0, VH_CHUNK_CW - 1));
    end
  endcase
  mix_flipped[key] = 1;
  mix_flips[kind]++;
endfunction

task t_mix(string name);
  int sets = (name == "mix_excl_bi") ? 4 : 16;
  int len = 20000;
  int n;
  void'($value$plusargs("sets=%d", sets));
  void'($value$plusargs("cycles=%d", len));

  case (name)
    // I/O writes and atomics on lines that cores hold, beside their evictions
    "mix_cached_atomics": begin
      mix_setup(sets, 1);
      env.gen.cached_pct = 70;
      env.gen.w_core = '{30, 25, 20, 12, 10, 3};
      env.gen.w_io = '{30, 30, 40};
      env.chk.llc_holder = 1;
      env.gen.enable = 1;
      env.cycles(len);
    end

    // Exclusive pairs and home writes on a few SF sets, so that back-invalidations run
    // beside them all the time
    "mix_excl_bi": begin
      mix_setup(sets, 1);
      env.gen.excl_load_pct = 40;
      env.gen.excl_store_pct = 60;
      env.gen.cached_pct = 50;
      env.gen.w_core = '{25, 30, 30, 8, 5, 2};
      env.chk.llc_holder = 1;
      env.gen.enable = 1;
      env.cycles(len);
      read_count(VH_EV_BI_TIMEOUT, n);
      $display("mix: %0d back-invalidation timeouts", n);
    end

    // Memory answers SLVERR for every fourth code line while the scrubber walks the sets
    "mix_read_errors": begin
      mix_setup(sets, 1);
      for (int k = 0; k < env.gen.code.size(); k += 4) env.mem.rerr[env.gen.code[k]] = 1;
      env.gen.cached_pct = 30;
      env.apb_write(VH_REG_SCRUB_CTRL, {16'(env.rng.range(0, 63)), 15'd0, 1'b1});
      env.gen.enable = 1;
      env.cycles(len);
      expect_count_min(VH_EV_AXI_RERR, 1, "read errors beside traffic");
    end

    // Single-bit errors put into the arrays under traffic, with the scrubber running
    "mix_ecc_flips": begin
      mix_setup(sets, 1);
      env.gen.cached_pct = 30;
      env.apb_write(VH_REG_SCRUB_CTRL, {16'(env.rng.range(0, 255)), 15'd0, 1'b1});
      env.gen.enable = 1;
      for (int k = 0; k < len / 50; k++) begin
        env.cycles(50);
        mix_flip(sets);
      end
      $display("mix: single-bit errors put in: SF tag %0d, SF state %0d, LLC tag %0d, LLC data %0d",
               mix_flips[0], mix_flips[1], mix_flips[2], mix_flips[3]);
      env.drain();
      mix_expect_none(VH_EV_SF_UE_STATE, "single-bit errors");
      mix_expect_none(VH_EV_SF_UE_TAG, "single-bit errors");
      mix_expect_none(VH_EV_LLT_UE, "single-bit errors");
      mix_expect_none(VH_EV_LLD_UE, "single-bit errors");
      mix_expect_none(VH_EV_UNCONTAINED, "single-bit errors");
    end

    // Random QOS_SHARE, GRANT_RECLAIM, QOS_AGING and PF_THRESH, written again twice while
    // the traffic runs. Without backpressure a credited resend reaches the slice within a
    // few hundred cycles, so with GRANT_RECLAIM at 0x400 or more no grant may be reclaimed.
    // Below that, every reclaim must be matched by one late credited resend at drain.
    "mix_qos_regs": begin
      mix_setup(sets, 0);
      env.gen.rate_pct = '{default: 12};
      mix_write_qos();
      env.gen.enable = 1;
      for (int k = 0; k < 3; k++) begin
        env.cycles(len / 3);
        if (k < 2) mix_write_qos();
      end
      env.drain();
      if (env.reclaim_min >= 32'h400) begin
        mix_expect_none(VH_EV_GRANT_RECLAIM, "QoS registers");
        mix_expect_none(VH_EV_LATE_GRANT, "QoS registers");
      end
    end

    // A tracker timeout of 449 to 512 cycles and a back-invalidation timeout of 5 to 6
    // ticks. Every agent answers well within that without backpressure, so nothing may
    // time out however long a request waits in its line's chain.
    "mix_short_timeouts": begin
      mix_setup(sets, 0);
      env.gen.cached_pct = 40;
      env.apb_write(VH_REG_TRK_TIMEOUT, {12'd0, 4'd8, 16'd64});
      env.apb_write(VH_REG_BI_TIMEOUT, 32'd6);
      env.gen.enable = 1;
      env.cycles(len);
      env.drain();
      mix_expect_none(VH_EV_TRK_TIMEOUT, "short timeouts");
      mix_expect_none(VH_EV_BI_TIMEOUT, "short timeouts");
    end

    // Memory that rarely takes a handshake, leaves gaps before responses and answers over
    // a wide spread of latencies, so responses come back far out of order, while the mesh
    // gives one outbound credit per channel and returns it late
    "mix_axi_extreme": begin
      env.mesh.limit = '{1, 1, 1};
      env.mesh.crd_after_init = 1;
      env.mesh.ret_delay_max = 12;
      mix_setup(sets, 0);
      env.mesh.hold_pct = 2;
      env.mem.ready_pct = 8;
      env.mem.gap_pct = 60;
      env.mem.rd_lat_min = 1;
      env.mem.rd_lat_max = 900;
      env.mem.wr_lat_min = 1;
      env.mem.wr_lat_max = 900;
      env.gen.cached_pct = 40;
      env.gen.rate_pct = '{default: 4};
      env.chk.llc_holder = 1;
      env.gen.enable = 1;
      env.cycles(len);
      env.drain(200000);
      mix_expect_none(VH_EV_TRK_TIMEOUT, "slow memory well inside the timeout");
      mix_expect_none(VH_EV_BI_TIMEOUT, "slow memory well inside the timeout");
      mix_expect_none(VH_EV_AXI_LATE, "slow memory well inside the timeout");
      $display("mix: AXI peak %0d reads and %0d writes outstanding", env.mem.rd_out_peak,
               env.mem.wr_out_peak);
    end

    default: env.fail({"no mixed random test named ", name});
  endcase
  env.finish();
endtask
