// Single-port RAM; read data one cycle after a read, nothing read on a write cycle
module vh_ram_1p #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output reg  [WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en && ram_we) mem[ram_addr] <= ram_wdata;
  end

  always @(posedge clk) begin
    if (ram_en && !ram_we) ram_rdata <= mem[ram_addr];
  end

endmodule
