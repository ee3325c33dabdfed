// AXI address channel register for one-line bursts, shared by AR and AW
`include "vh_widths.vh"

module vh_mem_axi_addr (
    input wire clk,
    input wire rst_n,
    output wire addr_load,
    input wire addr_issue,
    input wire [`VH_AXI_ID_W-1:0] addr_id,
    output reg axi_axvalid,
    input wire axi_axready,
    output reg [`VH_AXI_ID_W-1:0] axi_axid,
    output wire [`VH_AXI_LEN_W-1:0] axi_axlen,
    output wire [`VH_AXI_SIZE_W-1:0] axi_axsize,
    output wire [`VH_AXI_BURST_W-1:0] axi_axburst,
    output reg addr_perf
);

  // Two incrementing beats of 32 bytes
  assign axi_axlen   = 8'd1;
  assign axi_axsize  = 3'd5;
  assign axi_axburst = 2'b01;

  assign addr_load   = !axi_axvalid || axi_axready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_axvalid <= 1'b0;
      addr_perf   <= 1'b0;
    end else begin
      if (addr_load) axi_axvalid <= addr_issue;
      addr_perf <= axi_axvalid && axi_axready;
    end
  end

  always @(posedge clk) begin
    if (addr_issue) axi_axid <= addr_id;
  end

endmodule
