// Link credits of one inbound channel
module vh_ing_crd (
    input  wire clk,
    input  wire rst_n,
    input  wire crd_init_done,
    input  wire crd_arrive,
    output wire crd_accept,
    input  wire crd_release,
    output reg  crd_pulse
);

  `include "vh_params.vh"

  localparam CNT_W = 4;
  localparam [CNT_W-1:0] DEPTH = VH_ING_DEPTH[CNT_W-1:0];

  reg crd_started;
  reg [CNT_W-1:0] crd_owed;
  reg [CNT_W-1:0] crd_given;

  wire crd_give = (crd_owed != {CNT_W{1'b0}});

  // A credit counts as held by the sender from the cycle its pulse is on the port
  assign crd_accept = crd_arrive && (crd_given != {CNT_W{1'b0}});

  // Credits still to be returned
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_started <= 1'b0;
      crd_owed <= {CNT_W{1'b0}};
    end else if (!crd_started) begin
      if (crd_init_done) begin
        crd_started <= 1'b1;
        crd_owed <= DEPTH;
      end
    end else begin
      crd_owed <= crd_owed - {{(CNT_W - 1) {1'b0}}, crd_give} + {{(CNT_W - 1) {1'b0}}, crd_release};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) crd_pulse <= 1'b0;
    else crd_pulse <= crd_give;
  end

  // Credits held by the sender
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) crd_given <= {CNT_W{1'b0}};
    else
      crd_given <= crd_given + {{(CNT_W - 1) {1'b0}}, crd_pulse} - {{(CNT_W - 1) {1'b0}}, crd_accept};
  end

endmodule
