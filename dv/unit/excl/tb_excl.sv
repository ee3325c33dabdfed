// Exclusive monitor unit test against a reference set of monitors
module tb_excl;

  localparam CYCLES = 50000;
  localparam RQ_N = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        dir_p1_valid = 1'b0;
  logic [36:0] dir_p1_sla = '0;
  logic [ 6:0] dir_p1_src = '0;
  logic        dir_p4_valid = 1'b0;
  logic [36:0] dir_p4_sla = '0;
  logic        dir_p4_excl_set_valid = 1'b0;
  logic [ 5:0] dir_p4_excl_set_rq = '0;
  logic        dir_p4_excl_clr_valid = 1'b0;
  logic        excl_p3_ok;

  vh_excl u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_p1_valid         (dir_p1_valid),
      .dir_p1_sla           (dir_p1_sla),
      .dir_p1_src           (dir_p1_src),
      .dir_p4_valid         (dir_p4_valid),
      .dir_p4_sla           (dir_p4_sla),
      .dir_p4_excl_set_valid(dir_p4_excl_set_valid),
      .dir_p4_excl_set_rq   (dir_p4_excl_set_rq),
      .dir_p4_excl_clr_valid(dir_p4_excl_clr_valid),
      .excl_p3_ok           (excl_p3_ok)
  );

  // Reference monitors and the ops in P2 and P3
  bit        ref_valid       [RQ_N];
  bit [36:0] ref_sla         [RQ_N];
  bit        p2_valid = 1'b0;
  bit        p3_valid = 1'b0;
  bit [ 6:0] p2_src;
  bit [ 6:0] p3_src;
  bit [36:0] p2_sla;
  bit [36:0] p3_sla;
  int        errors = 0;
  int        grants = 0;
  int        checks = 0;

  // A few lines in two sets, so that monitors often share a line
  function automatic bit [36:0] random_line();
    return 37'($urandom_range(0, 5)) << 3 | 37'($urandom_range(0, 1));
  endfunction

  initial begin
    for (int m = 0; m < RQ_N; m++) ref_valid[m] = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      dir_p1_valid = $urandom_range(0, 1);
      dir_p1_sla = random_line();
      dir_p1_src = 7'($urandom_range(0, 45));
      dir_p4_valid = $urandom_range(0, 1);
      dir_p4_sla = random_line();
      dir_p4_excl_set_rq = 6'($urandom_range(0, RQ_N - 1));

      // The set interlock keeps a P4 op off the lines of the ops in P2 and P3
      if ((p3_valid && dir_p4_sla == p3_sla) || (p2_valid && dir_p4_sla == p2_sla))
        dir_p4_valid = 1'b0;
      dir_p4_excl_set_valid = dir_p4_valid && $urandom_range(0, 2) == 0;
      dir_p4_excl_clr_valid = dir_p4_valid && $urandom_range(0, 2) == 0;
      #1;

      // An op ahead in the pipeline that sets this monitor now comes first
      if (p3_valid) begin
        automatic
        bit
        expected = p3_src < RQ_N && ref_valid[p3_src] && ref_sla[p3_src] == p3_sla
            && !(dir_p4_excl_set_valid && dir_p4_excl_set_rq == p3_src);
        checks++;
        grants += expected;
        if (excl_p3_ok !== expected) begin
          errors++;
          if (errors < 10)
            $display(
                "ERROR cycle %0d: requester %0d expected %0d got %0d",
                cycle,
                p3_src,
                expected,
                excl_p3_ok
            );
        end
      end else if (excl_p3_ok !== 1'b0) begin
        errors++;
        $display("ERROR cycle %0d: answer without an op", cycle);
      end

      // Reference update, clear before set
      if (dir_p4_excl_clr_valid)
        for (int m = 0; m < RQ_N; m++) if (ref_sla[m] == dir_p4_sla) ref_valid[m] = 1'b0;
      if (dir_p4_excl_set_valid) begin
        ref_valid[dir_p4_excl_set_rq] = 1'b1;
        ref_sla[dir_p4_excl_set_rq]   = dir_p4_sla;
      end

      p3_valid = p2_valid;
      p3_src   = p2_src;
      p3_sla   = p2_sla;
      p2_valid = dir_p1_valid;
      p2_src   = dir_p1_src;
      p2_sla   = dir_p1_sla;
    end

    $display("queries %0d, monitors held %0d", checks, grants);
    if (errors == 0 && grants > 100) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d mismatches, %0d monitors held", errors, grants);
      $fatal(1);
    end
    $finish;
  end

endmodule
