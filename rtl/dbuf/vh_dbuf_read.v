// Read side of the line buffers. One read per cycle from four ports, in round-robin order,
// answered a fixed two cycles later. The beat state is sampled with the RAM read, and the
// second cycle corrects both halves and merges writer bytes over fill bytes. The ALU port reads
// the operand store beside the beat.
`include "vh_widths.vh"

module vh_dbuf_read (
    input wire clk,
    input wire rst_n,

    // Read ports
    input  wire                 lld_dbuf_rd_valid,
    input  wire [`VH_BUF_W-1:0] lld_dbuf_rd_buf,
    input  wire                 lld_dbuf_rd_beat,
    input  wire                 mem_dbuf_rd_valid,
    input  wire [`VH_BUF_W-1:0] mem_dbuf_rd_buf,
    input  wire                 mem_dbuf_rd_beat,
    input  wire                 cmp_dbuf_rd_valid,
    input  wire [`VH_TRK_W-1:0] cmp_dbuf_rd_trk,
    input  wire                 cmp_dbuf_rd_beat,
    input  wire                 amo_dbuf_rd_valid,
    input  wire [`VH_TRK_W-1:0] amo_dbuf_rd_trk,
    input  wire                 amo_dbuf_rd_beat,
    output wire                 dbuf_lld_rd_ready,
    output wire                 dbuf_mem_rd_ready,
    output wire                 dbuf_cmp_rd_ready,
    output wire                 dbuf_amo_rd_ready,

    // ALU write still to be placed
    input wire                 amo_dbuf_wr_valid,
    input wire [`VH_TRK_W-1:0] amo_dbuf_wr_trk,
    input wire                 amo_dbuf_wr_beat,

    // Write ports of the two halves, beat state and queued memory beats
    input wire [               1:0] wr_en,
    input wire [              15:0] wr_addr,
    input wire [2*`VH_BBEAT_CW-1:0] wr_code,
    input wire [   2*`VH_BUF_N-1:0] bs_wr,
    input wire [   2*`VH_BUF_N-1:0] bs_wr_half,
    input wire [   2*`VH_BUF_N-1:0] bs_wr_full,
    input wire [   2*`VH_BUF_N-1:0] bs_fill,
    input wire [   2*`VH_BUF_N-1:0] bs_fill_half,
    input wire [   2*`VH_BUF_N-1:0] bs_wr_psn,
    input wire [   2*`VH_BUF_N-1:0] bs_fill_psn,
    input wire                      mq_valid,
    input wire [               1:0] mq_level,
    input wire [               7:0] mq_head_addr,
    input wire [               7:0] mq_tail_addr,

    // Operand writes from the inbound queue, and operand closes
    input wire                     iq_pop,
    input wire                     iq_arm_kept,
    input wire [              1:0] iq_wkind,
    input wire [    `VH_TRK_W-1:0] iq_opnd_trk,
    input wire [2*`VH_CHUNK_W-1:0] iq_opnd_data,
    input wire [              1:0] iq_opnd_poison,
    input wire                     op_close_valid,
    input wire [    `VH_TRK_W-1:0] trk_dbuf_close_trk,

    // Read data
    output reg [   `VH_BEAT_W-1:0] dbuf_rd_data,
    output reg [     `VH_BE_W-1:0] dbuf_rd_be,
    output reg [    `VH_PSN_W-1:0] dbuf_rd_poison,
    output reg                     dbuf_lld_rd_rvalid,
    output reg                     dbuf_mem_rd_rvalid,
    output reg                     dbuf_cmp_rd_rvalid,
    output reg                     dbuf_amo_rd_rvalid,
    output reg [2*`VH_CHUNK_W-1:0] dbuf_amo_opnd_data,
    output reg [              1:0] dbuf_amo_opnd_poison,

    // ECC events
    output wire                     ev_ue,
    output wire                     ev_ce,
    output wire [`VH_EV_INFO_W-1:0] ev_ue_info,
    output wire [`VH_EV_INFO_W-1:0] ev_ce_info
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_dbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Memory reports a fill done once its last beat is in the buffer's memory queue, so a read of
  // a beat that still has a memory beat queued waits until that beat is written
  wire [BA_W-1:0] lld_rd_addr = {lld_dbuf_rd_buf, lld_dbuf_rd_beat};
  wire [BA_W-1:0] mem_rd_addr = {mem_dbuf_rd_buf, mem_dbuf_rd_beat};
  wire [BA_W-1:0] cmp_rd_addr = {1'b0, cmp_dbuf_rd_trk, cmp_dbuf_rd_beat};
  wire [BA_W-1:0] amo_rd_addr = {1'b0, amo_dbuf_rd_trk, amo_dbuf_rd_beat};
  wire mq_two = (mq_level == 2'd2);

  // The ALU reports an operation done before its write is placed, so a read of that beat
  // waits for the write in the same way
  wire [BA_W-1:0] alu_wr_addr = {1'b0, amo_dbuf_wr_trk, amo_dbuf_wr_beat};
  wire lld_rd_wait = (mq_valid && (mq_head_addr == lld_rd_addr)) ||
      (mq_two && (mq_tail_addr == lld_rd_addr)) ||
      (amo_dbuf_wr_valid && (alu_wr_addr == lld_rd_addr));
  wire mem_rd_wait = (mq_valid && (mq_head_addr == mem_rd_addr)) ||
      (mq_two && (mq_tail_addr == mem_rd_addr)) ||
      (amo_dbuf_wr_valid && (alu_wr_addr == mem_rd_addr));
  wire cmp_rd_wait = (mq_valid && (mq_head_addr == cmp_rd_addr)) ||
      (mq_two && (mq_tail_addr == cmp_rd_addr)) ||
      (amo_dbuf_wr_valid && (alu_wr_addr == cmp_rd_addr));
  wire amo_rd_wait = (mq_valid && (mq_head_addr == amo_rd_addr)) ||
      (mq_two && (mq_tail_addr == amo_rd_addr));

  // Read port arbitration: LLC fills, memory writes, CompData, ALU
  wire [3:0] rd_req = {
    amo_dbuf_rd_valid && !amo_rd_wait,
    cmp_dbuf_rd_valid && !cmp_rd_wait,
    mem_dbuf_rd_valid && !mem_rd_wait,
    lld_dbuf_rd_valid && !lld_rd_wait
  };
  wire [3:0] rd_gnt;
  wire rd_any;

  /* verilator lint_off PINCONNECTEMPTY */
  vh_rr_arb #(
      .N(4)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(rd_req),
      .arb_take(rd_any),
      .arb_gnt(rd_gnt),
      .arb_gnt_idx(),
      .arb_any(rd_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dbuf_lld_rd_ready = rd_gnt[0];
  assign dbuf_mem_rd_ready = rd_gnt[1];
  assign dbuf_cmp_rd_ready = rd_gnt[2];
  assign dbuf_amo_rd_ready = rd_gnt[3];

  // Read address. The LLC request arrives late, so the other three ports are picked without
  // it from a copy of the arbiter's mask, and the LLC request only chooses between that pick
  // and the LLC address in the last gate. That gate has one copy per RAM half and one for the
  // beat state lookups. With no request the address is the LLC one.
  reg [3:0] rd_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_mask <= 4'b1111;
    else if (rd_any) rd_mask <= ~((rd_gnt << 1) - 1'b1);
  end

  wire [3:1] other_req = rd_req[3:1];
  wire [3:1] other_req_hi = other_req & rd_mask[3:1];
  wire [3:1] other_src = (|other_req_hi) ? other_req_hi : other_req;
  wire [3:1] other_gnt = other_src & ~(other_src - 1'b1);
  wire [BA_W-1:0] other_addr = ({BA_W{other_gnt[1]}} & mem_rd_addr) |
      ({BA_W{other_gnt[2]}} & cmp_rd_addr) | ({BA_W{other_gnt[3]}} & amo_rd_addr) |
      ({BA_W{~|other_req}} & lld_rd_addr);
  wire rd_pick_lld = rd_req[0] && (rd_mask[0] || ~|other_req_hi);

  wire [BA_W-1:0] rd_addr;
  wire [BA_W-1:0] ram_raddr[0:1];

  vh_dbuf_read_addr #(
      .AW(BA_W)
  ) u_addr_state (
      .pick_lld  (rd_pick_lld),
      .lld_addr  (lld_rd_addr),
      .other_addr(other_addr),
      .addr      (rd_addr)
  );

  // Halves
  wire [VH_BBEAT_CW-1:0] ram_rcode[0:1];

  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      vh_dbuf_read_addr #(
          .AW(BA_W)
      ) u_addr (
          .pick_lld  (rd_pick_lld),
          .lld_addr  (lld_rd_addr),
          .other_addr(other_addr),
          .addr      (ram_raddr[gh])
      );

      vh_ram_1r1w #(
          .DEPTH(BEAT_N),
          .WIDTH(VH_BBEAT_CW)
      ) u_ram (
          .clk(clk),
          .ram_re(rd_any),
          .ram_raddr(ram_raddr[gh]),
          .ram_rdata(ram_rcode[gh]),
          .ram_we(wr_en[gh]),
          .ram_waddr(wr_addr[gh*BA_W+:BA_W]),
          .ram_wdata(wr_code[gh*VH_BBEAT_CW+:VH_BBEAT_CW])
      );
    end
  endgenerate

  // Operand store, written from the inbound queue
  wire [2*OCODE_W-1:0] op_wcode;
  wire [2*OCODE_W-1:0] op_rcode;
  wire op_we = iq_pop && iq_arm_kept && (iq_wkind == WK_OPND);

  // An operand closed as missing reads poisoned until one is written
  wire [VH_TRK_N-1:0] op_written = op_we ? trk_dec(iq_opnd_trk) : {VH_TRK_N{1'b0}};
  reg [VH_TRK_N-1:0] op_psn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_psn <= {VH_TRK_N{1'b0}};
    else
      op_psn <= (op_psn & ~op_written[VH_TRK_N-1:0]) | (op_close_valid ? trk_dec(
          trk_dbuf_close_trk
      ) : {VH_TRK_N{1'b0}});
  end

  genvar gc;
  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_op_enc
      wire [ OWORD_W-1:0] word = {iq_opnd_poison[gc], iq_opnd_data[gc*VH_CHUNK_W+:VH_CHUNK_W]};
      wire [VH_ECC_W-1:0] check;
      vh_secded_enc #(
          .DW(OWORD_W),
          .CW(VH_ECC_W)
      ) u_enc (
          .enc_data_i (word),
          .enc_check_o(check)
      );
      assign op_wcode[gc*OCODE_W+:OCODE_W] = {check, word};
    end
  endgenerate

  vh_ram_1r1w #(
      .DEPTH(VH_TRK_N),
      .WIDTH(2 * OCODE_W)
  ) u_opnd_ram (
      .clk(clk),
      .ram_re(rd_gnt[3]),
      .ram_raddr(amo_dbuf_rd_trk),
      .ram_rdata(op_rcode),
      .ram_we(op_we),
      .ram_waddr(iq_opnd_trk),
      .ram_wdata(op_wcode)
  );

  // Read stage 1: the beat state is sampled with the RAM read so both see the same writes
  reg r1_valid;
  reg [3:0] r1_who;
  reg [BA_W-1:0] r1_addr;
  reg r1_wr;
  reg r1_wr_half;
  reg r1_wr_full;
  reg r1_fill;
  reg r1_fill_half;
  reg r1_wr_psn;
  reg r1_fill_psn;
  reg r1_op_psn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_who   <= 4'd0;
    end else begin
      r1_valid <= rd_any;
      r1_who   <= rd_gnt;
    end
  end

  always @(posedge clk) begin
    r1_addr      <= rd_addr;
    r1_wr        <= bs_wr[rd_addr];
    r1_wr_half   <= bs_wr_half[rd_addr];
    r1_wr_full   <= bs_wr_full[rd_addr];
    r1_fill      <= bs_fill[rd_addr];
    r1_fill_half <= bs_fill_half[rd_addr];
    r1_wr_psn    <= bs_wr_psn[rd_addr];
    r1_fill_psn  <= bs_fill_psn[rd_addr];
    r1_op_psn    <= op_psn[amo_dbuf_rd_trk];
  end

  // Correct and merge
  wire use_wr = r1_wr;
  wire use_fill = r1_fill && !(r1_wr && r1_wr_full);
  wire [VH_BEAT_W-1:0] mg_data;
  wire [VH_BE_W-1:0] mg_be;
  wire [VH_PSN_W-1:0] mg_poison;
  wire [VH_CHUNK_N-1:0] mg_ce;
  wire [VH_CHUNK_N-1:0] mg_ue;

  vh_dbuf_merge u_merge (
      .mg_code0(ram_rcode[0]),
      .mg_code1(ram_rcode[1]),
      .mg_use_wr(use_wr),
      .mg_wr_half(r1_wr_half),
      .mg_use_fill(use_fill),
      .mg_fill_half(r1_fill_half),
      .mg_wr_psn(r1_wr_psn),
      .mg_fill_psn(r1_fill_psn),
      .mg_data(mg_data),
      .mg_be(mg_be),
      .mg_poison(mg_poison),
      .mg_ce(mg_ce),
      .mg_ue(mg_ue)
  );

  // Operand correction
  wire [OWORD_W-1:0] op_word[0:1];
  wire [1:0] op_ce;
  wire [1:0] op_ue;

  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_op_dec
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VH_ECC_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */
      vh_secded_dec #(
          .DW(OWORD_W),
          .CW(VH_ECC_W)
      ) u_dec (
          .dec_data_i    (op_rcode[gc*OCODE_W+:OWORD_W]),
          .dec_check_i   (op_rcode[gc*OCODE_W+OWORD_W+:VH_ECC_W]),
          .dec_data_o    (op_word[gc]),
          .dec_ce_o      (op_ce[gc]),
          .dec_ue_o      (op_ue[gc]),
          .dec_syndrome_o(syndrome)
      );
    end
  endgenerate

  // Read stage 2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_lld_rd_rvalid <= 1'b0;
      dbuf_mem_rd_rvalid <= 1'b0;
      dbuf_cmp_rd_rvalid <= 1'b0;
      dbuf_amo_rd_rvalid <= 1'b0;
    end else begin
      dbuf_lld_rd_rvalid <= r1_valid && r1_who[0];
      dbuf_mem_rd_rvalid <= r1_valid && r1_who[1];
      dbuf_cmp_rd_rvalid <= r1_valid && r1_who[2];
      dbuf_amo_rd_rvalid <= r1_valid && r1_who[3];
    end
  end

  always @(posedge clk) begin
    dbuf_rd_data <= mg_data;
    dbuf_rd_be <= mg_be;
    dbuf_rd_poison <= mg_poison;
    dbuf_amo_opnd_data <= {op_word[1][VH_CHUNK_W-1:0], op_word[0][VH_CHUNK_W-1:0]};
    dbuf_amo_opnd_poison <= {
      op_word[1][VH_CHUNK_W] | op_ue[1] | r1_op_psn, op_word[0][VH_CHUNK_W] | op_ue[0] | r1_op_psn
    };
  end

  // ECC events
  wire r1_op_read = r1_valid && r1_who[3];
  assign ev_ue = r1_valid && ((|mg_ue) || (r1_op_read && (|op_ue)));
  assign ev_ce = r1_valid && ((|mg_ce) || (r1_op_read && (|op_ce)));
  wire [VH_CHUNK_N-1:0] ev_ue_mask = mg_ue | {2'b00, r1_op_read ? op_ue : 2'b00};
  wire [VH_CHUNK_N-1:0] ev_ce_mask = mg_ce | {2'b00, r1_op_read ? op_ce : 2'b00};

  assign ev_ue_info = {3'd0, r1_op_read, r1_addr, ev_ue_mask};
  assign ev_ce_info = {3'd0, r1_op_read, r1_addr, ev_ce_mask};

endmodule
