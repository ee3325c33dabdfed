// P0 issue stage unit testbench: tracker passes on a few sets, checked by the bound checker
module tb_p0;

  `include "vh_params.vh"

  localparam int N = 64;
  localparam int SET_W = 4;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n;

  logic [N-1:0] ent_ready;
  logic [N*37-1:0] ent_sla_flat;
  logic [N*7-1:0] ent_src_flat;
  logic alloc_valid;
  logic [5:0] alloc_idx;
  logic [36:0] alloc_sla;

  wire issue_valid;
  wire [5:0] issue_idx;
  wire byp_take;
  wire handoff_valid;
  wire trk_sf_p0_gnt;
  wire trk_ras_p0_gnt;
  wire trk_mem_p0_gnt;
  wire dir_p1_valid;
  wire dir_init_done;

  vh_trk_p0 #(
      .SET_W(SET_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ent_ready(ent_ready),
      .ent_sla_flat(ent_sla_flat),
      .ent_src_flat(ent_src_flat),
      .ent_amo_ready({N{1'b0}}),
      .amo_done_valid(1'b0),
      .amo_done_idx(6'd0),
      .ent_wait_ready({N{1'b0}}),
      .ent_handoff_ready({N{1'b0}}),
      .cam_has_succ({N{1'b0}}),
      .sent_valid(1'b0),
      .sent_idx(6'd0),
      .handoff_succ(6'd0),
      .handoff_valid(handoff_valid),
      .alloc_valid(alloc_valid),
      .byp_valid(1'b0),
      .byp_idx(alloc_idx),
      .byp_sla(alloc_sla),
      .byp_src(7'd0),
      .sf_p0_req_valid(1'b0),
      .sf_p0_req_kind(3'd0),
      .sf_p0_req_bi(3'd0),
      .sf_p0_req_sla(37'd0),
      .ras_p0_req_valid(1'b0),
      .ras_p0_req_set({SET_W{1'b0}}),
      .mem_p0_req_valid(1'b0),
      .mem_p0_req_slot(5'd0),
      .mem_p0_req_sla(37'd0),
      .trk_sf_p0_gnt(trk_sf_p0_gnt),
      .trk_ras_p0_gnt(trk_ras_p0_gnt),
      .trk_mem_p0_gnt(trk_mem_p0_gnt),
      .sf_bi_freed(1'b0),
      .p3_replay(1'b0),
      .sf_p3_bi_hit(1'b0),
      .issue_valid(issue_valid),
      .issue_idx(issue_idx),
      .byp_take(byp_take),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_kind(),
      .dir_p1_sla(),
      .dir_p1_src(),
      .p1_idx(),
      .p2_valid(),
      .p2_kind(),
      .p2_idx(),
      .p2_sla(),
      .p3_valid(),
      .p3_kind(),
      .p3_idx(),
      .p3_sla(),
      .p4_valid(),
      .p4_kind(),
      .p4_sla(),
      .dir_init_done(dir_init_done),
      .dir_p1_set_sf_tag_a(),
      .dir_p1_set_sf_tag_b(),
      .dir_p1_set_sf_state(),
      .dir_p1_set_sf_fwd(),
      .dir_p1_set_llt(),
      .dir_p1_set_excl(),
      .dir_p1_set_pin()
  );

  int errors = 0;

  // Tracker model. A tracker is ready again a few cycles after it issues. In the first phase
  // half of the trackers share set 1 and come back exactly when the interlock frees it, the
  // pattern that starves a tracker of that set under a pointer that passes held trackers.
  int set_of[N];
  int delay[N];
  int count[N];
  int wait_start[N];
  int longest = 0;
  int phase = 0;
  int cycle = 0;

  function automatic int next_delay(int i);
    if (phase == 0) return (set_of[i] == 1) ? 4 : 4 + ($urandom % 3);
    return 3 + ($urandom % 12);
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) begin
      ent_sla_flat[i*37+:37] = 37'(set_of[i]);
      ent_src_flat[i*7+:7]   = 7'(i % 40);
    end
  end

  always @(posedge clk) begin
    if (rst_n && dir_init_done) begin
      cycle <= cycle + 1;
      for (int i = 0; i < N; i++) begin
        if (issue_valid && issue_idx == 6'(i)) begin
          if (!ent_ready[i]) begin
            errors++;
            $display("TEST FAILED: tracker %0d issued while not ready", i);
          end
          if (cycle - wait_start[i] > longest) longest = cycle - wait_start[i];
          ent_ready[i] <= 1'b0;
          count[i] <= next_delay(i);
        end else if (!ent_ready[i]) begin
          if (count[i] == 0) begin
            ent_ready[i]  <= 1'b1;
            wait_start[i] <= cycle + 1;
          end else count[i] <= count[i] - 1;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    ent_ready = '0;
    alloc_valid = 1'b0;
    alloc_idx = '0;
    alloc_sla = '0;
    for (int i = 0; i < N; i++) begin
      set_of[i] = (i % 2 == 0) ? 1 : 2 + (i % 7);
      count[i] = i % 5;
      wait_start[i] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (dir_init_done);

    // Few sets, fast return
    repeat (CYCLES / 2) @(posedge clk);
    $display("FIGURE p0_longest_wait_same_set %0d cycles", longest);

    // Random sets and return times. A tracker set changes only through an allocation, one
    // entry per cycle.
    phase = 1;
    for (int i = 0; i < N; i++) begin
      alloc_valid <= 1'b1;
      alloc_idx   <= 6'(i);
      alloc_sla   <= 37'(1 + ($urandom % 4));
      @(posedge clk);
      set_of[i] <= int'(alloc_sla);
    end
    alloc_valid <= 1'b0;
    repeat (CYCLES / 2) @(posedge clk);
    $display("FIGURE p0_longest_wait_random %0d cycles", longest);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
