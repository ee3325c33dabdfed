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

`ifdef VH_ASAP7_MACROS
  // Arrays past 4,096 bits are tiled from ASAP7 fakeregfile macros in synthesis
  localparam USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam USE_MACRO = 0;
`endif

  // Behavioral array, kept at this level so that testbenches can reach it as u_ram.mem
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  generate
    if (USE_MACRO) begin : g_macro
      localparam MACRO_DEPTH = DEPTH > 64 ? 128 : 64;
      localparam MACRO_WIDTH = 64;
      localparam MACRO_AW = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

      wire [MACRO_AW-1:0] macro_raddr;
      wire [MACRO_AW-1:0] macro_waddr;
      wire [   ROW_W-1:0] rrow_sel;
      wire [   ROW_W-1:0] wrow_sel;
      reg  [   ROW_W-1:0] rrow_sel_q;
      wire [COLS*MACRO_WIDTH-1:0] wdata_pad;
      wire [COLS*MACRO_WIDTH-1:0] rdata_row [0:ROWS-1];

      assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata};

      if (AW > MACRO_AW) begin : g_split
        assign macro_raddr = ram_raddr[MACRO_AW-1:0];
        assign macro_waddr = ram_waddr[MACRO_AW-1:0];
        assign rrow_sel = ram_raddr[AW-1:MACRO_AW];
        assign wrow_sel = ram_waddr[AW-1:MACRO_AW];
      end else begin : g_narrow
        assign macro_raddr = {{(MACRO_AW - AW) {1'b0}}, ram_raddr};
        assign macro_waddr = {{(MACRO_AW - AW) {1'b0}}, ram_waddr};
        assign rrow_sel = {ROW_W{1'b0}};
        assign wrow_sel = {ROW_W{1'b0}};
      end

      // The macro output holds between reads, so only the row select is kept here
      always @(posedge clk) begin
        if (ram_re) rrow_sel_q <= rrow_sel;
      end

      always @(*) begin
        ram_rdata = rdata_row[rrow_sel_q][WIDTH-1:0];
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_DEPTH == 64) begin : g_64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (ram_re && rrow_sel == row),
                .raddr_in (macro_raddr),
                .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (ram_we && wrow_sel == row),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_128
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (ram_re && rrow_sel == row),
                .raddr_in (macro_raddr),
                .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (ram_we && wrow_sel == row),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end
    end else begin : g_model

      always @(posedge clk) begin
        if (ram_we) mem[ram_waddr] <= ram_wdata;
      end

      always @(posedge clk) begin
        if (ram_re) ram_rdata <= mem[ram_raddr];
      end
    end
  endgenerate

endmodule
