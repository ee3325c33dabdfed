// Mesh egress: one credited output register per channel. A flit is taken from its
// producer only while the channel holds a link credit, and is on the port the next cycle.
`include "vh_widths.vh"

module vh_egr (
    input wire clk,
    input wire rst_n,
    input wire crd_rst_n,

    // Producers
    input  wire                 snp_egr_valid,
    input  wire [`VH_SNP_W-1:0] snp_egr_flit,
    output wire                 egr_snp_ready,
    input  wire                 cmp_egr_rsp_valid,
    input  wire [`VH_RSP_W-1:0] cmp_egr_rsp_flit,
    output wire                 egr_cmp_rsp_ready,
    input  wire                 cmp_egr_dat_valid,
    input  wire [`VH_DAT_W-1:0] cmp_egr_dat_flit,
    output wire                 egr_cmp_dat_ready,

    // Mesh out
    output wire                 snp_out_valid,
    output wire [`VH_SNP_W-1:0] snp_out_flit,
    input  wire                 snp_out_crd,
    output wire                 rsp_out_valid,
    output wire [`VH_RSP_W-1:0] rsp_out_flit,
    input  wire                 rsp_out_crd,
    output wire                 dat_out_valid,
    output wire [`VH_DAT_W-1:0] dat_out_flit,
    input  wire                 dat_out_crd,

    output wire egr_perf_dat
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // One channel each for SNP, RSP and DAT
  vh_egr_chan #(
      .W(VH_SNP_W)
  ) u_snp (
      .clk(clk),
      .rst_n(rst_n),
      .crd_rst_n(crd_rst_n),
      .chan_in_valid(snp_egr_valid),
      .chan_in_ready(egr_snp_ready),
      .chan_in_flit(snp_egr_flit),
      .chan_out_valid(snp_out_valid),
      .chan_out_flit(snp_out_flit),
      .chan_out_crd(snp_out_crd)
  );

  vh_egr_chan #(
      .W(VH_RSP_W)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .crd_rst_n(crd_rst_n),
      .chan_in_valid(cmp_egr_rsp_valid),
      .chan_in_ready(egr_cmp_rsp_ready),
      .chan_in_flit(cmp_egr_rsp_flit),
      .chan_out_valid(rsp_out_valid),
      .chan_out_flit(rsp_out_flit),
      .chan_out_crd(rsp_out_crd)
  );

  vh_egr_chan #(
      .W(VH_DAT_W)
  ) u_dat (
      .clk(clk),
      .rst_n(rst_n),
      .crd_rst_n(crd_rst_n),
      .chan_in_valid(cmp_egr_dat_valid),
      .chan_in_ready(egr_cmp_dat_ready),
      .chan_in_flit(cmp_egr_dat_flit),
      .chan_out_valid(dat_out_valid),
      .chan_out_flit(dat_out_flit),
      .chan_out_crd(dat_out_crd)
  );

  assign egr_perf_dat = dat_out_valid;

endmodule
