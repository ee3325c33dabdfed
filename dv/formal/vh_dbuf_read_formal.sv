// Line buffer read address: every copy is the address of the port the arbiter grants
`include "vh_widths.vh"

module vh_dbuf_read_formal (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 lld_dbuf_rd_valid,
    input wire [`VH_BUF_W-1:0] lld_dbuf_rd_buf,
    input wire                 lld_dbuf_rd_beat,
    input wire                 mem_dbuf_rd_valid,
    input wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    input wire                 mem_dbuf_rd_beat,
    input wire                 cmp_dbuf_rd_valid,
    input wire [`VH_TRK_W-1:0] cmp_dbuf_rd_trk,
    input wire                 cmp_dbuf_rd_beat,
    input wire                 amo_dbuf_rd_valid,
    input wire [`VH_TRK_W-1:0] amo_dbuf_rd_trk,
    input wire                 amo_dbuf_rd_beat,
    input wire                 mq_valid,
    input wire [          1:0] mq_level,
    input wire [          7:0] mq_head_addr,
    input wire [          7:0] mq_tail_addr
);

  wire [3:0] ready;

  /* verilator lint_off PINMISSING */
  vh_dbuf_read u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lld_dbuf_rd_valid(lld_dbuf_rd_valid),
      .lld_dbuf_rd_buf(lld_dbuf_rd_buf),
      .lld_dbuf_rd_beat(lld_dbuf_rd_beat),
      .mem_dbuf_rd_valid(mem_dbuf_rd_valid),
      .mem_dbuf_rd_buf(mem_dbuf_rd_buf),
      .mem_dbuf_rd_beat(mem_dbuf_rd_beat),
      .cmp_dbuf_rd_valid(cmp_dbuf_rd_valid),
      .cmp_dbuf_rd_trk(cmp_dbuf_rd_trk),
      .cmp_dbuf_rd_beat(cmp_dbuf_rd_beat),
      .amo_dbuf_rd_valid(amo_dbuf_rd_valid),
      .amo_dbuf_rd_trk(amo_dbuf_rd_trk),
      .amo_dbuf_rd_beat(amo_dbuf_rd_beat),
      .dbuf_lld_rd_ready(ready[0]),
      .dbuf_mem_rd_ready(ready[1]),
      .dbuf_cmp_rd_ready(ready[2]),
      .dbuf_amo_rd_ready(ready[3]),
      .amo_dbuf_wr_valid(1'b0),
      .wr_en(2'b00),
      .mq_valid(mq_valid),
      .mq_level(mq_level),
      .mq_head_addr(mq_head_addr),
      .mq_tail_addr(mq_tail_addr),
      .iq_pop(1'b0),
      .op_close_valid(1'b0)
  );
  /* verilator lint_on PINMISSING */

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  wire [7:0] granted_addr = ready[1] ? u_dut.mem_rd_addr : ready[2] ? u_dut.cmp_rd_addr :
      ready[3] ? u_dut.amo_rd_addr : u_dut.lld_rd_addr;

  always @(posedge clk) begin
    if (rst_n) begin
      a_addr_granted : assert (u_dut.rd_addr == granted_addr);
      a_addr_copies :
      assert (u_dut.ram_raddr[0] == u_dut.rd_addr && u_dut.ram_raddr[1] == u_dut.rd_addr);
      a_mask_copy : assert (u_dut.rd_mask == u_dut.u_rd_arb.arb_mask);
    end
  end

endmodule
