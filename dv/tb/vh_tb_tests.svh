// Top-level tests, chosen with +test=<name>
class vh_tb_tests;
  vh_tb_env env;
  vh_tb_node nd[VH_RQ_N];

  // Requests of the load tests, kept here rather than passed by reference
  vh_tb_txn load[$];

  function new(vh_tb_env env);
    this.env = env;
    foreach (nd[n]) nd[n] = env.nodes[n];
  endfunction

  function void expect_that(bit cond, string msg);
    if (!cond) env.fail(msg);
  endfunction

  function void expect_grant(vh_tb_txn t, bit [2:0] st, string what);
    if (t.resp != st)
      env.fail($sformatf("%s: granted %s, expected %s", what, st_name(t.resp), st_name(st)));
  endfunction

  function void expect_src(vh_tb_txn t, int src, string what);
    if (t.data_src != src)
      env.fail($sformatf("%s: data came from node %0d, expected %0d", what, t.data_src, src));
  endfunction

  function int rd_count(line_t line);
    return env.mem.rd_count.exists(line) ? env.mem.rd_count[line] : 0;
  endfunction

  function int wr_count(line_t line);
    return env.mem.wr_count.exists(line) ? env.mem.wr_count[line] : 0;
  endfunction

  task start();
    env.reset_slice(8);
    env.wait_init();
  endtask

  task settle();
    while (!env.models_idle()) @(posedge env.vif.clk);
    env.cycles(20);
  endtask

  task run_op(vh_tb_txn t);
    env.wait_done(t);
  endtask

  // Common setups
  task own_dirty(int n, line_t line);
    vh_tb_txn t = nd[n].read_unique(line);
    env.wait_done(t);
    nd[n].write_local(line);
  endtask

  task own_clean(int n, line_t line);
    vh_tb_txn t = nd[n].read_shared(line);
    env.wait_done(t);
    expect_grant(t, VH_ST_UC, "ReadShared of an unshared line");
  endtask

  task writeback(int n, line_t line, int kind);
    vh_tb_txn t = nd[n].evict_line(line, kind);
    env.wait_done(t);
  endtask

  task read_expect(int n, line_t line, bit [2:0] st, int src, string what);
    vh_tb_txn t = nd[n].read_shared(line);
    env.wait_done(t);
    if (st != 3'd7) expect_grant(t, st, what);
    if (src >= 0) expect_src(t, src, what);
  endtask

  task run(string name);
    // Named variants of the random test share one body
    if (name.len() > 6 && name.substr(0, 6) == "random_") name = "random";
    case (name)
      "rs_miss": t_rs_miss();
      "rs_llc_hit": t_rs_llc_hit();
      "rs_owner": t_rs_owner();
      "rs_sharer_fwd": t_rs_sharer_fwd();
      "ru_31_sharers": t_ru_31_sharers();
      "upgrade": t_upgrade();
      "upgrade_race": t_upgrade_race();
      "wb_llc": t_wb_llc();
      "prefetch": t_prefetch();
      "wb_cross_snoop": t_wb_cross_snoop();
      "bi_victim_req": t_bi_victim_req();
      "fill_full_set": t_fill_full_set();
      "wb_dirty_clean": t_wb_dirty_clean();
      "bank_mix": t_bank_mix();
      "retry40": t_retry40();
      "random": t_random();
      "reset_mid": t_reset_mid();
      "io_write_shared": t_io_write_shared();
      "atomic_modified": t_atomic_modified();
      "poison_wb": t_poison_wb();
      "lat_llc_hit": t_lat_llc_hit(0);
      "bw_llc_hit": t_bw_llc_hit(0);
      "lat_llc_hit_scrub": t_lat_llc_hit(1);
      "bw_llc_hit_scrub": t_bw_llc_hit(1);
      "atomic_contention_1": t_atomic_contention(1);
      "atomic_contention_2": t_atomic_contention(2);
      "atomic_contention_4": t_atomic_contention(4);
      "malformed_mix": t_malformed_mix(1);
      "malformed_mix_qos0": t_malformed_mix(0);
      "axi_rerr": t_axi_rerr();
      "axi_berr_victim": t_axi_berr();
      "mem_timeout_reuse": t_mem_timeout_reuse();
      "missing_write_data": t_missing_write_data();
      "excl_pair": t_excl_pair();
      "io_partial_write_miss_poison": t_io_partial_write_miss_poison();
      "registers": t_registers();
      "atomic_then_mixed": t_atomic_then_mixed();
      "retry_qos0_4": t_retry_qos0_4();
      "retry_mixed_extreme": t_retry_mixed_extreme();
      "missing_snoop_data_bi": t_missing_snoop_data_bi();
      "missing_snoop_data_fwd": t_missing_snoop_data_fwd();
      "fwd_data_lost": fwd_data_lost(VH_REQ_RD_SHARED, 2'b00, 0);
      "fwd_data_lost_half": fwd_data_lost(VH_REQ_RD_SHARED, 2'b01, 0);
      "fwd_data_lost_sharer": fwd_data_lost(VH_REQ_RD_SHARED, 2'b00, 1);
      "fwd_data_lost_half_sharer": fwd_data_lost(VH_REQ_RD_SHARED, 2'b01, 1);
      "excl_data_lost": fwd_data_lost(VH_REQ_EXCL_LOAD, 2'b00, 0);
      "excl_data_lost_half": fwd_data_lost(VH_REQ_EXCL_LOAD, 2'b01, 0);
      "excl_data_lost_sharer": fwd_data_lost(VH_REQ_EXCL_LOAD, 2'b00, 1);
      "excl_data_lost_half_sharer": fwd_data_lost(VH_REQ_EXCL_LOAD, 2'b01, 1);
      "prefetch_data_lost": fwd_data_lost(VH_REQ_PREFETCH, 2'b00, 0);
      "prefetch_data_lost_half": fwd_data_lost(VH_REQ_PREFETCH, 2'b01, 0);
      "prefetch_data_lost_sharer": fwd_data_lost(VH_REQ_PREFETCH, 2'b00, 1);
      "prefetch_data_lost_half_sharer": fwd_data_lost(VH_REQ_PREFETCH, 2'b01, 1);
      "atomic_data_lost": fwd_data_lost(VH_REQ_ATOM_ADD, 2'b00, 0);
      "atomic_data_lost_half": fwd_data_lost(VH_REQ_ATOM_ADD, 2'b01, 0);
      "atomic_data_lost_sharer": fwd_data_lost(VH_REQ_ATOM_ADD, 2'b00, 1);
      "atomic_data_lost_half_sharer": fwd_data_lost(VH_REQ_ATOM_ADD, 2'b01, 1);
      "wbpend_fwd_data_lost": t_wbpend_fwd_data_lost();
      "missing_atomic_operand": t_missing_atomic_operand();
      "extra_beats": t_extra_beats();
      "axi_berr_held_read": t_axi_berr_held_read();
      "bi_lost_response": t_bi_lost_response();
      "rsp_unknown_opcode": t_rsp_unknown_opcode();
      "no_credit_snp_rsp_dat": t_no_credit_snp_rsp_dat();
      "victim_then_io_write": t_victim_then_io_write();
      "grant_reclaim_no_credit": t_grant_reclaim_no_credit();
      "sf_tag_double_error": t_sf_tag_double_error();
      "wb_cross_back_invalidation": t_wb_cross_back_invalidation();
      "poison_bit_upset": t_poison_bit_upset();
      "atomic_distinct": t_atomic_distinct();
      "scrub_errors": t_scrub_errors();
      "scrub_demand_race": t_scrub_demand_race();
      "fill_closed_by_timeout": t_fill_closed_by_timeout();
      "bi_timeout_multi": t_bi_timeout_multi();
      "compack_wrong_node": t_compack_wrong_node();
      "sf_state_errors": t_sf_state_errors();
      "repl_buffer_ecc": t_repl_buffer_ecc();
      "write_queue_ecc": t_write_queue_ecc();
      "write_queue_ecc_held": t_write_queue_ecc_held();
      "line_buffer_ue": t_line_buffer_ue();
      "snpresp_bad_state": t_snpresp_bad_state();
      "wb_unlisted": t_wb_unlisted();
      "axi_write_limit": t_axi_write_limit();
      "bi_timeout_dirty_home": t_bi_timeout_dirty_home();
      "snoop_timeout_owner": t_snoop_timeout_owner();
      "snoop_timeout_sharer": t_snoop_timeout_sharer();
      "axi_berr_restore_replay": t_axi_berr_restore_replay();
      "bi_dropped_resp_data": t_bi_dropped_resp_data();
      "bi_timeout_dirty_owner": t_bi_timeout_dirty_owner();
      "qos_aging_zero": t_qos_aging_zero();
      "lld_dirty_ue_read": t_lld_dirty_ue_read();
      "lld_clean_ue_once": t_lld_clean_ue_once();
      "lld_ue_scrub_demand": t_lld_ue_scrub_demand();
      "axi_late_detached": t_axi_late_detached();
      "axi_late_rresp": t_axi_late_rresp();
      "bi_storm_min_timeout": t_bi_storm_min_timeout();
      "bi_storm_silent_sharers": t_bi_storm_silent_sharers();
      "bi_storm_reset_timeout": t_bi_storm_reset_timeout();
      "dat_wrong_node": t_dat_wrong_node();
      "bi_data_uncounted_resp": t_bi_data_uncounted_resp();
      "bi_reinstall_dirty_high": t_bi_reinstall_dirty_high();
      "sd_beside_clean_llc": t_sd_beside_clean_llc();
      "snp_data_timeout_clean": t_snp_data_timeout_clean();
      "snp_data_timeout_owner": t_snp_data_timeout_owner();
      "berr_restore_replay_uc": t_berr_restore_replay_uc();
      "qos_aging_zero_load": t_qos_aging_zero_load();
      "llc_dirty_ue_demand": t_llc_dirty_ue_demand();
      "llc_clean_ue_once": t_llc_clean_ue_once();
      "stray_wrong_node_wb": t_stray_wrong_node_wb();
      "stray_wrong_node_io": t_stray_wrong_node_io();
      "stray_wrong_node_amo": t_stray_wrong_node_amo();
      "stray_wrong_node_snp": t_stray_wrong_node_snp();
      "berr_newer_writeback": t_berr_newer_writeback();
      "berr_newer_upgrade": t_berr_newer_upgrade();
      "berr_upgrade_owner_dirty": t_berr_upgrade_owner_dirty();
      "berr_newer_io_write": t_berr_newer_io_write();
      "berr_restore_fwd_miss": t_berr_restore_fwd_miss();
      "clean_shared_owner_timeout": t_clean_shared_owner_timeout();
      "bi_half_data_uncounted_resp": t_bi_half_data_uncounted_resp();
      "berr_uc_silent_drop": t_berr_uc_silent_drop();
      "berr_two_restores": t_berr_two_restores();
      "berr_clean_shared_drop": t_berr_clean_shared_drop();
      "bi_late_answer_reuse": t_bi_late_answer_reuse();
      "berr_restore_bi_owner": t_berr_restore_bi_owner();
      "mix_cached_atomics", "mix_excl_bi", "mix_read_errors", "mix_ecc_flips", "mix_qos_regs",
          "mix_short_timeouts", "mix_axi_extreme":
      t_mix(name);
      "bi_late_resp_reuse": t_bi_late_resp_reuse();
      "berr_bi_buffer": t_berr_bi_buffer();
      "berr_bi_buffer_lost": t_berr_bi_buffer_lost();
      "sf_tag_copy_error": t_sf_tag_copy_error();
      "grant_reclaim_egress_held": t_grant_reclaim_egress_held();
      "grant_egress_late_resend": t_grant_egress_late_resend();
      "berr_clean_shared_write": t_berr_clean_shared_write();
      "clean_shared_silent_recall": t_clean_shared_silent_recall();
      "berr_clean_shared_llc": t_berr_clean_shared_llc();
      "cmp_timeout_dirty_stream": t_cmp_timeout_dirty_stream();
      "lat_llc_hit_ecc": t_lat_llc_hit_ecc();
      "bi_victim_while_excl": t_bi_victim_while_excl();
      "excl_monitor_clears": t_excl_monitor_clears();
      "excl_store_unlisted": t_excl_store_unlisted();
      "wb_cross_upgrade": t_wb_cross_upgrade();
      "io_write_vs_upgrade": t_io_write_vs_upgrade();
      "clean_shared_recall_evicted": t_clean_shared_recall_evicted();
      "clean_shared_late_berr": t_clean_shared_late_berr();
      "clean_shared_recall_uc": t_clean_shared_recall_uc();
      "berr_clean_shared_owner": t_berr_clean_shared_owner();
      "berr_held_read_kinds": t_berr_held_read_kinds();
      "berr_lines_random": t_berr_lines_random();
      "atomic_poison_chunks": t_atomic_poison_chunks();
      "perf_counters": t_perf_counters();
      "ras_same_cycle": t_ras_same_cycle();
      "ras_controls": t_ras_controls();
      "io_write_order": t_io_write_order();
      "reset_regs_mid": t_reset_regs_mid();
      "io_write_poison": t_io_write_poison();
      "atomic_own_line": t_atomic_own_line();
      "snp_late_reuse": t_snp_late_reuse();
      "snp_late_multi": t_snp_late_multi();
      "snp_dup_forged": t_snp_dup_forged();
      "snp_data_after_reuse": t_snp_data_after_reuse();
      "snp_late_bi_set": t_snp_late_bi_set();
      "snp_late_random": t_snp_late_random();
      "snp_late_live": t_snp_late_live();
      "link_reset_credit": t_link_reset_credit();
      "timeout_regs_open_wait": t_timeout_regs_open_wait();
      "timeout_regs_traffic": t_timeout_regs_traffic();
      "clean_shared_owner_half_data": t_clean_shared_owner_half_data();
      "clean_shared_recall_kept": t_clean_shared_recall_kept();
      "clean_shared_recall_writeback": t_clean_shared_recall_writeback();
      "dbuf_writer_mix": t_dbuf_writer_mix();
      "lat_llc_hit_behind_writeback": t_lat_llc_hit_behind_writeback();
      "reset_credit": t_reset_credit();
      "reset_flit_no_credit": t_reset_flit_no_credit();
      "clean_shared_half_data": t_clean_shared_half_data();
      "lat_llc_hit_wb_pending": t_lat_llc_hit_wb_pending();
      "dbuf_shared_mix": t_dbuf_shared_mix();
      "bi_snoop_credit_wait": t_bi_snoop_credit_wait();
      "grant_order_classes": t_grant_order_classes();
      "fence_silent_storm": t_fence_silent_storm();
      "fence_dirty_owner_inflight": t_fence_dirty_owner_inflight();
      "fence_timeouts_64": t_fence_timeouts_64();
      "ucl_upgrade_retried": t_ucl_upgrade_retried();
      "ucl_upgrade_chained": t_ucl_upgrade_chained();
      "ucl_owner_upgrade": t_ucl_owner_upgrade();
      "fence_limit_floor": t_fence_limit_floor();
      "fence_limit_lowered": t_fence_limit_lowered();
      "fence_late_data_reuse": t_fence_late_data_reuse();
      "fence_late_data_fenced": t_fence_late_data_fenced();
      "fence_request_chained": t_fence_request_chained();
      "fence_request_mid_pass": t_fence_request_mid_pass();
      "credit_wait_read": t_credit_wait_read();
      "credit_wait_comp": t_credit_wait_comp();
      "credit_wait_dbid": t_credit_wait_dbid();
      "p0_wait_traffic": t_p0_wait_traffic();
      "p0_wait_one_set": t_p0_wait_one_set();
      "answer_race_wrdata": t_answer_race_wrdata();
      "answer_race_clean_shared": t_answer_race_clean_shared();
      "answer_race_read": t_answer_race_read();
      "answer_race_bi": t_answer_race_bi();
      "bi_timer_records": t_bi_timer_records();
      "bi_timer_lowered": t_bi_timer_lowered();
      "clean_shared_llc_b_timeout": t_clean_shared_llc_b_timeout();
      "berr_buffer_write_data": t_berr_buffer_write_data();
      "atomic_contention_classes": t_atomic_contention_classes();
      "bi_late_owner": t_bi_late_owner();
      "clean_shared_late_owner": t_clean_shared_late_owner();
      "fence_bi_owner_lost": t_fence_bi_owner_lost();
      "fence_fwd_owner_lost": t_fence_fwd_owner_lost();
      "fence_write_owner_lost": t_fence_write_owner_lost();
      "fence_error_htid": t_fence_error_htid();
      "owner_debt_clean_answer": t_owner_debt_clean_answer();
      "owner_debt_random": t_owner_debt_random();
      "snoop_abort_credit": t_snoop_abort_credit();
      "bi_late_reader_waits": t_bi_late_reader_waits();
      "bi_late_clean_answer": t_bi_late_clean_answer();
      "bi_data_run_wbpend": t_bi_data_run_wbpend();
      "bi_silent_owner_fill": t_bi_silent_owner_fill();
      "bi_clean_owner_late_sharer": t_bi_clean_owner_late_sharer();
      "answer_race_snoop": t_answer_race_snoop();
      "snoop_credit_hold": t_snoop_credit_hold();
      "snoop_credit_hold_abort": t_snoop_credit_hold_abort();
      "clean_shared_timeout_berr": t_clean_shared_timeout_berr();
      "clean_shared_fenced_berr": t_clean_shared_fenced_berr();
      "late_pay_write": t_late_pay_write();
      "late_pay_atomic": t_late_pay_atomic();
      "late_pay_snp_data": t_late_pay_snp_data();
      "late_pay_snp_resp": t_late_pay_snp_resp();
      "late_pay_owner_resp": t_late_pay_owner_resp();
      "late_pay_bi": t_late_pay_bi();
      "late_pay_bi_run": t_late_pay_bi_run();
      "late_pay_bi_data": t_late_pay_bi_data();
      "bi_wbpend_data_run": t_bi_wbpend_data_run();
      "bi_race_sharer_run": t_bi_race_sharer_run();
      "bi_race_owner_end": t_bi_race_end(BIRACE_ALONE, name);
      "bi_race_owner_end_sharer": t_bi_race_end(BIRACE_SHARER, name);
      "bi_race_wbpend_end": t_bi_race_end(BIRACE_WBPEND, name);
      "bi_race_spread": t_bi_race_spread();
      "atomic_mix_class3": t_atomic_mix(name, MIX_ALL_HIGH, 4);
      "atomic_mix_half": t_atomic_mix(name, MIX_HALF, 4);
      "atomic_mix_one_low": t_atomic_mix(name, MIX_ONE_LOW, 4);
      "atomic_mix_mod4_1": t_atomic_mix(name, MIX_MOD4, 1);
      "atomic_mix_mod4_2": t_atomic_mix(name, MIX_MOD4, 2);
      "atomic_mix_random": t_atomic_mix(name, MIX_PER_REQUEST, 4);
      "atomic_mix_share0_aging1": t_atomic_mix(name, MIX_PER_REQUEST, 4, 32'h0, 1);
      "atomic_mix_share0_aging255": t_atomic_mix(name, MIX_PER_REQUEST, 4, 32'h0, 255);
      "atomic_mix_share127_aging1": t_atomic_mix(name, MIX_PER_REQUEST, 4, 32'h7f7f_7f7f, 1);
      "atomic_mix_share127_aging255": t_atomic_mix(name, MIX_PER_REQUEST, 4, 32'h7f7f_7f7f, 255);
      "atomic_mix_high_share_aging255": t_atomic_mix(name, MIX_PER_REQUEST, 4, 32'h7f00_0000, 255);
      "atomic_mix_two_classes": t_atomic_mix(name, MIX_PAIR, 4);
      "atomic_mix_same_class": t_atomic_mix(name, MIX_SAME, 4);
      "atomic_mix_one_high": t_atomic_mix(name, MIX_ONE_HIGH, 4);
      "bw_llc_hit_classes": t_bw_llc_hit_classes(0);
      "bw_llc_hit_classes_scrub": t_bw_llc_hit_classes(1);
      "bw_llc_hit_delays": t_bw_llc_hit_delays(0);
      "bw_llc_hit_delays_scrub": t_bw_llc_hit_delays(1);
      "io_write_mix_classes": t_io_write_mix_classes();
      "retry_load_probe": t_retry_load(name, 8, 1, 0, RL_CLASS_BY_NODE);
      "retry_after_burst_io": t_retry_load(name, 8, 1, 2, RL_CLASS_RANDOM, -1, -1, 1, 0.1);
      "amo_mix_line": t_amo_mix(name, 1);
      "amo_mix_set": t_amo_mix(name, 4);
      "qos_order_reset": t_qos_order(name, 32'h0808_0808, 1);
      "qos_order_aging4": t_qos_order(name, 32'h0808_0808, 4);
      "qos_order_uneven": t_qos_order(name, 32'h0c04_0010, 2);
      "qos_order_pool1": t_qos_order(name, 32'h0818_1010, 1);
      "qos_order_share0": t_qos_order(name, 32'h0, 3);
      "accept_pool_room": t_accept_pool_room();
      "accept_pool_short": t_accept_pool_short();
      "accept_own_share": t_accept_own_share();
      "accept_aging": t_accept_aging();
      "grant_limit": t_grant_limit();
      "arb_reclaim_same_key": t_arb_reclaim_same_key();
      "arb_reclaim_other_key": t_arb_reclaim_other_key();
      "arb_prefetch_owed": t_arb_prefetch_owed();
      "arb_grant32_short": t_arb_grant32_short();
      "arb_qos_regs_owed": t_arb_qos_regs_owed();
      "arb_accept_limits": t_arb_accept_limits();
      "io_write_qos_aging": t_io_write_qos_aging();
      "wb_timeout_unique_fwd": t_wb_timeout(WBT_UNIQUE_FWD);
      "wb_timeout_upgrade": t_wb_timeout(WBT_UPGRADE);
      "wb_timeout_atomic": t_wb_timeout(WBT_ATOMIC);
      "wb_timeout_bi": t_wb_timeout(WBT_BI);
      "wb_timeout_snp_once": t_wb_timeout(WBT_SNP_ONCE);
      "wb_timeout_clean_sharer": t_wb_timeout_clean_sharer();
      "clean_shared_berr_again": t_clean_shared_berr_again();
      "error_completion_opcodes": t_error_completion_opcodes();
      "read_no_forward": t_read_no_forward();
      "wb_cross_dropped": t_wb_cross_dropped();
      "make_invalid_holders": t_make_invalid_holders();
      "clean_shared_core": t_clean_shared_core();
      "io_strays": t_io_strays();
      "read_nosnp_owner": t_read_nosnp_owner();
      "unconfirmed_kept": t_unconfirmed_kept();
      "audit_axi_rerr_records": t_audit_axi_rerr_records();
      "audit_axi_berr_records": t_audit_axi_berr_records();
      "audit_partial_poison": t_audit_partial_poison();
      "audit_atomic_poison": t_audit_atomic_poison();
      "audit_register_fields": t_audit_register_fields();
      "audit_ingress_records": t_audit_ingress_records();
      "audit_grant_records": t_audit_grant_records();
      "audit_credit_max": t_audit_credit_max();
      "audit_rsp_fields": t_audit_rsp_fields();
      "audit_axi_stray": t_audit_axi_stray();
      "reset_out_credit_low": t_reset_out_credit_low();
      "reset_apb_first_cycle": t_reset_apb_first_cycle();
      "reset_apb_cut": t_reset_apb_cut();
      "ras_w1c_same_cycle": t_ras_w1c_same_cycle();
      "credit_max_snp": t_credit_max_snp();
      "reset_flit_channels": t_reset_flit_channels();
      "link_first_credit": t_link_first_credit();
      "dbuf_stray_order": t_dbuf_stray_order();
      "sharedfwd_no_forward": t_sharedfwd_no_forward();
      "error_comp_resp": t_error_comp_resp();
      "buf_record_fields": t_buf_record_fields();
      "uncontained_no_record": t_uncontained_no_record();
      default: env.fail($sformatf("no test called %s", name));
    endcase
  endtask

  // ReadShared that misses everywhere gets E from memory
  task t_rs_miss();
    vh_tb_txn t;
    line_t x = env.line_at(5, 1);
    start();
    t = nd[3].read_shared(x);
    env.wait_done(t);
    expect_grant(t, VH_ST_UC, "ReadShared miss");
    expect_src(t, env.home_id, "ReadShared miss");
    expect_that(rd_count(x) == 1, "ReadShared miss did not read memory once");
    t = nd[4].read_shared(env.line_at(6, 1));
    env.wait_done(t);
    expect_grant(t, VH_ST_UC, "second ReadShared miss");
    env.finish();
  endtask

  // Lines placed in the LLC by writebacks are read back as SC without memory
  task t_rs_llc_hit();
    line_t x = env.line_at(17, 2);
    line_t y = env.line_at(18, 2);
    int reads;
    start();
    own_dirty(0, x);
    writeback(0, x, WB_DIRTY);
    own_clean(2, y);
    writeback(2, y, WB_CLEAN);
    settle();
    reads = rd_count(x) + rd_count(y);
    read_expect(1, x, VH_ST_SC, env.home_id, "ReadShared LLC hit on a dirty line");
    read_expect(3, y, VH_ST_SC, env.home_id, "ReadShared LLC hit on a clean line");
    read_expect(4, x, VH_ST_SC, env.home_id, "ReadShared LLC hit with a sharer");
    expect_that(rd_count(x) + rd_count(y) == reads, "LLC hit read memory");
    env.finish();
  endtask

  // An owner forwards: M goes to SD, E goes to SC
  task t_rs_owner();
    line_t x = env.line_at(33, 3);
    line_t y = env.line_at(34, 3);
    start();
    own_dirty(0, x);
    read_expect(1, x, VH_ST_SC, 0, "ReadShared with an M owner");
    expect_that(nd[0].state(x) == VH_ST_SD, "M owner did not go to SD");
    read_expect(2, x, VH_ST_SC, 0, "ReadShared with an O owner");
    own_clean(5, y);
    read_expect(6, y, VH_ST_SC, 5, "ReadShared with an E owner");
    expect_that(nd[5].state(y) == VH_ST_SC, "E owner did not go to SC");
    env.finish();
  endtask

  // Sharers only and LLC miss: the lowest sharer forwards, or the home
  // reads memory when that sharer has dropped its copy
  task t_rs_sharer_fwd();
    line_t x = env.line_at(40, 4);
    line_t y = env.line_at(41, 4);
    int prior;
    int snoops;
    start();
    own_clean(7, x);
    read_expect(3, x, VH_ST_SC, 7, "second reader");
    read_expect(9, x, VH_ST_SC, 3, "ReadShared with sharers, LLC miss");

    own_clean(12, y);
    read_expect(10, y, VH_ST_SC, 12, "second reader");
    nd[10].silent_drop(y);
    prior  = rd_count(y);
    snoops = nd[10].snp_seen[VH_SNP_SHARED_FWD];
    read_expect(14, y, VH_ST_SC, env.home_id, "ReadShared whose forwarding sharer lost the line");
    expect_that(nd[10].snp_seen[VH_SNP_SHARED_FWD] == snoops + 1,
                "lowest sharer was not sent SnpSharedFwd");
    expect_that(rd_count(y) == prior + 1, "fallback did not read memory");
    env.finish();
  endtask

  // ReadUnique against 31 sharers
  task t_ru_31_sharers();
    line_t x = env.line_at(77, 5);
    vh_tb_txn t;
    vh_tb_txn ts[$];
    start();
    own_clean(1, x);
    for (int n = 2; n < VH_CORE_N; n++) ts.push_back(nd[n].read_shared(x));
    env.wait_all(ts);
    for (int n = 1; n < VH_CORE_N; n++)
      expect_that(nd[n].state(x) == VH_ST_SC, $sformatf("core %0d is not a sharer", n));
    t = nd[0].read_unique(x);
    env.wait_done(t);
    expect_that(is_unique(t.resp), "ReadUnique not granted unique");
    for (int n = 1; n < VH_CORE_N; n++) begin
      expect_that(nd[n].state(x) == VH_ST_I, $sformatf("core %0d kept its copy", n));
      expect_that(nd[n].snp_seen[VH_SNP_UNIQUE] == 1, $sformatf(
                  "core %0d saw %0d SnpUnique", n, nd[n].snp_seen[VH_SNP_UNIQUE]));
    end
    nd[0].write_local(x);
    read_expect(20, x, VH_ST_SC, 0, "read after ReadUnique");
    env.finish();
  endtask

  // Upgrade from S: the other sharer gets SnpMakeInvalid
  task t_upgrade();
    line_t x = env.line_at(90, 6);
    line_t y = env.line_at(91, 6);
    vh_tb_txn t;
    start();
    own_clean(0, x);
    read_expect(1, x, VH_ST_SC, 0, "sharer setup");
    t = nd[1].upgrade(x);
    env.wait_done(t);
    expect_that(t.got_comp, "Upgrade from a listed sharer got CompData");
    expect_grant(t, VH_ST_UC, "Upgrade of a clean line");
    expect_that(nd[0].state(x) == VH_ST_I, "other sharer kept its copy");
    expect_that(nd[0].snp_seen[VH_SNP_MAKE_INVALID] == 1, "no SnpMakeInvalid");
    nd[1].write_local(x);
    read_expect(2, x, VH_ST_SC, 1, "read after Upgrade");

    // Upgrade from O passes dirtiness
    own_dirty(3, y);
    read_expect(4, y, VH_ST_SC, 3, "sharer setup");
    t = nd[3].upgrade(y);
    env.wait_done(t);
    expect_grant(t, VH_ST_UD, "Upgrade from SD");
    nd[3].write_local(y);
    read_expect(5, y, VH_ST_SC, 3, "read after Upgrade from SD");
    env.finish();
  endtask

  // Two sharers upgrade together; the loser gets data as for ReadUnique
  task t_upgrade_race();
    start();
    for (int k = 0; k < 8; k++) begin
      line_t x = env.line_at(100 + k, 7);
      int a = 2 * k;
      int b = 2 * k + 1;
      vh_tb_txn ta;
      vh_tb_txn tb;
      own_clean(a, x);
      read_expect(b, x, VH_ST_SC, a, "sharer setup");
      ta = nd[a].upgrade(x);
      env.cycles(k % 3);
      tb = nd[b].upgrade(x);
      env.wait_done(ta);
      if (is_unique(nd[a].state(x))) nd[a].write_local(x);
      env.wait_done(tb);
      expect_that(ta.got_comp != tb.got_comp, $sformatf(
                  "line %h: Comp count %0d for two racing Upgrades", x, ta.got_comp + tb.got_comp));
      nd[b].write_local(x);
      read_expect(20 + k, x, VH_ST_SC, b, "read after the race");
    end
    env.finish();
  endtask

  // Writebacks fill the LLC; dirty victims go to memory and come back
  task t_wb_llc();
    line_t x = env.line_at(200, 8);
    line_t y = env.line_at(201, 8);
    line_t z = env.line_at(202, 8);
    line_t fill[$];
    int prior;
    start();
    own_dirty(0, x);
    writeback(0, x, WB_DIRTY);
    own_clean(2, y);
    writeback(2, y, WB_CLEAN);
    own_clean(4, z);
    writeback(4, z, WB_EVICT);
    settle();
    prior = rd_count(x) + rd_count(y);
    read_expect(1, x, VH_ST_SC, env.home_id, "read after WriteBackDirty");
    read_expect(3, y, VH_ST_SC, env.home_id, "read after WriteBackClean");
    expect_that(rd_count(x) + rd_count(y) == prior, "written-back lines were read from memory");
    prior = rd_count(z);
    read_expect(5, z, VH_ST_UC, env.home_id, "read after Evict");
    expect_that(rd_count(z) == prior + 1, "evicted line not read from memory");

    // Twenty dirty lines through one LLC set push dirty victims to memory
    for (int k = 0; k < 20; k++) fill.push_back(env.line_at(300, 40 + k));
    foreach (fill[k]) begin
      own_dirty(6, fill[k]);
      writeback(6, fill[k], WB_DIRTY);
    end
    settle();
    foreach (fill[k]) read_expect(7, fill[k], -1, -1, "re-read of a set's lines");
    begin
      int written = 0;
      foreach (fill[k]) if (wr_count(fill[k]) > 0) written++;
      expect_that(written >= 4, $sformatf("%0d of 20 lines in one set reached memory", written));
    end
    env.finish();
  endtask

  // Prefetch is accepted while trackers are plentiful and declined near the end
  task t_prefetch();
    vh_tb_txn t;
    vh_tb_txn fill[$];
    int declined = 0;
    start();
    t = nd[0].prefetch(env.line_at(400, 9));
    env.wait_done(t);
    expect_that(!t.declined, "prefetch declined on an idle slice");
    expect_that(t.beats == 2'b11, "prefetch got no data");

    // Take every tracker with slow memory reads, then prefetch
    env.apb_write(12'(VH_REG_QOS_SHARE), 32'h0);
    env.mem.rd_lat_min = 1500;
    env.mem.rd_lat_max = 1500;
    for (int k = 0; k < 60; k++)
      fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(410 + k, 9)));
    env.cycles(200);
    for (int n = 0; n < 8; n++) begin
      t = nd[n].prefetch(env.line_at(500 + n, 9));
      env.cycles(4);
    end
    env.cycles(100);
    for (int n = 0; n < 8; n++) declined += nd[n].decline_count;
    expect_that(declined >= 4, $sformatf(
                "only %0d of 8 prefetches declined with 60 trackers busy", declined));
    env.mem.rd_lat_min = 8;
    env.mem.rd_lat_max = 40;
    env.wait_all(fill);
    env.finish();
  endtask

  // A writeback whose line is snooped prior the writeback is accepted
  task t_wb_cross_snoop();
    vh_tb_txn tr;
    vh_tb_txn tw;
    start();
    for (int k = 0; k < 6; k++) begin
      line_t x = env.line_at(600 + k, 10);
      line_t y = env.line_at(610 + k, 10);
      line_t z = env.line_at(620 + k, 10);

      // Dirty writeback against SnpSharedFwd
      own_dirty(0, x);
      tr = nd[1].read_shared(x);
      env.cycles(k / 2);
      tw = nd[0].evict_line(x, WB_DIRTY);
      env.wait_done(tr);
      env.wait_done(tw);
      settle();
      read_expect(2, x, VH_ST_SC, -1, "read after a crossing dirty writeback");

      // Evict against SnpSharedFwd: the home supplies the data
      own_clean(3, y);
      tr = nd[4].read_shared(y);
      env.cycles(k / 2);
      tw = nd[3].evict_line(y, WB_EVICT);
      env.wait_done(tr);
      env.wait_done(tw);
      expect_that(tr.resp == VH_ST_SC || tr.resp == VH_ST_UC, "read crossing an Evict");

      // Clean writeback against SnpUniqueFwd
      own_clean(5, z);
      tr = nd[6].read_unique(z);
      env.cycles(k / 2);
      tw = nd[5].evict_line(z, WB_CLEAN);
      env.wait_done(tr);
      env.wait_done(tw);
      nd[6].write_local(z);
      settle();
      read_expect(7, z, VH_ST_SC, 6, "read after a crossing clean writeback");
    end
    env.finish();
  endtask

  // An SF eviction whose back-invalidation meets requests from the victim core
  task t_bi_victim_req();
    start();
    for (int k = 0; k < 6; k++) begin
      int set = 700 + k;
      line_t held[$];
      vh_tb_txn t;
      vh_tb_txn ts[$];
      for (int w = 0; w < VH_WAY_N; w++) held.push_back(env.line_at(set, 20 + w));
      foreach (held[w]) begin
        if (w % 2 == 0) own_dirty(0, held[w]);
        else own_clean(0, held[w]);
      end
      settle();

      // A miss in the full set takes a victim while core 0 works on every line
      t = nd[1].read_shared(env.line_at(set, 60));
      env.cycles(k * 3);
      foreach (held[w]) begin
        if (nd[0].state(held[w]) == VH_ST_UD) ts.push_back(nd[0].evict_line(held[w], WB_DIRTY));
        else if (nd[0].state(held[w]) == VH_ST_UC) begin
          nd[0].silent_drop(held[w]);
          ts.push_back(nd[0].read_shared(held[w]));
        end
      end
      env.wait_done(t);
      env.wait_all(ts);
      settle();
      foreach (held[w]) begin
        t = nd[2].read_shared(held[w]);
        env.wait_done(t);
      end
    end
    env.finish();
  endtask

  // A fill still in flight keeps its SF way while misses fill the set
  task t_fill_full_set();
    vh_tb_txn first;
    vh_tb_txn ts[$];
    int set = 800;
    line_t x = env.line_at(set, 90);
    start();
    env.mem.rd_lat_min = 400;
    env.mem.rd_lat_max = 400;
    first = nd[0].read_shared(x);
    env.cycles(20);
    env.mem.rd_lat_min = 10;
    env.mem.rd_lat_max = 60;
    for (int k = 0; k < 24; k++) ts.push_back(nd[1+k%30].read_shared(env.line_at(set, 100 + k)));
    env.wait_done(first);
    expect_grant(first, VH_ST_UC, "slow fill");
    nd[0].write_local(x);
    env.wait_all(ts);
    settle();
    read_expect(31, x, VH_ST_SC, 0, "read of the slow-filled line");
    env.finish();
  endtask

  // Dirty writeback, then a clean writeback of the same line, then eviction
  task t_wb_dirty_clean();
    line_t x = env.line_at(900, 11);
    start();
    own_dirty(0, x);
    read_expect(1, x, VH_ST_SC, 0, "sharer setup");
    writeback(0, x, WB_DIRTY);
    writeback(1, x, WB_CLEAN);
    settle();
    // Enough dirty lines through the set to age the hit line out under RRIP
    for (int k = 0; k < 64; k++) begin
      line_t f = env.line_at(900, 12 + k);
      own_dirty(2, f);
      writeback(2, f, WB_DIRTY);
    end
    settle();
    read_expect(3, x, -1, -1, "re-read after eviction");
    expect_that(wr_count(x) >= 1, "line never left the LLC, so the case was not reached");
    env.finish();
  endtask

  // Random traffic on few sets mixes LLC hits, writebacks, victims and atomics
  task t_bank_mix();
    start();
    env.gen.build(4, 64, 16, 8, 8);
    env.gen.w_core = '{30, 30, 15, 15, 10, 0};
    env.gen.w_io   = '{30, 30, 40};
    foreach (nd[n]) begin
      nd[n].l2_sets = 4;
      nd[n].l2_ways = 4;
      nd[n].max_out = 4;
      env.gen.rate_pct[n] = 20;
    end
    env.gen.enable = 1;
    env.cycles(6000);
    env.finish();
  endtask

  // Every requester is retried at once, then granted
  task t_retry40();
    vh_tb_txn fill[$];
    vh_tb_txn late[$];
    start();
    env.mem.rd_lat_min = 1200;
    env.mem.rd_lat_max = 1400;
    for (int k = 0; k < 64; k++) fill.push_back(nd[k%VH_CORE_N].read_shared(env.line_at(1000, k)));
    env.cycles(150);
    env.mem.rd_lat_min = 20;
    env.mem.rd_lat_max = 200;
    for (int n = 0; n < VH_RQ_N; n++) begin
      line_t l = env.line_at(1001, n);
      if (n < VH_CORE_N) late.push_back(nd[n].read_shared(l));
      else late.push_back(nd[n].read_nosnp(addr_of(l), VH_SIZE_LINE));
    end
    env.cycles(100);
    foreach (late[n])
      expect_that(late[n].retries > 0 || late[n].wait_grant, $sformatf(
                  "requester %0d was not retried with every tracker busy", n));
    env.wait_all(late);
    env.wait_all(fill);
    foreach (late[n])
      expect_that(late[n].credited, $sformatf("requester %0d finished without a grant", n));
    env.finish();
  endtask

  // Random mixed traffic with backpressure everywhere
  task t_random();
    int sets = 64;
    int len = 20000;
    void'($value$plusargs("sets=%d", sets));
    void'($value$plusargs("cycles=%d", len));
    if (!$test$plusargs("nobp")) begin
      env.mesh.limit = '{4, 6, 8};
      env.mesh.ret_delay_max = 6;
    end
    start();
    env.gen.build(sets, 256, 32, 16, 16);
    foreach (nd[n]) begin
      nd[n].l2_sets = 16;
      nd[n].l2_ways = 4;
      nd[n].max_out = 4;
      nd[n].snp_delay_max = 12;
      nd[n].qos = 2'(env.rng.range(0, 3));
      env.gen.rate_pct[n] = 8;
    end
    if (!$test$plusargs("nobp")) begin
      env.mesh.send_stall_pct = 10;
      env.mesh.send_delay_max = 3;
      env.mesh.hold_pct = 1;
      env.mem.ready_pct = 70;
      env.mem.gap_pct = 20;
    end
    env.mem.rd_lat_max = 120;
    env.mem.wr_lat_max = 120;
    env.gen.enable = 1;
    env.cycles(len);
    env.finish();
  endtask

  // Reset in the middle of traffic, then a request and an APB access at once
  task t_reset_mid();
    bit [31:0] id;
    bit err;
    vh_tb_txn t;
    int tag;
    env.strict_init = !$test$plusargs("lax_init");
    start();
    env.gen.build(64, 128, 16, 8, 8);
    foreach (nd[n]) begin
      nd[n].l2_sets = 16;
      nd[n].l2_ways = 4;
      env.gen.rate_pct[n] = 10;
    end
    env.gen.enable = 1;
    env.cycles(3000);
    env.reset_slice(16);
    tag = env.apb.push(0, 12'(VH_REG_ID), 0);
    t   = nd[5].read_shared(env.line_at(1010, 3));
    while (env.apb.done_tag < tag) @(posedge env.vif.clk);
    expect_that(env.apb.last_rdata == VH_ID_VALUE && !env.apb.last_err, $sformatf(
                "first APB read after reset returned %h", env.apb.last_rdata));
    env.wait_done(t);
    expect_grant(t, VH_ST_UC, "first request after reset");
    env.gen.enable = 1;
    env.cycles(3000);
    env.apb_read(12'(VH_REG_STATUS), id, err);
    expect_that(id[0], "STATUS.init_done low after initialization");
    env.finish();
  endtask

  // I/O write with its expected result; the read-back closes it
  task io_write(int n, line_t line, int off, bit [2:0] size);
    vh_tb_txn t;
    vh_tb_txn rb;
    ldata_t d;
    ldata_t cur;
    lpsn_t p;
    lbe_t be = '0;
    for (int i = 0; i < 16; i++) d[i*32+:32] = 32'(env.rng.next());
    for (int i = 0; i < (1 << size); i++) be[off+i] = 1;
    env.chk.home_begin(line);
    t = nd[n].write_nosnp(addr_of(line) | 48'(off), size, d, be);
    t.home_write = 1;
    cur = env.chk.current(line);
    p = env.chk.current_psn(line);
    for (int i = 0; i < 64; i++) if (be[i]) cur[i*8+:8] = d[i*8+:8];
    for (int c = 0; c < 8; c++) if (be[c*8+:8] == 8'hff) p[c] = 0;
    t.expect_data = cur;
    t.expect_psn  = p;
    env.wait_done(t);
    settle();
  endtask

  // I/O full and partial writes invalidate every cached copy
  task t_io_write_shared();
    line_t x = env.line_at(1030, 14);
    line_t y = env.line_at(1031, 14);
    start();
    own_clean(0, x);
    read_expect(1, x, VH_ST_SC, 0, "sharer setup");
    read_expect(2, x, VH_ST_SC, -1, "sharer setup");
    io_write(32, x, 0, VH_SIZE_LINE);
    for (int n = 0; n < 3; n++)
      expect_that(nd[n].state(x) == VH_ST_I, $sformatf("core %0d kept a copy over an I/O write", n
                  ));
    read_expect(3, x, -1, -1, "read after a full I/O write");

    own_dirty(4, y);
    io_write(33, y, 8, 3);
    expect_that(nd[4].state(y) == VH_ST_I, "dirty owner kept its copy over an I/O write");
    io_write(33, y, 20, 2);
    read_expect(5, y, -1, -1, "read after partial I/O writes");
    env.finish();
  endtask

  // Atomic on a line held Modified in a core
  task t_atomic_modified();
    start();
    for (int k = 0; k < 4; k++) begin
      line_t z = env.line_at(1040 + k, 15);
      vh_tb_txn t;
      own_dirty(7, z);
      env.chk.home_begin(z);
      t = nd[34+k].atomic(
          5'(VH_REQ_ATOM_ADD + k),
          addr_of(
              z
          ) | 48'(8 * k),
          k % 2 ? 3'd2 : 3'd3,
          64'h0123_4567_89ab_cdef + 64'(k),
          64'h0
      );
      t.home_write = 1;
      env.wait_done(t);
      expect_that(nd[7].state(z) == VH_ST_I, "M owner kept its copy over an atomic");
      read_expect(8, z, -1, -1, "read after the atomic");
    end
    env.finish();
  endtask

  // Poisoned memory data is forwarded to a core, written back and read again
  task t_poison_wb();
    line_t x = env.line_at(1050, 16);
    vh_tb_txn t;
    int prior;
    start();
    env.mem.rerr[x] = 1;
    void'(env.chk.get(x));
    t = nd[0].read_shared(x);
    env.wait_done(t);
    expect_that(t.psn == 8'hff, $sformatf("read error returned poison %b", t.psn));
    env.mem.rerr.delete(x);
    nd[0].write_local(x);
    read_expect(1, x, VH_ST_SC, 0, "read of a poisoned dirty line");
    writeback(0, x, WB_DIRTY);
    writeback(1, x, WB_EVICT);
    settle();

    // CleanShared pushes the dirty LLC copy to memory, MakeInvalid drops it
    t = nd[32].clean_shared(x);
    env.wait_done(t);
    expect_that(wr_count(x) >= 1, "CleanShared of a dirty LLC line wrote no memory");
    expect_that(
        env.mem.psn.exists(x) && env.mem.psn[x] == env.chk.current_psn(x), $sformatf(
        "memory holds poison %b for the line, expected %b", env.mem.psn[x], env.chk.current_psn(x)
        ));
    t = nd[32].request(VH_REQ_MAKE_INVALID, addr_of(x), VH_SIZE_LINE);
    env.wait_done(t);
    prior = rd_count(x);
    read_expect(3, x, VH_ST_UC, env.home_id, "re-read of a poisoned line from memory");
    expect_that(rd_count(x) == prior + 1, "re-read did not come from memory");
    env.finish();
  endtask

  // Figure: unloaded LLC-hit read, REQ flit in to first DAT flit out
  task t_lat_llc_hit(bit scrub);
    longint worst = 0;
    int prior;
    string tag = scrub ? "_scrub" : "";
    start();
    // Scrubbing at its fastest, interval 0
    if (scrub) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
    for (int k = 0; k < 8; k++) begin
      line_t x = env.line_at(1020 + k, 13);
      vh_tb_txn t;
      longint lat;
      own_dirty(0, x);
      writeback(0, x, WB_DIRTY);
      settle();
      env.cycles(50);
      prior = rd_count(x);
      t = nd[1+k].read_shared(x);
      env.wait_done(t);
      expect_grant(t, VH_ST_SC, "LLC-hit read");
      expect_that(rd_count(x) == prior, "LLC-hit read went to memory");
      expect_src(t, env.home_id, "LLC-hit read");
      lat = t.t_first_data - env.req_time[(1+k)*256+int'(t.txnid)];
      env.note($sformatf("LLC-hit latency %0d", lat));
      if (lat > worst) worst = lat;
    end
    $display("FIGURE llc_hit_latency%s %0d cycles target <= 14", tag, worst);
    expect_that(worst <= 14, $sformatf("LLC-hit latency %0d cycles over the target of 14", worst));
    env.finish();
  endtask

  // Figure: 32 cores reading LLC-resident lines at random. With the scrubber on, every set also
  // holds a marker line that only the scrubber reads, with a correctable error in it, and the
  // window runs until the walk has corrected them all.
  task t_bw_llc_hit(bit scrub);
    line_t pool[$];
    line_t marker[$];
    int marker_way[$];
    bit [VH_CHUNK_CW-1:0] marker_good[$];
    int left[$];
    int window = 20000;
    int sets = 1 << env.set_w;
    int lines0;
    int lines1;
    int outstanding = 1;
    int finished;
    int reads0;
    int ce0;
    int ce1;
    longint t_start;
    longint t_end;
    longint t_walked = -1;
    longint walk_bound;
    real rate;
    string tag = scrub ? "_scrub" : "";
    void'($value$plusargs("outstanding=%d", outstanding));
    start();
    if (scrub) env.apb_write(VH_REG_SCRUB_CTRL, 32'h0000_0001);
    for (int k = 0; k < sets; k++) pool.push_back(env.line_at(k, 40));
    if (scrub) for (int k = 0; k < sets; k++) marker.push_back(env.line_at(k, 41));
    foreach (nd[n]) nd[n].max_out = 4;

    // Warm-up: every line goes into the LLC through a dirty writeback, and every marker through
    // a clean one
    // The run loop is a child of this process too, so count the workers
    // instead of waiting for every fork.
    finished = 0;
    for (int c = 0; c < VH_CORE_N; c++) begin
      fork
        automatic int core = c;
        begin
          for (int k = core; k < pool.size(); k += VH_CORE_N) begin
            vh_tb_txn t = nd[core].read_unique(pool[k]);
            env.wait_done(t);
            nd[core].write_local(pool[k]);
            t = nd[core].evict_line(pool[k], WB_DIRTY);
          end
          for (int k = core; k < marker.size(); k += VH_CORE_N) begin
            vh_tb_txn t = nd[core].read_shared(marker[k]);
            env.wait_done(t);
            t = nd[core].evict_line(marker[k], WB_CLEAN);
            env.wait_done(t);
          end
          finished++;
        end
      join_none
    end
    while (finished < VH_CORE_N) @(posedge env.vif.clk);
    env.note("warm-up done");
    settle();

    // One flipped data bit per marker; a pass of its set writes it back corrected
    foreach (marker[k]) begin
      marker_way.push_back(env.arrays.llt_way(marker[k]));
      expect_that(marker_way[k] >= 0, $sformatf("backdoor: marker line %h not in the LLC", marker[k]
                  ));
      if (marker_way[k] >= 0) begin
        marker_good.push_back(env.arrays.lld_chunk(k, marker_way[k], 0, 0));
        env.arrays.lld_flip(k, marker_way[k], 0, 0, env.rng.range(0, 63));
        left.push_back(k);
      end else marker_good.push_back('0);
    end
    if (scrub) read_count(VH_EV_LLD_CE, ce0);

    // Measurement. A walk over sets with w ways to read each takes at most 74 x w + 96 cycles
    // per set, and here w is 2.
    walk_bound = longint'(sets) * (74 * 2 + 96);
    if (scrub && env.watchdog < env.now + walk_bound + 50000)
      env.watchdog = env.now + walk_bound + 50000;
    reads0 = env.mem.rd_total;
    lines0 = 0;
    foreach (nd[n]) lines0 += nd[n].lines_received;
    t_start = env.now;
    t_end   = env.now + window;
    while (env.now < t_end || (scrub && t_walked < 0 && env.now - t_start <= walk_bound)) begin
      // A core that holds nearly every line of the pool over a long window drops one of its
      // clean copies silently and reads it again
      for (int n = 0; n < VH_CORE_N; n++)
      while (nd[n].outstanding() < outstanding) begin
        line_t l;
        for (int tries = 0; tries < 16; tries++) begin
          l = pool[env.rng.range(0, pool.size()-1)];
          if (nd[n].state(l) == VH_ST_I && !nd[n].busy(l)) break;
        end
        if (nd[n].state(l) != VH_ST_I && !nd[n].busy(l)) nd[n].silent_drop(l);
        if (nd[n].state(l) == VH_ST_I && !nd[n].busy(l)) void'(nd[n].read_shared(l));
      end
      if (scrub && t_walked < 0 && env.now % 256 == 0) begin
        int still[$];
        foreach (left[i])
        if (env.arrays.lld_chunk(left[i], marker_way[left[i]], 0, 0) != marker_good[left[i]])
          still.push_back(left[i]);
        left = still;
        if (left.size() == 0) t_walked = env.now - t_start;
      end
      @(posedge env.vif.clk);
    end
    lines1 = 0;
    foreach (nd[n]) lines1 += nd[n].lines_received;
    rate = real'(lines1 - lines0) / real'(env.now - t_start);
    expect_that(env.mem.rd_total == reads0, $sformatf(
                "%0d memory reads during the LLC-hit window", env.mem.rd_total - reads0));
    $display("FIGURE llc_hit_throughput%s %0.3f lines/cycle target >= 0.45", tag, rate);
    expect_that(rate >= 0.45, $sformatf("LLC-hit throughput %0.3f lines per cycle under 0.45", rate
                ));
    if (scrub) begin
      $display("FIGURE scrub_walk_loaded %0d cycles bound <= %0d", t_walked, walk_bound);
      expect_that(t_walked >= 0, $sformatf(
                  "scrub walk under load left %0d of %0d marker errors after %0d cycles",
                  left.size(),
                  sets,
                  walk_bound
                  ));
      read_count(VH_EV_LLD_CE, ce1);
      expect_that(ce1 - ce0 == sets, $sformatf(
                  "ERR_CNT[LLD_CE] rose by %0d during the walk, expected %0d", ce1 - ce0, sets));
    end
    env.finish();
  endtask

  `include "vh_tb_tests_ras.svh"
  `include "vh_tb_tests_load.svh"
  `include "vh_tb_tests_flow.svh"
  `include "vh_tb_tests_fault.svh"
  `include "vh_tb_tests_race.svh"
  `include "vh_tb_tests_bi.svh"
  `include "vh_tb_tests_trk.svh"
  `include "vh_tb_tests_sf.svh"
  `include "vh_tb_tests_lld.svh"
  `include "vh_tb_tests_dbuf.svh"
  `include "vh_tb_tests_wrong_node.svh"
  `include "vh_tb_tests_restore.svh"
  `include "vh_tb_tests_drop.svh"
  `include "vh_tb_tests_excl.svh"
  `include "vh_tb_tests_mix.svh"
  `include "vh_tb_tests_late.svh"
  `include "vh_tb_tests_reclaim.svh"
  `include "vh_tb_tests_upgrade.svh"
  `include "vh_tb_tests_recall.svh"
  `include "vh_tb_tests_berr.svh"
  `include "vh_tb_tests_amo.svh"
  `include "vh_tb_tests_regs.svh"
  `include "vh_tb_tests_snplate.svh"
  `include "vh_tb_tests_link_reset.svh"
  `include "vh_tb_tests_timeout_regs.svh"
  `include "vh_tb_tests_clean_shared_owner.svh"
  `include "vh_tb_tests_dbuf_ports.svh"
  `include "vh_tb_tests_reset_credit.svh"
  `include "vh_tb_tests_clean_shared.svh"
  `include "vh_tb_tests_latency.svh"
  `include "vh_tb_tests_dbuf_mix.svh"
  `include "vh_tb_tests_grant.svh"
  `include "vh_tb_tests_fence.svh"
  `include "vh_tb_tests_fence_requests.svh"
  `include "vh_tb_tests_credit_wait.svh"
  `include "vh_tb_tests_p0_wait.svh"
  `include "vh_tb_tests_answer_race.svh"
  `include "vh_tb_tests_bi_timer.svh"
  `include "vh_tb_tests_clean_shared_wait.svh"
  `include "vh_tb_tests_berr_write_data.svh"
  `include "vh_tb_tests_amo_classes.svh"
  `include "vh_tb_tests_late_owner.svh"
  `include "vh_tb_tests_fence_loss.svh"
  `include "vh_tb_tests_owner_debt.svh"
  `include "vh_tb_tests_snoop_abort.svh"
  `include "vh_tb_tests_bi_late.svh"
  `include "vh_tb_tests_bi_wbpend.svh"
  `include "vh_tb_tests_timeout_race.svh"
  `include "vh_tb_tests_atomic_mix.svh"
  `include "vh_tb_tests_bw_classes.svh"
  `include "vh_tb_tests_bw_delays.svh"
  `include "vh_tb_tests_retry_load.svh"
  `include "vh_tb_tests_late_pay.svh"
  `include "vh_tb_tests_amo_mix.svh"
  `include "vh_tb_tests_birace.svh"
  `include "vh_tb_tests_qos.svh"
  `include "vh_tb_tests_room.svh"
  `include "vh_tb_tests_wb_timeout.svh"
  `include "vh_tb_tests_audit_a.svh"
  `include "vh_tb_tests_audit_b.svh"
  `include "vh_tb_tests_port_rules.svh"
  `include "vh_tb_tests_comp_records.svh"
  `include "vh_tb_tests_arb_corner.svh"
endclass
