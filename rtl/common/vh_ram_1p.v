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

`ifdef VH_ASAP7_MACROS
  // Arrays past 4,096 bits are tiled from ASAP7 fakeram macros in synthesis
  localparam USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam USE_MACRO = 0;
`endif

  // Behavioral array, kept at this level so that testbenches can reach it as u_ram.mem
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  generate
    if (USE_MACRO) begin : g_macro
      localparam MACRO_DEPTH = 256;
      localparam MACRO_WIDTH = 128;
      localparam MACRO_AW = 8;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

      wire [        MACRO_AW-1:0] macro_addr;
      wire [           ROW_W-1:0] row_sel;
      reg  [           ROW_W-1:0] row_sel_q;
      wire [COLS*MACRO_WIDTH-1:0] wdata_pad;
      wire [COLS*MACRO_WIDTH-1:0] rdata_row  [0:ROWS-1];

      assign wdata_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, ram_wdata};

      if (AW > MACRO_AW) begin : g_split
        assign macro_addr = ram_addr[MACRO_AW-1:0];
        assign row_sel = ram_addr[AW-1:MACRO_AW];
      end else begin : g_narrow
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, ram_addr};
        assign row_sel = {ROW_W{1'b0}};
      end

      // The macro output holds between reads, so only the row select is kept here
      always @(posedge clk) begin
        if (ram_en && !ram_we) row_sel_q <= row_sel;
      end

      always @(*) begin
        ram_rdata = rdata_row[row_sel_q][WIDTH-1:0];
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (ram_en && row_sel == row),
              .we_in  (ram_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end else begin : g_model

      always @(posedge clk) begin
        if (ram_en && ram_we) mem[ram_addr] <= ram_wdata;
      end

      always @(posedge clk) begin
        if (ram_en && !ram_we) ram_rdata <= mem[ram_addr];
      end
    end
  endgenerate

endmodule
