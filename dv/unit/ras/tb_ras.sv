// Error counters, log and performance counters cleared in the cycle of an event, and PERF wrapping
module tb_ras;

  `include "vh_regmap.vh"

  localparam SRC_N = 10;
  localparam CLASS_N = 32;

  // Rounds of write_round: the write's first access cycle is step ACCESS_STEP
  localparam ROUND_STEPS = 16;
  localparam ACCESS_STEP = 8;
  localparam OFFSET_MAX = 6;

  // 64 busy trackers for 2^26 + 6 cycles take PERF[10] just past 2^32
  localparam longint HOLD_CYCLES = 67_108_870;
  localparam [31:0] BUSY_PER_CYCLE = 32'd64;

  logic [6:0] strap_node_id = 7'd12;
  logic [4:0] strap_slice_idx = 5'd3;
  logic       dir_init_done = 1'b1;

  `include "tb_regs_bench.svh"

  task automatic fail(string what);
    errors++;
    $display("ERROR %s", what);
  endtask

  // One APB transfer with its single wait state
  task automatic transfer(input bit write, input [11:0] addr, input [31:0] data,
                          output [31:0] rdata);
    apb_start(write, addr, data, 4'hf);
    @(negedge clk);
    check($sformatf("PREADY of %h", addr), apb_pready, 1'b1);
    check($sformatf("PSLVERR of %h", addr), apb_pslverr, 1'b0);
    rdata = apb_prdata;
    apb_end();
  endtask

  task automatic read_reg(input [11:0] addr, output [31:0] data);
    transfer(1'b0, addr, '0, data);
  endtask

  task automatic write_reg(input [11:0] addr, input [31:0] data);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused);
  endtask

  task automatic read_check(input [11:0] addr, input [31:0] expected, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(what, data, expected);
  endtask

  function automatic [11:0] err_cnt_addr(int class_id);
    return 12'(VH_REG_ERR_CNT_BASE + 4 * class_id);
  endfunction

  function automatic [11:0] perf_addr(int index);
    return 12'(VH_REG_PERF_BASE + 4 * index);
  endfunction

  task automatic idle_events();
    for (int u = 0; u < SRC_N; u++) begin
      ev_valid[u] = 1'b0;
      ev_cnt[u]   = '0;
    end
    arb_perf_accept = 1'b0;
    arb_perf_retry = 1'b0;
    arb_perf_decline = 1'b0;
    trk_perf_llc_hit = 1'b0;
    trk_perf_llc_miss = 1'b0;
    snp_perf_sent = 1'b0;
    egr_perf_dat = 1'b0;
    mem_perf_rd = 1'b0;
    mem_perf_wr = 1'b0;
    sf_perf_evict = 1'b0;
    trk_perf_busy = '0;
  endtask

  // Pulse kinds of a round
  typedef enum {
    PULSE_COUNT,
    PULSE_LOG,
    PULSE_PERF
  } pulse_t;

  localparam [4:0] LOG_CLASS = 5'd7;

  function automatic [15:0] log_info(int round);
    return 16'h5a00 | 16'(round);
  endfunction

  // Events of one cycle: a count of class_id from every source in sources, a logged event of
  // LOG_CLASS from the ingress source, or an accepted request
  task automatic drive_pulse(pulse_t kind, bit on, bit [SRC_N-1:0] sources, int class_id,
                             int round);
    case (kind)
      PULSE_COUNT:
      for (int u = 0; u < SRC_N; u++) ev_cnt[u] = (on && sources[u]) ? 32'd1 << class_id : '0;
      PULSE_LOG: begin
        ev_valid[0] = on;
        ev_class[0] = LOG_CLASS;
        ev_addr[0]  = 48'h0000_1234_5000 + 48'(round);
        ev_node[0]  = 7'(20 + round);
        ev_info[0]  = log_info(round);
        ev_cnt[0]   = on ? 32'd1 << LOG_CLASS : '0;
      end
      default: arb_perf_accept = on;
    endcase
  endtask

  // A write whose first access cycle is step ACCESS_STEP, with a pulse in every step set in
  // steps. The round holds its own APB signals so that the steps are exact.
  task automatic write_round(input [11:0] addr, input [31:0] data,
                             input bit [ROUND_STEPS-1:0] steps, input pulse_t kind,
                             input bit [SRC_N-1:0] sources, input int class_id, input int round);
    for (int step = 0; step < ROUND_STEPS; step++) begin
      @(negedge clk);
      apb_psel = step >= ACCESS_STEP - 1 && step <= ACCESS_STEP + 1;
      apb_penable = step == ACCESS_STEP || step == ACCESS_STEP + 1;
      apb_pwrite = 1'b1;
      apb_paddr = addr;
      apb_pwdata = data;
      apb_pstrb = 4'hf;
      drive_pulse(kind, steps[step], sources, class_id, round);
      #1;
      if (step == ACCESS_STEP) check("PREADY in the first access cycle", apb_pready, 1'b0);
      if (step == ACCESS_STEP + 1) begin
        check("PREADY in the second access cycle", apb_pready, 1'b1);
        check("PSLVERR of a round", apb_pslverr, 1'b0);
      end
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    idle_events();
    repeat (8) @(negedge clk);
  endtask

  function automatic bit [ROUND_STEPS-1:0] one_step(int offset);
    return ROUND_STEPS'(1) << (ACCESS_STEP + offset);
  endfunction

  // Events counted some cycles ahead of a round
  task automatic count_events(int cycles, bit [SRC_N-1:0] sources, int class_id);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      drive_pulse(PULSE_COUNT, 1'b1, sources, class_id, 0);
    end
    @(negedge clk);
    idle_events();
    repeat (8) @(negedge clk);
  endtask

  // Clear a counter with a pulse at offsets -6 to 6 from the write's first access cycle. A pulse
  // from that cycle on must be counted after the clear, an earlier one may be counted on either
  // side, and the outcome must not go back to cleared at a later offset. A pulse in every step
  // must then give the sum of the single pulses, so the clear neither drops nor repeats one.
  task automatic clear_sweep(string name, input [11:0] addr, input pulse_t kind,
                             input int class_id);
    logic [31:0] value;
    string outcome = "";
    int kept = 0;
    bit last_kept = 1'b0;
    for (int offset = -OFFSET_MAX; offset <= OFFSET_MAX; offset++) begin
      if (kind == PULSE_COUNT) count_events(3, 10'b1, class_id);
      else begin
        for (int i = 0; i < 3; i++) begin
          @(negedge clk);
          arb_perf_accept = 1'b1;
        end
        @(negedge clk);
        idle_events();
      end
      write_round(addr, $urandom, one_step(offset), kind, 10'b1000, class_id, 0);
      read_reg(addr, value);
      if (value > 1)
        fail($sformatf("%s: %0d after a clear with one pulse at offset %0d", name, value, offset));
      if (offset >= 0 && value != 1)
        fail($sformatf("%s: pulse at offset %0d lost at the clear", name, offset));
      if (last_kept && value == 0)
        fail($sformatf("%s: pulse at offset %0d cleared after a later one was kept", name, offset));
      last_kept = value != 0;
      kept += value != 0;
      outcome = {outcome, value != 0 ? "1" : "0"};
    end
    $display("%s: pulse kept after the clear at offsets -%0d to %0d: %s", name, OFFSET_MAX,
             OFFSET_MAX, outcome);

    // A pulse in every step of the sweep
    write_round(addr, 32'h0, {(2 * OFFSET_MAX + 1) {1'b1}} << (ACCESS_STEP - OFFSET_MAX), kind,
                10'b1000, class_id, 0);
    read_check(addr, 32'(kept), {name, ": clear inside a run of pulses"});
  endtask

  // Clear a full log with one logged event at offsets -6 to 6 from the clear's first access
  // cycle. From that cycle on the event must be the first record and the only entry, with
  // overflow clear. An earlier one may be cleared with the log, but not once a later one was kept.
  task automatic log_clear_sweep();
    logic [31:0] control;
    logic [31:0] info;
    logic [31:0] syndrome;
    logic [31:0] entry;
    string outcome = "";
    bit last_kept = 1'b0;
    for (int offset = -OFFSET_MAX; offset <= OFFSET_MAX; offset++) begin
      automatic int round = offset + OFFSET_MAX;

      // Nine events fill the log and set overflow
      for (int i = 0; i < 9; i++) begin
        @(negedge clk);
        drive_pulse(PULSE_LOG, 1'b1, '0, 0, 100 + i);
      end
      @(negedge clk);
      idle_events();
      repeat (8) @(negedge clk);
      read_check(VH_REG_RAS_LOG_CTRL, 32'h108, "RAS_LOG_CTRL before the clear");

      write_round(VH_REG_RAS_LOG_CTRL, 32'h8000_0000, one_step(offset), PULSE_LOG, '0, 0, round);
      read_reg(VH_REG_RAS_LOG_CTRL, control);
      read_reg(VH_REG_RAS_FIRST_INFO, info);
      read_reg(VH_REG_RAS_FIRST_SYN, syndrome);
      if (control == 32'h1) begin
        check($sformatf("RAS_FIRST_INFO, event at offset %0d", offset), info, {
              1'b1, 16'd0, 7'(20 + round), 3'd0, LOG_CLASS});
        check($sformatf("RAS_FIRST_SYN, event at offset %0d", offset), syndrome, {
              16'd0, log_info(round)});
        read_check(VH_REG_RAS_FIRST_ADDR_LO, 32'h1234_5000 + 32'(round), "RAS_FIRST_ADDR_LO");
        read_reg(VH_REG_RAS_LOG_BASE, entry);
        check("RAS_LOG[0] info", entry, info);
        read_reg(VH_REG_RAS_LOG_BASE + 12'hc, entry);
        check("RAS_LOG[0] syndrome", entry, syndrome);
        read_check(VH_REG_RAS_LOG_BASE + 12'h10, 32'h0, "RAS_LOG[1] past the count");
        last_kept = 1'b1;
        outcome   = {outcome, "1"};
      end else begin
        check($sformatf("RAS_LOG_CTRL after a clear, event at offset %0d", offset), control, 32'h0);
        check($sformatf("RAS_FIRST_INFO after a clear, event at offset %0d", offset), info, 32'h0);
        if (offset >= 0) fail($sformatf("log clear: event at offset %0d not kept", offset));
        if (last_kept)
          fail($sformatf("log clear: event at offset %0d cleared after a later one was kept", offset
               ));
        outcome = {outcome, "0"};
      end
    end
    $display("log clear: event kept at offsets -%0d to %0d: %s", OFFSET_MAX, OFFSET_MAX, outcome);
    write_reg(VH_REG_RAS_LOG_CTRL, 32'h8000_0000);
  endtask

  // Every source counts every class, and every performance pulse is high, for cycles cycles
  task automatic hold_all(longint cycles, bit [SRC_N-1:0] sources);
    @(negedge clk);
    for (int u = 0; u < SRC_N; u++) ev_cnt[u] = sources[u] ? '1 : '0;
    arb_perf_accept = 1'b1;
    arb_perf_retry = 1'b1;
    arb_perf_decline = 1'b1;
    trk_perf_llc_hit = 1'b1;
    trk_perf_llc_miss = 1'b1;
    snp_perf_sent = 1'b1;
    egr_perf_dat = 1'b1;
    mem_perf_rd = 1'b1;
    mem_perf_wr = 1'b1;
    sf_perf_evict = 1'b1;
    trk_perf_busy = 7'(BUSY_PER_CYCLE);
    #(cycles * 10);
    idle_events();
    repeat (8) @(negedge clk);
  endtask

  task automatic limits();
    logic [31:0] cycles_before;
    logic [31:0] cycles_after;
    longint busy;
    longint errors_per_class;
    for (int c = 0; c < CLASS_N; c++) write_reg(err_cnt_addr(c), 32'h0);
    for (int k = 0; k < VH_PERF_N; k++) write_reg(perf_addr(k), 32'h0);

    // Tracker busy cycles wrap once
    read_reg(perf_addr(VH_PERF_CYCLES), cycles_before);
    hold_all(HOLD_CYCLES, '1);
    read_reg(perf_addr(VH_PERF_CYCLES), cycles_after);
    busy = BUSY_PER_CYCLE * HOLD_CYCLES;
    read_check(perf_addr(VH_PERF_TRK_BUSY), busy[31:0], "PERF tracker busy cycles after a wrap");
    for (int k = 0; k < VH_PERF_TRK_BUSY; k++)
      read_check(perf_addr(k), 32'(HOLD_CYCLES), $sformatf("PERF[%0d] after the hold", k));
    if (cycles_after - cycles_before < 32'(HOLD_CYCLES))
      fail($sformatf("PERF cycles moved by %0d over the hold", cycles_after - cycles_before));
    errors_per_class = SRC_N * HOLD_CYCLES;
    for (int c = 0; c < CLASS_N; c++)
      read_check(err_cnt_addr(c), errors_per_class[31:0], $sformatf("ERR_CNT[%0d] after the hold", c
                 ));

    // One cycle in which class c is raised by c mod 11 sources
    @(negedge clk);
    for (int u = 0; u < SRC_N; u++) for (int c = 0; c < CLASS_N; c++) ev_cnt[u][c] = u < c % 11;
    @(negedge clk);
    idle_events();
    repeat (8) @(negedge clk);
    for (int c = 0; c < CLASS_N; c++)
      read_check(err_cnt_addr(c), errors_per_class[31:0] + 32'(c % 11), $sformatf(
                 "ERR_CNT[%0d] after %0d events in one cycle", c, c % 11));

    // A wrapped counter goes on counting
    hold_all(3, '0);
    busy += BUSY_PER_CYCLE * 3;
    read_check(perf_addr(VH_PERF_TRK_BUSY), busy[31:0], "PERF tracker busy cycles after a wrap");
  endtask

  initial begin
    idle_events();
    for (int u = 0; u < SRC_N; u++) begin
      ev_class[u] = '0;
      ev_addr[u]  = '0;
      ev_node[u]  = '0;
      ev_info[u]  = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Same-cycle rules
    clear_sweep("ERR_CNT[5]", err_cnt_addr(5), PULSE_COUNT, 5);
    clear_sweep("PERF[0]", perf_addr(VH_PERF_REQ_ACCEPT), PULSE_PERF, 0);
    begin
      // All ten sources in the cycle of the clear
      count_events(2, '1, 21);
      write_round(err_cnt_addr(21), 32'h0, one_step(0), PULSE_COUNT, '1, 21, 0);
      read_check(err_cnt_addr(21), 32'd10, "ERR_CNT[21] after ten events in the cycle of a clear");
    end
    log_clear_sweep();

    // Wrapping
    limits();

    finish_test();
  end

endmodule
