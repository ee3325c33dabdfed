// Fill engine of the LLC data array. One fill at a time fetches its two beats from the line
// buffer or the write queue, and each beat is coded and written to its bank three cycles after
// the source takes the request. The request is locked once shown, so it stays stable until
// taken, and a bank with a fill under way is not picked again until its last beat is written.
`include "vh_widths.vh"

module vh_lld_fill #(
    parameter SET_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Bank queue heads that hold a fill, bank 0 in the low bits
    input wire [            3:0] fill_head_ready,
    input wire [4*(SET_W+2)-1:0] fill_head_row,
    input wire [            3:0] fill_head_wq,
    input wire [4*`VH_BUF_W-1:0] fill_head_buf,

    // Sources
    input wire                  dbuf_lld_rd_ready,
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    input wire [ `VH_PSN_W-1:0] dbuf_rd_poison,
    input wire                  mem_lld_rd_ready,
    input wire [`VH_BEAT_W-1:0] mem_lld_rd_data,
    input wire [ `VH_PSN_W-1:0] mem_lld_rd_poison,

    output wire                     lld_dbuf_rd_valid,
    output wire [    `VH_BUF_W-1:0] lld_dbuf_rd_buf,
    output wire                     lld_dbuf_rd_beat,
    output wire                     lld_mem_rd_valid,
    output wire [`VH_WQ_SLOT_W-1:0] lld_mem_rd_slot,
    output wire                     lld_mem_rd_beat,

    // Bank writes
    output reg                   fill_write_valid,
    output reg [            1:0] fill_write_bank,
    output reg [      SET_W+2:0] fill_write_addr,
    output reg [`VH_BEAT_CW-1:0] fill_write_data,
    output reg                   fill_write_last,
    output reg                   lld_wr_done_valid,
    output reg [  `VH_BUF_W-1:0] lld_wr_done_buf
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_N = 4;
  localparam BANK_W = 2;
  localparam ROW_W = SET_W - BANK_W + VH_WAY_W;
  localparam ADDR_W = ROW_W + 1;

  reg [BANK_N-1:0] fill_fetch;
  reg fetch_lock;
  reg [BANK_W-1:0] fetch_lock_bank;
  reg fetch_lock_beat;

  // The arbiter's one-hot grant is not needed, only its index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANK_N-1:0] fill_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANK_W-1:0] fill_pick_idx;
  wire fill_any;
  vh_rr_arb #(
      .N(BANK_N)
  ) u_fill_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(fill_head_ready & ~fill_fetch),
      .arb_take(!fetch_lock),
      .arb_gnt(fill_gnt),
      .arb_gnt_idx(fill_pick_idx),
      .arb_any(fill_any)
  );

  wire fetch_valid = fetch_lock || fill_any;
  wire [BANK_W-1:0] fetch_bank = fetch_lock ? fetch_lock_bank : fill_pick_idx;
  wire fetch_beat = fetch_lock && fetch_lock_beat;
  wire fetch_from_wq = fill_head_wq[fetch_bank];
  wire [ROW_W-1:0] fetch_row = fill_head_row[fetch_bank*ROW_W+:ROW_W];
  wire [VH_BUF_W-1:0] fetch_buf = fill_head_buf[fetch_bank*VH_BUF_W+:VH_BUF_W];
  wire fetch_take = fetch_valid && (fetch_from_wq ? mem_lld_rd_ready : dbuf_lld_rd_ready);

  assign lld_dbuf_rd_valid = fetch_valid && !fetch_from_wq;
  assign lld_dbuf_rd_buf   = fetch_buf;
  assign lld_dbuf_rd_beat  = fetch_beat;
  assign lld_mem_rd_valid  = fetch_valid && fetch_from_wq;
  assign lld_mem_rd_slot   = fetch_buf[4:0];
  assign lld_mem_rd_beat   = fetch_beat;

  always @(posedge clk or negedge rst_n) begin : fetch_regs
    integer b;
    if (!rst_n) begin
      fetch_lock <= 1'b0;
      fetch_lock_bank <= {BANK_W{1'b0}};
      fetch_lock_beat <= 1'b0;
      for (b = 0; b < BANK_N; b = b + 1) fill_fetch[b] <= 1'b0;
    end else begin
      if (fetch_valid && !(fetch_take && fetch_beat)) begin
        fetch_lock <= 1'b1;
        fetch_lock_bank <= fetch_bank;
        fetch_lock_beat <= fetch_beat || fetch_take;
      end else if (fetch_take) begin
        fetch_lock <= 1'b0;
      end
      for (b = 0; b < BANK_N; b = b + 1) begin
        if (fetch_valid && !fetch_lock && (fill_pick_idx == b[BANK_W-1:0])) fill_fetch[b] <= 1'b1;
        else if (fill_write_valid && fill_write_last && (fill_write_bank == b[BANK_W-1:0]))
          fill_fetch[b] <= 1'b0;
      end
    end
  end

  // Fill data returns two cycles after the request is taken
  reg [1:0] fret_valid;
  reg [BANK_W-1:0] fret_bank[0:1];
  reg [ADDR_W-1:0] fret_addr[0:1];
  reg [1:0] fret_wq;
  reg [VH_BUF_W-1:0] fret_buf[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fret_valid <= 2'b00;
      fill_write_valid <= 1'b0;
      lld_wr_done_valid <= 1'b0;
    end else begin
      fret_valid <= {fret_valid[0], fetch_take};
      fill_write_valid <= fret_valid[1];
      lld_wr_done_valid <= fret_valid[1] && fret_addr[1][0] && !fret_wq[1];
    end
  end

  always @(posedge clk) begin
    fret_bank[0] <= fetch_bank;
    fret_addr[0] <= {fetch_row, fetch_beat};
    fret_wq[0] <= fetch_from_wq;
    fret_buf[0] <= fetch_buf;
    fret_bank[1] <= fret_bank[0];
    fret_addr[1] <= fret_addr[0];
    fret_wq[1] <= fret_wq[0];
    fret_buf[1] <= fret_buf[0];
    lld_wr_done_buf <= fret_buf[1];
  end

  // Fill encode
  wire [ VH_BEAT_W-1:0] fill_data = fret_wq[1] ? mem_lld_rd_data : dbuf_rd_data;
  wire [  VH_PSN_W-1:0] fill_poison = fret_wq[1] ? mem_lld_rd_poison : dbuf_rd_poison;
  wire [VH_BEAT_CW-1:0] fill_coded;

  vh_secded_beat_enc u_fill_enc (
      .beat_data_i  (fill_data),
      .beat_poison_i(fill_poison),
      .beat_coded_o (fill_coded)
  );

  always @(posedge clk) begin
    fill_write_bank <= fret_bank[1];
    fill_write_addr <= fret_addr[1];
    fill_write_data <= fill_coded;
    fill_write_last <= fret_addr[1][0];
  end


endmodule
