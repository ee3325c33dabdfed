// Inbound link credits against a sender that counts the credits it holds
module vh_ing_crd_formal (
    input wire clk,
    input wire rst_n,
    input wire crd_init_done,
    input wire crd_arrive,
    input wire crd_release
);

  `include "vh_params.vh"

  localparam CNT_W = 5;

  wire crd_accept;
  wire crd_pulse;

  vh_ing_crd u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .credit_init_done(crd_init_done),
      .credit_arrive(crd_arrive),
      .credit_accept(crd_accept),
      .credit_release(crd_release),
      .credit_pulse(crd_pulse)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Sender: a credit pulsed in one cycle may be used from the next. A flit sent without
  // a credit is malformed input and is allowed here.
  reg [CNT_W-1:0] sender_held;
  wire sender_legal = crd_arrive && (sender_held != {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sender_held <= {CNT_W{1'b0}};
    else sender_held <= sender_held + (crd_pulse ? 1'b1 : 1'b0) - (sender_legal ? 1'b1 : 1'b0);
  end

  // Receiver: flits taken and not yet released, released at once or later
  reg [CNT_W-1:0] slot_busy;
  always @* assume (!crd_release || crd_accept || slot_busy != {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_busy <= {CNT_W{1'b0}};
    else slot_busy <= slot_busy + (crd_accept ? 1'b1 : 1'b0) - (crd_release ? 1'b1 : 1'b0);
  end

  wire [CNT_W+1:0] crd_total = u_dut.credit_owed + crd_pulse + sender_held + slot_busy;
  wire crd_ranges = u_dut.credit_owed <= VH_ING_DEPTH && sender_held <= VH_ING_DEPTH &&
      slot_busy <= VH_ING_DEPTH;

  always @(posedge clk) begin
    if (rst_n) begin
      a_crd_legal_taken : assert (!sender_legal || crd_accept);
      a_crd_illegal_dropped : assert (!crd_accept || sender_legal);
      a_crd_sender_match : assert (u_dut.credit_given == sender_held);
      a_crd_conserved : assert (crd_total == (u_dut.credit_started ? VH_ING_DEPTH : 0));
      a_crd_ranges : assert (crd_ranges);
      a_crd_quiet_before_init : assert (u_dut.credit_started || !crd_pulse);
    end
  end

endmodule
