// Single-port RAM; read data one cycle after a read (two with PORT_REG), nothing read on a write cycle
module vh_ram_1p #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter PORT_REG = 0,
    parameter AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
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
      // An array more than eight 256-row macros deep is built from the 2,048-row shape, which
      // has the same area per bit and an eighth of the row multiplexer.
      localparam DEEP = DEPTH > 8 * 256;
      localparam MACRO_DEPTH = DEEP ? 2048 : 256;
      localparam MACRO_WIDTH = DEEP ? 39 : 128;
      localparam MACRO_AW = DEEP ? 11 : 8;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      // With PORT_REG, each group of macro rows has its own copy of the port registers to keep
      // the load on every flop small. A copy loads only for an access to its group, which also
      // keeps synthesis from merging the copies back into one.
      localparam GROUP_ROWS = 8;
      localparam GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

      wire [        MACRO_AW-1:0] macro_addr;
      wire [           ROW_W-1:0] row_sel;
      reg  [           ROW_W-1:0] row_sel_q;
      wire [COLS*MACRO_WIDTH-1:0] rdata_row  [0:ROWS-1];

      if (AW > MACRO_AW) begin : g_split
        assign macro_addr = ram_addr[MACRO_AW-1:0];
        assign row_sel = ram_addr[AW-1:MACRO_AW];
      end else begin : g_narrow
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, ram_addr};
        assign row_sel = {ROW_W{1'b0}};
      end

      // Macro pins per row
      wire [ROWS-1:0] pin_ce;
      wire [ROWS-1:0] pin_we;
      wire [MACRO_AW-1:0] pin_addr[0:ROWS-1];
      wire [WIDTH-1:0] pin_wdata[0:ROWS-1];
      wire read_port;
      wire [ROW_W-1:0] row_port;

      genvar row, col;
      if (PORT_REG) begin : g_port
        reg [ROWS-1:0] ce_q;
        reg [GROUPS-1:0] we_q;
        reg [MACRO_AW-1:0] addr_q[0:GROUPS-1];
        reg [WIDTH-1:0] wdata_q[0:GROUPS-1];
        reg read_q;
        reg [ROW_W-1:0] row_q;
        reg [GROUPS-1:0] group_hit;

        always @* begin : group_decode
          integer g;
          for (g = 0; g < GROUPS; g = g + 1)
          group_hit[g] = ({{(32 - ROW_W) {1'b0}}, row_sel} / GROUP_ROWS) == g;
        end

        always @(posedge clk or negedge rst_n) begin : port_ctrl
          integer r;
          integer g;
          if (!rst_n) begin
            ce_q   <= {ROWS{1'b0}};
            we_q   <= {GROUPS{1'b0}};
            read_q <= 1'b0;
          end else begin
            for (r = 0; r < ROWS; r = r + 1) ce_q[r] <= ram_en && (row_sel == r[ROW_W-1:0]);
            for (g = 0; g < GROUPS; g = g + 1) we_q[g] <= ram_en && ram_we && group_hit[g];
            read_q <= ram_en && !ram_we;
          end
        end

        always @(posedge clk) begin : port_data
          integer g;
          if (ram_en) row_q <= row_sel;
          for (g = 0; g < GROUPS; g = g + 1) begin
            if (ram_en && group_hit[g]) begin
              addr_q[g] <= macro_addr;
              if (ram_we) wdata_q[g] <= ram_wdata;
            end
          end
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_pin
          assign pin_ce[row] = ce_q[row];
          assign pin_we[row] = we_q[row/GROUP_ROWS];
          assign pin_addr[row] = addr_q[row/GROUP_ROWS];
          assign pin_wdata[row] = wdata_q[row/GROUP_ROWS];
        end
        assign read_port = read_q;
        assign row_port  = row_q;
      end else begin : g_direct
        for (row = 0; row < ROWS; row = row + 1) begin : g_pin
          assign pin_ce[row] = ram_en && (row_sel == row);
          assign pin_we[row] = ram_we;
          assign pin_addr[row] = macro_addr;
          assign pin_wdata[row] = ram_wdata;
        end
        assign read_port = ram_en && !ram_we;
        assign row_port  = row_sel;
      end

      // The macro output holds between reads, so only the row select is kept here
      always @(posedge clk) begin
        if (read_port) row_sel_q <= row_port;
      end

      always @(*) begin
        ram_rdata = rdata_row[row_sel_q][WIDTH-1:0];
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire [COLS*MACRO_WIDTH-1:0] wdata_pad = {
          {(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, pin_wdata[row]
        };
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (DEEP) begin : g_2048
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we[row]),
                .addr_in(pin_addr[row]),
                .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_256
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (pin_ce[row]),
                .we_in  (pin_we[row]),
                .addr_in(pin_addr[row]),
                .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end
    end else begin : g_model
      wire model_en;
      wire model_we;
      wire [AW-1:0] model_addr;
      wire [WIDTH-1:0] model_wdata;

      if (PORT_REG) begin : g_port
        reg en_q;
        reg we_q;
        reg [AW-1:0] addr_q;
        reg [WIDTH-1:0] wdata_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            en_q <= 1'b0;
            we_q <= 1'b0;
          end else begin
            en_q <= ram_en;
            we_q <= ram_en && ram_we;
          end
        end

        always @(posedge clk) begin
          if (ram_en) addr_q <= ram_addr;
          if (ram_en && ram_we) wdata_q <= ram_wdata;
        end

        assign model_en = en_q;
        assign model_we = we_q;
        assign model_addr = addr_q;
        assign model_wdata = wdata_q;
      end else begin : g_direct
        assign model_en = ram_en;
        assign model_we = ram_we;
        assign model_addr = ram_addr;
        assign model_wdata = ram_wdata;
      end

      always @(posedge clk) begin
        if (model_en && model_we) mem[model_addr] <= model_wdata;
      end

      always @(posedge clk) begin
        if (model_en && !model_we) ram_rdata <= mem[model_addr];
      end
    end
  endgenerate

endmodule
