// One egress channel: credit counter and output register
module vh_egr_chan #(
    parameter W = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         crd_rst_n,
    input  wire         chan_in_valid,
    output wire         chan_in_ready,
    input  wire [W-1:0] chan_in_flit,
    output reg          chan_out_valid,
    output reg  [W-1:0] chan_out_flit,
    input  wire         chan_out_crd
);

  `include "vh_params.vh"

  localparam CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDIT_MAX = VH_EGR_CRD_MAX[CREDIT_W-1:0];

  reg  [CREDIT_W-1:0] chan_credit;
  wire                chan_send = chan_in_valid && chan_in_ready;

  assign chan_in_ready = (chan_credit != {CREDIT_W{1'b0}});

  // Credit counter. It leaves reset with rst_n itself, two edges before the rest of the
  // slice, so that a credit the mesh returns in the first cycles after reset is counted.
  always @(posedge clk or negedge crd_rst_n) begin
    if (!crd_rst_n) begin
      chan_credit <= {CREDIT_W{1'b0}};
    end else if (chan_out_crd && !chan_send) begin
      if (chan_credit != CREDIT_MAX) chan_credit <= chan_credit + 1'b1;
    end else if (chan_send && !chan_out_crd) begin
      chan_credit <= chan_credit - 1'b1;
    end
  end

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chan_out_valid <= 1'b0;
    else chan_out_valid <= chan_send;
  end

  always @(posedge clk) begin
    if (chan_send) chan_out_flit <= chan_in_flit;
  end

endmodule
