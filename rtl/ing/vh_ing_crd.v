// Link credits of one inbound channel
module vh_ing_crd (
    input  wire clk,
    input  wire rst_n,
    input  wire credit_init_done,
    input  wire credit_arrive,
    output wire credit_accept,
    input  wire credit_release,
    output reg  credit_pulse
);

  `include "vh_params.vh"

  localparam CNT_W = 4;
  localparam [CNT_W-1:0] DEPTH = VH_ING_DEPTH[CNT_W-1:0];

  reg credit_started;
  reg [CNT_W-1:0] credit_owed;
  reg [CNT_W-1:0] credit_given;

  wire credit_give = (credit_owed != {CNT_W{1'b0}});

  // A credit counts as held by the sender from the cycle its pulse is on the port
  assign credit_accept = credit_arrive && (credit_given != {CNT_W{1'b0}});

  // Credits still to be returned
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_started <= 1'b0;
      credit_owed <= {CNT_W{1'b0}};
    end else if (!credit_started) begin
      if (credit_init_done) begin
        credit_started <= 1'b1;
        credit_owed <= DEPTH;
      end
    end else begin
      credit_owed <= credit_owed - {{(CNT_W - 1) {1'b0}}, credit_give} + {{(CNT_W - 1) {1'b0}}, credit_release};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_pulse <= 1'b0;
    else credit_pulse <= credit_give;
  end

  // Credits held by the sender
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_given <= {CNT_W{1'b0}};
    else
      credit_given <= credit_given + {{(CNT_W - 1) {1'b0}}, credit_pulse} - {{(CNT_W - 1) {1'b0}}, credit_accept};
  end

endmodule
