// Pin bundle between the testbench classes and the slice
interface vh_tb_if (
    input logic clk
);
  `include "vh_params.vh"
  `include "vh_flit.vh"

  logic                     rst_n;
  logic [    VH_NODE_W-1:0] strap_node_id;
  logic [   VH_SLICE_W-1:0] strap_slice_idx;

  // Mesh inbound
  logic                     req_in_valid;
  logic [     VH_REQ_W-1:0] req_in_flit;
  logic                     req_in_crd;
  logic                     snp_in_valid;
  logic [     VH_SNP_W-1:0] snp_in_flit;
  logic                     snp_in_crd;
  logic                     rsp_in_valid;
  logic [     VH_RSP_W-1:0] rsp_in_flit;
  logic                     rsp_in_crd;
  logic                     dat_in_valid;
  logic [     VH_DAT_W-1:0] dat_in_flit;
  logic                     dat_in_crd;

  // Mesh outbound
  logic                     snp_out_valid;
  logic [     VH_SNP_W-1:0] snp_out_flit;
  logic                     snp_out_crd;
  logic                     rsp_out_valid;
  logic [     VH_RSP_W-1:0] rsp_out_flit;
  logic                     rsp_out_crd;
  logic                     dat_out_valid;
  logic [     VH_DAT_W-1:0] dat_out_flit;
  logic                     dat_out_crd;

  // AXI4 memory master
  logic [  VH_AXI_ID_W-1:0] axi_awid;
  logic [      VH_PA_W-1:0] axi_awaddr;
  logic [              7:0] axi_awlen;
  logic [              2:0] axi_awsize;
  logic [              1:0] axi_awburst;
  logic                     axi_awvalid;
  logic                     axi_awready;
  logic [    VH_BEAT_W-1:0] axi_wdata;
  logic [      VH_BE_W-1:0] axi_wstrb;
  logic                     axi_wlast;
  logic [VH_AXI_USER_W-1:0] axi_wuser;
  logic                     axi_wvalid;
  logic                     axi_wready;
  logic [  VH_AXI_ID_W-1:0] axi_bid;
  logic [              1:0] axi_bresp;
  logic                     axi_bvalid;
  logic                     axi_bready;
  logic [  VH_AXI_ID_W-1:0] axi_arid;
  logic [      VH_PA_W-1:0] axi_araddr;
  logic [              7:0] axi_arlen;
  logic [              2:0] axi_arsize;
  logic [              1:0] axi_arburst;
  logic                     axi_arvalid;
  logic                     axi_arready;
  logic [  VH_AXI_ID_W-1:0] axi_rid;
  logic [    VH_BEAT_W-1:0] axi_rdata;
  logic [              1:0] axi_rresp;
  logic                     axi_rlast;
  logic [VH_AXI_USER_W-1:0] axi_ruser;
  logic                     axi_rvalid;
  logic                     axi_rready;

  // APB4
  logic                     apb_psel;
  logic                     apb_penable;
  logic                     apb_pwrite;
  logic [    VH_APB_AW-1:0] apb_paddr;
  logic [    VH_APB_DW-1:0] apb_pwdata;
  logic [              3:0] apb_pstrb;
  logic [              2:0] apb_pprot;
  logic [    VH_APB_DW-1:0] apb_prdata;
  logic                     apb_pready;
  logic                     apb_pslverr;

  logic                     irq;

  // Reference monitor results
  logic [             31:0] ref_errors;
  logic [             31:0] ref_checked;
endinterface
