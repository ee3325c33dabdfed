// Register file and RAS unit test against a reference model of the register map
module tb_regs;

  localparam SRC_N = 10;
  localparam [31:0] ID_VALUE = 32'h5648_0001;

  logic [6:0] strap_node_id = 7'd77;
  logic [4:0] strap_slice_idx = 5'd19;
  logic       dir_init_done = 1'b0;

  `include "tb_regs_bench.svh"

  // One APB transfer; the register file must answer after exactly one wait state
  task automatic transfer(input bit write, input [11:0] addr, input [31:0] data, input [3:0] strobe,
                          output [31:0] rdata, output bit slverr);
    int waits = 0;
    apb_start(write, addr, data, strobe);
    forever begin
      #1;
      if (apb_pready) break;
      waits++;
      @(negedge clk);
    end
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    if (waits != 1) begin
      errors++;
      $display("ERROR %0d wait states at %h", waits, addr);
    end
    apb_end();
  endtask

  task automatic read_check(input [11:0] addr, input [31:0] expected, input bit error = 1'b0);
    logic [31:0] data;
    bit slverr;
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
    check($sformatf("read %h", addr), data, expected);
    check($sformatf("PSLVERR of read %h", addr), slverr, error);
  endtask

  task automatic write(input [11:0] addr, input [31:0] data, input [3:0] strobe = 4'hf,
                       input bit error = 1'b0);
    logic [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, strobe, rdata, slverr);
    check($sformatf("PSLVERR of write %h", addr), slverr, error);
  endtask

  // Reference RAS state; a record is {class, node, addr, info}
  int unsigned err_count[32];
  bit [31:0] status = '0;
  bit first_valid = 1'b0;
  logic [75:0] first_record;
  logic [75:0] log_queue[$];
  bit overflow = 1'b0;
  int log_order[SRC_N] = '{3, 4, 6, 7, 8, 2, 5, 1, 0, 9};

  task automatic inject(int cycles, bit [31:0] classes);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int u = 0; u < SRC_N; u++) begin
        ev_valid[u] = $urandom_range(0, 3) == 0;
        ev_class[u] = 5'($urandom);
        while (!classes[ev_class[u]]) ev_class[u] = 5'($urandom);
        ev_addr[u] = {$urandom, $urandom};
        ev_node[u] = 7'($urandom);
        ev_info[u] = 16'($urandom);
        ev_cnt[u]  = ev_valid[u] ? (32'd1 << ev_class[u]) : '0;
        if ($urandom_range(0, 3) == 0) ev_cnt[u][$urandom_range(0, 31)] = 1'b1;
        ev_cnt[u] &= classes;
        for (int c = 0; c < 32; c++)
        if (ev_cnt[u][c]) begin
          if (err_count[c] != 32'hffff_ffff) err_count[c]++;
          status[c] = 1'b1;
        end
      end
      for (int p = 0; p < SRC_N; p++)
      if (ev_valid[log_order[p]]) begin
        automatic int u = log_order[p];
        automatic logic [75:0] record = {ev_class[u], ev_node[u], ev_addr[u], ev_info[u]};
        if (!first_valid) begin
          first_valid  = 1'b1;
          first_record = record;
        end
        if (log_queue.size() < 8) log_queue.push_back(record);
        else overflow = 1'b1;
        break;
      end
    end
    @(negedge clk);
    for (int u = 0; u < SRC_N; u++) begin
      ev_valid[u] = 1'b0;
      ev_cnt[u]   = '0;
    end
    repeat (3) @(negedge clk);
  endtask

  function automatic logic [31:0] info_word(logic [75:0] record);
    return {1'b1, 16'd0, record[70:64], 3'd0, record[75:71]};
  endfunction

  task automatic check_ras();
    read_check(12'h100, status);
    for (int c = 0; c < 32; c++) read_check(12'h200 + 12'(4 * c), err_count[c]);
    read_check(12'h108, first_valid ? info_word(first_record) : '0);
    read_check(12'h10c, first_valid ? first_record[47:16] : '0);
    read_check(12'h110, first_valid ? {16'd0, first_record[63:48]} : '0);
    read_check(12'h114, first_valid ? {16'd0, first_record[15:0]} : '0);
    read_check(12'h118, {23'd0, overflow, 4'd0, 4'(log_queue.size())});
    for (int e = 0; e < 8; e++) begin
      automatic bit present = e < log_queue.size();
      automatic logic [75:0] record = present ? log_queue[e] : '0;
      automatic logic [11:0] base = 12'h120 + 12'(16 * e);
      read_check(base, present ? info_word(record) : '0);
      read_check(base + 12'h4, present ? record[47:16] : '0);
      read_check(base + 12'h8, present ? {16'd0, record[63:48]} : '0);
      read_check(base + 12'hc, present ? {16'd0, record[15:0]} : '0);
    end
  endtask

  initial begin
    for (int u = 0; u < SRC_N; u++) begin
      ev_valid[u] = 1'b0;
      ev_cnt[u]   = '0;
      ev_class[u] = '0;
      ev_addr[u]  = '0;
      ev_node[u]  = '0;
      ev_info[u]  = '0;
    end

    // No answer while in reset
    apb_psel = 1'b1;
    repeat (2) @(negedge clk);
    apb_penable = 1'b1;
    repeat (3) @(negedge clk);
    check("PREADY in reset", apb_pready, 1'b0);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // Identification and reset values, the first access right after reset
    read_check(12'h000, ID_VALUE);
    read_check(12'h004, {19'd0, 5'd19, 1'b0, 7'd77});
    read_check(12'h008, 32'd0);
    dir_init_done = 1'b1;
    read_check(12'h008, 32'd1);
    read_check(12'h010, 32'h000f_0400);
    read_check(12'h014, 32'd8);
    read_check(12'h018, 32'h0808_0808);
    read_check(12'h01c, 32'h0000_1000);
    read_check(12'h020, 32'd1);
    read_check(12'h024, 32'h0100_0000);
    read_check(12'h028, 32'd15);
    read_check(12'h02c, 32'h0000_0400);
    read_check(12'h030, 32'd0);
    read_check(12'h034, 32'd0);
    check("cfg_fence_limit", cfg_fence_limit, 12'h400);
    check("cfg_tick_div", cfg_tick_div, 16'h0400);
    check("cfg_timeout", cfg_timeout, 4'hf);
    check("cfg_qos_share", cfg_qos_share, {7'd8, 7'd8, 7'd8, 7'd8});
    check("cfg_scrub_interval", cfg_scrub_interval, 16'h0100);

    // Read-only writes are ignored, unmapped and misaligned offsets fail
    write(12'h000, 32'h0);
    read_check(12'h000, ID_VALUE);
    read_check(12'h00c, 32'd0, 1'b1);
    write(12'h00c, 32'd1, 4'hf, 1'b1);
    read_check(12'h03c, 32'd0, 1'b1);
    read_check(12'h011, 32'd0, 1'b1);
    read_check(12'h0fc, 32'd0, 1'b1);
    read_check(12'h11c, 32'd0, 1'b1);
    read_check(12'h1a0, 32'd0, 1'b1);
    read_check(12'h280, 32'd0, 1'b1);
    read_check(12'h330, 32'd0, 1'b1);
    read_check(12'hffc, 32'd0, 1'b1);
    read_check(12'h201, 32'd0, 1'b1);

    // Byte strobes
    write(12'h018, 32'hffff_ffff, 4'b0101);
    read_check(12'h018, 32'h087f_087f);
    check("cfg_qos_share after strobes", cfg_qos_share, {7'd8, 7'h7f, 7'd8, 7'h7f});
    write(12'h010, 32'h1234_5678, 4'b0100);
    read_check(12'h010, 32'h0004_0400);
    check("cfg_timeout after strobes", cfg_timeout, 4'd4);
    write(12'h024, 32'habcd_0003);
    read_check(12'h024, 32'habcd_0001);
    check("cfg_scrub_interval", cfg_scrub_interval, 16'habcd);
    check("cfg_scrub_en", cfg_scrub_en, 1'b1);
    write(12'h024, 32'h0);

    // Clamps at write, without PSLVERR
    write(12'h020, 32'h0);
    read_check(12'h020, 32'd1);
    check("cfg_qos_aging after a write of 0", cfg_qos_aging, 8'd1);
    write(12'h020, 32'h0000_ff02);
    read_check(12'h020, 32'd2);
    write(12'h020, 32'h0, 4'b0010);
    read_check(12'h020, 32'd2);
    write(12'h01c, 32'h0);
    read_check(12'h01c, 32'h0000_0100);
    check("cfg_grant_reclaim after a write of 0", cfg_grant_reclaim, 16'h0100);
    write(12'h01c, 32'h0000_00ff);
    read_check(12'h01c, 32'h0000_0100);
    write(12'h01c, 32'h0000_0101);
    read_check(12'h01c, 32'h0000_0101);
    write(12'h01c, 32'h0000_3400, 4'b0010);
    read_check(12'h01c, 32'h0000_3401);
    write(12'h01c, 32'h0000_0000, 4'b0010);
    read_check(12'h01c, 32'h0000_0100);
    write(12'h028, 32'h0);
    read_check(12'h028, 32'd3);
    check("cfg_bi_timeout after a write of 0", cfg_bi_timeout, 4'd3);
    write(12'h028, 32'hffff_fff2);
    read_check(12'h028, 32'd3);
    write(12'h028, 32'd4);
    read_check(12'h028, 32'd4);
    check("cfg_bi_timeout after a write of 4", cfg_bi_timeout, 4'd4);
    write(12'h028, 32'h0, 4'b1110);
    read_check(12'h028, 32'd4);
    write(12'h028, 32'h0000_0011);
    read_check(12'h028, 32'd3);
    write(12'h020, 32'd16);
    write(12'h01c, 32'h0000_1000);
    write(12'h028, 32'd15);

    // Fence limit floor and the read-only fence registers
    write(12'h02c, 32'h0);
    read_check(12'h02c, 32'h0000_0040);
    check("cfg_fence_limit after a write of 0", cfg_fence_limit, 12'h040);
    write(12'h02c, 32'h0000_003f);
    read_check(12'h02c, 32'h0000_0040);
    write(12'h02c, 32'h0000_0041);
    read_check(12'h02c, 32'h0000_0041);
    write(12'h02c, 32'hffff_ffff);
    read_check(12'h02c, 32'h0000_0fff);
    write(12'h02c, 32'h0000_0000, 4'b0010);
    read_check(12'h02c, 32'h0000_00ff);
    write(12'h02c, 32'h0000_0000, 4'b0001);
    read_check(12'h02c, 32'h0000_0040);
    write(12'h02c, 32'h0000_0400);
    fence_nodes = 40'ha5_8000_0001;
    read_check(12'h030, 32'h8000_0001);
    read_check(12'h034, 32'h0000_00a5);
    write(12'h030, 32'h0);
    write(12'h034, 32'h0);
    read_check(12'h030, 32'h8000_0001);
    read_check(12'h034, 32'h0000_00a5);
    fence_nodes = '0;

    // Performance counters
    for (int i = 0; i < 12; i++) write(12'h300 + 12'(4 * i), 32'd0);
    @(negedge clk);
    repeat (10) begin
      arb_perf_accept = 1'b1;
      trk_perf_busy = 7'd5;
      mem_perf_wr = 1'b1;
      @(negedge clk);
      arb_perf_accept = 1'b0;
      trk_perf_busy = 7'd0;
      mem_perf_wr = 1'b0;
      @(negedge clk);
    end
    read_check(12'h300, 32'd10);
    read_check(12'h328, 32'd50);
    read_check(12'h320, 32'd10);
    read_check(12'h304, 32'd0);

    // Counters, status, first event and log
    for (int c = 0; c < 32; c++) err_count[c] = 0;
    check_ras();
    inject(3, 32'hffff_ffff);
    check_ras();
    inject(40, 32'hffff_ffff);
    check_ras();
    check("irq while disabled", irq, 1'b0);

    // Interrupt enable and write-one-to-clear status
    write(12'h104, 32'h0000_0080);
    repeat (2) @(negedge clk);
    check("irq enabled", irq, status[7]);
    write(12'h100, status & 32'h0000_ff00, 4'b0010);
    status &= ~32'h0000_ff00;
    read_check(12'h100, status);
    write(12'h100, 32'hffff_ffff, 4'b0001);
    status &= ~32'h0000_00ff;
    read_check(12'h100, status);
    repeat (2) @(negedge clk);
    check("irq after clear", irq, 1'b0);

    // Log clear and counter clear
    write(12'h118, 32'h8000_0000);
    first_valid = 1'b0;
    log_queue.delete();
    overflow = 1'b0;
    write(12'h208, 32'd0);
    err_count[2] = 0;
    check_ras();
    inject(5, 32'h0000_0f00);
    check_ras();

    // Scrubber walks consecutive sets at about the programmed interval. After each grant the
    // data array reports the end of the pass a few cycles later, and clean ways to drop send a
    // second pass of the same set with the drop mask.
    write(12'h024, 32'h0004_0001);
    begin
      automatic int firsts = 0;
      automatic int drops = 0;
      automatic int last = -1;
      automatic int wait_done = -1;
      bit [15:0] pass_drop;
      automatic bit [15:0] want_drop = 16'd0;
      for (int c = 0; c < 300; c++) begin
        @(negedge clk);
        lld_ras_scrub_done = 1'b0;
        trk_ras_p0_gnt = 1'b0;
        if (wait_done > 0) begin
          if (ras_p0_req_valid) begin
            errors++;
            $display("ERROR scrub request while a pass is in flight");
          end
          if (ras_llt_scrub_drop !== pass_drop) begin
            errors++;
            $display("ERROR scrub drop mask changed during a pass");
          end
          wait_done--;
          if (wait_done == 0) begin
            lld_ras_scrub_done = 1'b1;
            lld_ras_scrub_drop = (pass_drop == 16'd0 && $urandom_range(0, 3) == 0) ?
                16'($urandom_range(1, 16'hffff)) : 16'd0;
            want_drop = lld_ras_scrub_drop;
            wait_done = -1;
          end
        end else if (ras_p0_req_valid && ($urandom_range(0, 1) == 0)) begin
          trk_ras_p0_gnt = 1'b1;
          pass_drop = ras_llt_scrub_drop;
          if (pass_drop !== want_drop) begin
            errors++;
            $display("ERROR scrub drop mask %h expected %h", pass_drop, want_drop);
          end
          if (pass_drop != 16'd0) begin
            drops++;
            if (ras_p0_req_set != 10'(last)) begin
              errors++;
              $display("ERROR drop pass of set %0d after set %0d", ras_p0_req_set, last);
            end
          end else begin
            firsts++;
            if (last >= 0 && ras_p0_req_set != 10'(last + 1)) begin
              errors++;
              $display("ERROR scrub set %0d after %0d", ras_p0_req_set, last);
            end
          end
          last = ras_p0_req_set;
          want_drop = 16'd0;
          wait_done = $urandom_range(1, 6);
        end
      end
      @(negedge clk);
      trk_ras_p0_gnt = 1'b0;
      lld_ras_scrub_done = wait_done > 0;
      @(negedge clk);
      lld_ras_scrub_done = 1'b0;
      if (firsts < 15 || firsts > 60 || drops < 2) begin
        errors++;
        $display("ERROR %0d scrub passes and %0d drop passes in 300 cycles", firsts, drops);
      end
    end
    write(12'h024, 32'd0);
    repeat (5) @(negedge clk);
    check("scrub request after disable", ras_p0_req_valid, 1'b0);

    finish_test();
  end

endmodule
