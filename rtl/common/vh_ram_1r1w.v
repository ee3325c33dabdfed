// One read and one write port RAM; read data one cycle after the read, old data on a collision
module vh_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             ram_re,
    input  wire [   AW-1:0] ram_raddr,
    output reg  [WIDTH-1:0] ram_rdata,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_waddr,
    input  wire [WIDTH-1:0] ram_wdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) mem[ram_waddr] <= ram_wdata;
  end

  always @(posedge clk) begin
    if (ram_re) ram_rdata <= mem[ram_raddr];
  end

endmodule
