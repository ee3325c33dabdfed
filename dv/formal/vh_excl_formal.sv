// Exclusive monitors against a reference monitor for one requester, any of the 40.
// Ops enter at P1 and leave P4 three cycles later, and no two ops of one set are in P1 to
// P4 together (the set interlock), so an op in P4 never holds the line of the op in P3.
module vh_excl_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        dir_p1_valid,
    input wire [36:0] dir_p1_sla,
    input wire [ 6:0] dir_p1_src,
    input wire        dir_p4_excl_set_valid,
    input wire [ 5:0] dir_p4_excl_set_rq,
    input wire        dir_p4_excl_clr_valid
);

  `include "vh_params.vh"

  localparam SET_W = 10;

  // Pipeline of ops, P2 to P4
  reg                 dir_p2_valid;
  reg                 dir_p3_valid;
  reg                 dir_p4_valid;
  reg [ VH_SLA_W-1:0] dir_p2_sla;
  reg [ VH_SLA_W-1:0] dir_p3_sla;
  reg [ VH_SLA_W-1:0] dir_p4_sla;
  reg [VH_NODE_W-1:0] dir_p2_src;
  reg [VH_NODE_W-1:0] dir_p3_src;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_p2_valid <= 1'b0;
      dir_p3_valid <= 1'b0;
      dir_p4_valid <= 1'b0;
    end else begin
      dir_p2_valid <= dir_p1_valid;
      dir_p3_valid <= dir_p2_valid;
      dir_p4_valid <= dir_p3_valid;
    end
  end

  always @(posedge clk) begin
    dir_p2_sla <= dir_p1_sla;
    dir_p3_sla <= dir_p2_sla;
    dir_p4_sla <= dir_p3_sla;
    dir_p2_src <= dir_p1_src;
    dir_p3_src <= dir_p2_src;
  end

  wire excl_p3_ok;

  vh_excl u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .dir_p1_valid(dir_p1_valid),
      .dir_p1_sla(dir_p1_sla),
      .dir_p1_src(dir_p1_src),
      .dir_p4_valid(dir_p4_valid),
      .dir_p4_sla(dir_p4_sla),
      .dir_p4_excl_set_valid(dir_p4_excl_set_valid),
      .dir_p4_excl_set_rq(dir_p4_excl_set_rq),
      .dir_p4_excl_clr_valid(dir_p4_excl_clr_valid),
      .excl_p3_ok(excl_p3_ok)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Commands only with an op in P4, sets only for requesters with a monitor
  always @* begin
    assume (!dir_p4_excl_set_valid || (dir_p4_valid && dir_p4_excl_set_rq < VH_RQ_N));
    assume (!dir_p4_excl_clr_valid || dir_p4_valid);
  end

  // Set interlock
  wire [SET_W-1:0] p1_set = dir_p1_sla[SET_W-1:0];
  always @* begin
    assume (!(dir_p1_valid && dir_p2_valid) || p1_set != dir_p2_sla[SET_W-1:0]);
    assume (!(dir_p1_valid && dir_p3_valid) || p1_set != dir_p3_sla[SET_W-1:0]);
    assume (!(dir_p1_valid && dir_p4_valid) || p1_set != dir_p4_sla[SET_W-1:0]);
  end

  // Watched requester, fixed from the first cycle
  reg [VH_RQ_W-1:0] watch;
  always @(posedge clk) watch <= watch;
  always @* assume (watch < VH_RQ_N);

  // Reference monitor: a clear of its line drops it, a set of its own loads it
  reg ref_valid;
  reg [VH_SLA_W-1:0] ref_sla;
  wire ref_set = dir_p4_excl_set_valid && dir_p4_excl_set_rq == watch;
  wire ref_clr = dir_p4_excl_clr_valid && ref_sla == dir_p4_sla;
  wire ref_next_valid = ref_set || (ref_valid && !ref_clr);
  wire [VH_SLA_W-1:0] ref_next_sla = ref_set ? dir_p4_sla : ref_sla;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_valid <= 1'b0;
    else ref_valid <= ref_next_valid;
  end
  always @(posedge clk) ref_sla <= ref_next_sla;

  // The op in P3 passes the directory next cycle, after the op now in P4
  wire p3_watched = dir_p3_valid && dir_p3_src == {1'b0, watch};
  wire p3_expect = ref_next_valid && ref_next_sla == dir_p3_sla;

  always @(posedge clk) begin
    if (rst_n) begin
      a_excl_answer : assert (!p3_watched || excl_p3_ok == p3_expect);
      a_excl_no_monitor : assert (!(dir_p3_valid && dir_p3_src >= VH_RQ_N) || !excl_p3_ok);
      a_excl_idle : assert (dir_p3_valid || !excl_p3_ok);
      a_excl_state :
      assert (u_dut.monitor_valid[watch] == ref_valid &&
              (!ref_valid || u_dut.monitor_sla[watch*VH_SLA_W+:VH_SLA_W] == ref_sla));
    end
  end

endmodule
