// Gate-level reset check: the netlist starts from unknown state, is reset, initializes and
// must drive every control output known from the third cycle of reset onwards
`timescale 1ns / 1ps
`include "vh_widths.vh"

module tb_gate_reset;

  localparam integer RESET_CYCLES = 16;
  localparam integer INIT_LIMIT = 4000;
  localparam integer CREDITS = 8;

  reg clk = 1'b0;
  always #1.25 clk = ~clk;

  reg rst_n = 1'b0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [`VH_APB_AW-1:0] apb_paddr = 0;

  wire req_in_crd;
  wire snp_in_crd;
  wire rsp_in_crd;
  wire dat_in_crd;
  wire snp_out_valid;
  wire rsp_out_valid;
  wire dat_out_valid;
  wire axi_awvalid;
  wire axi_wvalid;
  wire axi_bready;
  wire axi_arvalid;
  wire axi_rready;
  wire [`VH_APB_DW-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;

  vh_home u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .strap_node_id(7'd64),
      .strap_slice_idx(5'd0),
      .req_in_valid(1'b0),
      .req_in_flit({`VH_REQ_W{1'b0}}),
      .req_in_crd(req_in_crd),
      .snp_in_valid(1'b0),
      .snp_in_flit({`VH_SNP_W{1'b0}}),
      .snp_in_crd(snp_in_crd),
      .rsp_in_valid(1'b0),
      .rsp_in_flit({`VH_RSP_W{1'b0}}),
      .rsp_in_crd(rsp_in_crd),
      .dat_in_valid(1'b0),
      .dat_in_flit({`VH_DAT_W{1'b0}}),
      .dat_in_crd(dat_in_crd),
      .snp_out_valid(snp_out_valid),
      .snp_out_flit(),
      .snp_out_crd(1'b0),
      .rsp_out_valid(rsp_out_valid),
      .rsp_out_flit(),
      .rsp_out_crd(1'b0),
      .dat_out_valid(dat_out_valid),
      .dat_out_flit(),
      .dat_out_crd(1'b0),
      .axi_awid(),
      .axi_awaddr(),
      .axi_awlen(),
      .axi_awsize(),
      .axi_awburst(),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b0),
      .axi_wdata(),
      .axi_wstrb(),
      .axi_wlast(),
      .axi_wuser(),
      .axi_wvalid(axi_wvalid),
      .axi_wready(1'b0),
      .axi_bid({`VH_AXI_ID_W{1'b0}}),
      .axi_bresp({`VH_AXI_RESP_W{1'b0}}),
      .axi_bvalid(1'b0),
      .axi_bready(axi_bready),
      .axi_arid(),
      .axi_araddr(),
      .axi_arlen(),
      .axi_arsize(),
      .axi_arburst(),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b0),
      .axi_rid({`VH_AXI_ID_W{1'b0}}),
      .axi_rdata({`VH_BEAT_W{1'b0}}),
      .axi_rresp({`VH_AXI_RESP_W{1'b0}}),
      .axi_rlast(1'b0),
      .axi_ruser({`VH_AXI_USER_W{1'b0}}),
      .axi_rvalid(1'b0),
      .axi_rready(axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata({`VH_APB_DW{1'b0}}),
      .apb_pstrb({(`VH_APB_DW / 8) {1'b0}}),
      .apb_pprot(3'b000),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  wire [15:0] control = {
    req_in_crd,
    snp_in_crd,
    rsp_in_crd,
    dat_in_crd,
    snp_out_valid,
    rsp_out_valid,
    dat_out_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    apb_pslverr,
    irq,
    1'b0
  };

  integer cycle = 0;
  integer errors = 0;
  reg checking = 1'b0;
  integer req_credits = 0;

  // Every control output known on every checked edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking && (^control === 1'bx)) begin
      errors = errors + 1;
      if (errors <= 10) $display("cycle %0d: control outputs unknown: %b", cycle, control);
    end
    if (req_in_crd === 1'b1) req_credits = req_credits + 1;
  end

  task apb_read(input [`VH_APB_AW-1:0] address, output [`VH_APB_DW-1:0] data);
    integer wait_cycles;
    begin
      @(negedge clk);
      apb_paddr  = address;
      apb_pwrite = 1'b0;
      apb_psel   = 1'b1;
      @(negedge clk);
      apb_penable = 1'b1;
      wait_cycles = 0;
      @(posedge clk);
      while (apb_pready !== 1'b1 && wait_cycles < 100) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      data = apb_prdata;
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("APB read of 0x%h: pready %b, pslverr %b", address, apb_pready, apb_pslverr);
      end
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  reg [`VH_APB_DW-1:0] data;
  integer waited;

  initial begin
    // Reset from unknown state, checked from its third cycle
    repeat (3) @(negedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 3) @(negedge clk);
    rst_n = 1'b1;
    $display("reset released at cycle %0d", cycle);

    // Initialization ends when the request channel has advertised its credits
    waited = 0;
    while (req_credits < CREDITS && waited < INIT_LIMIT) begin
      @(negedge clk);
      waited = waited + 1;
    end
    if (req_credits < CREDITS) begin
      errors = errors + 1;
      $display("only %0d request credits after %0d cycles", req_credits, waited);
    end else $display("initialization done %0d cycles after reset", waited);
    repeat (20) @(negedge clk);

    apb_read(`VH_APB_AW'h000, data);
    if (data !== 32'h5648_0001) begin
      errors = errors + 1;
      $display("ID reads 0x%h", data);
    end
    apb_read(`VH_APB_AW'h008, data);
    if (data[0] !== 1'b1) begin
      errors = errors + 1;
      $display("STATUS reads 0x%h", data);
    end

    if (errors == 0) $display("GATE RESET PASSED");
    else $display("GATE RESET FAILED with %0d errors", errors);
    $finish;
  end

endmodule
