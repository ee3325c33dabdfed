// Egress channel against a mesh receiver with a fixed number of buffers, which may return
// credits from the first cycle after rst_n rises
module vh_egr_chan_formal #(
    parameter W = 3,
    parameter MESH_N = 15
) (
    input wire         clk,
    input wire         rst_n,
    input wire         chan_in_valid,
    input wire [W-1:0] chan_in_flit,
    input wire         chan_out_crd,
    input wire         mesh_drain
);

  localparam CNT_W = 6;

  wire         chan_in_ready;
  wire         chan_out_valid;
  wire [W-1:0] chan_out_flit;

  // Internal reset, released two edges after rst_n as in the slice
  reg  [  1:0] sync_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end
  wire home_rst_n = sync_q[1];

  // Producers sit behind the internal reset
  always @* assume (home_rst_n || !chan_in_valid);

  vh_egr_chan #(
      .W(W)
  ) u_dut (
      .clk(clk),
      .rst_n(home_rst_n),
      .crd_rst_n(rst_n),
      .chan_in_valid(chan_in_valid),
      .chan_in_ready(chan_in_ready),
      .chan_in_flit(chan_in_flit),
      .chan_out_valid(chan_out_valid),
      .chan_out_flit(chan_out_flit),
      .chan_out_crd(chan_out_crd)
  );

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  // Mesh: returns a credit only for a free buffer it has not yet announced
  reg [CNT_W-1:0] mesh_unsent;
  reg [CNT_W-1:0] mesh_busy;
  wire mesh_free = mesh_drain && mesh_busy != {CNT_W{1'b0}};

  always @* assume (!chan_out_crd || mesh_unsent != {CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_unsent <= MESH_N;
      mesh_busy   <= {CNT_W{1'b0}};
    end else begin
      mesh_unsent <= mesh_unsent + (mesh_free ? 1'b1 : 1'b0) - (chan_out_crd ? 1'b1 : 1'b0);
      mesh_busy   <= mesh_busy + (chan_out_valid ? 1'b1 : 1'b0) - (mesh_free ? 1'b1 : 1'b0);
    end
  end

  // Flit taken last cycle
  reg         sent_valid;
  reg [W-1:0] sent_flit;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_valid <= 1'b0;
    else sent_valid <= chan_in_valid && chan_in_ready;
  end
  always @(posedge clk) sent_flit <= chan_in_flit;

  wire [CNT_W+1:0] crd_total = u_dut.chan_credit + chan_out_valid + mesh_busy + mesh_unsent;

  always @(posedge clk) begin
    if (rst_n) begin
      a_egr_out_once : assert (chan_out_valid == sent_valid);
      a_egr_out_flit : assert (!chan_out_valid || chan_out_flit == sent_flit);
      a_egr_conserved : assert (crd_total == MESH_N);
      a_egr_no_overrun : assert (mesh_busy + chan_out_valid <= MESH_N);
      a_egr_ready : assert (chan_in_ready == (u_dut.chan_credit != 0));
    end
  end

endmodule
