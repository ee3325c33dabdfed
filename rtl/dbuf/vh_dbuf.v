// Line buffers: two beats for each of the 64 trackers and 8 back-invalidation entries, held
// in two 1R1W halves so that two writes can land per cycle. Writer data (with strobes) and
// fill data of a beat live in opposite halves, and a read merges them byte by byte, so a
// partial write never needs a read-modify-write. Inbound DAT and LLC returns are never
// refused; memory returns and ALU writes wait when both halves are taken.
module vh_dbuf (
    clk,
    rst_n,
    ing_dat_valid,
    ing_dat_flit,
    trk_dbuf_arm_valid,
    trk_dbuf_arm_trk,
    trk_dbuf_arm_gen,
    trk_dbuf_arm_kind,
    trk_dbuf_clr_valid,
    trk_dbuf_clr_trk,
    sf_dbuf_arm_valid,
    sf_dbuf_arm_bi,
    sf_dbuf_arm_gen,
    trk_dbuf_close_valid,
    trk_dbuf_close_trk,
    sf_dbuf_close_valid,
    sf_dbuf_close_bi,
    dir_p4_mem_rd_valid,
    dir_p4_mem_rd_trk,
    dir_p4_mem_rd_dst,
    trk_mem_detach_valid,
    trk_mem_detach_trk,
    lld_rtn_valid,
    lld_rtn_dst,
    lld_rtn_idx,
    lld_rtn_beat,
    lld_rtn_last,
    lld_rtn_data,
    lld_rtn_poison,
    mem_rtn_valid,
    mem_rtn_dst,
    mem_rtn_trk,
    mem_rtn_beat,
    mem_rtn_last,
    mem_rtn_data,
    mem_rtn_poison,
    lld_dbuf_rd_valid,
    lld_dbuf_rd_buf,
    lld_dbuf_rd_beat,
    mem_dbuf_rd_valid,
    mem_dbuf_rd_buf,
    mem_dbuf_rd_beat,
    cmp_dbuf_rd_valid,
    cmp_dbuf_rd_trk,
    cmp_dbuf_rd_beat,
    amo_dbuf_rd_valid,
    amo_dbuf_rd_trk,
    amo_dbuf_rd_beat,
    amo_dbuf_wr_valid,
    amo_dbuf_wr_trk,
    amo_dbuf_wr_beat,
    amo_dbuf_wr_data,
    amo_dbuf_wr_poison,
    dbuf_trk_done_valid,
    dbuf_trk_done_trk,
    dbuf_trk_done_inval,
    dbuf_trk_done_pdirty,
    dbuf_trk_done_poison,
    dbuf_sf_done_valid,
    dbuf_sf_done_bi,
    dbuf_sf_done_pdirty,
    dbuf_mem_rtn_ready,
    dbuf_lld_rd_ready,
    dbuf_mem_rd_ready,
    dbuf_cmp_rd_ready,
    dbuf_amo_rd_ready,
    dbuf_amo_wr_ready,
    dbuf_rd_data,
    dbuf_rd_be,
    dbuf_rd_poison,
    dbuf_lld_rd_rvalid,
    dbuf_mem_rd_rvalid,
    dbuf_cmp_rd_rvalid,
    dbuf_amo_rd_rvalid,
    dbuf_amo_opnd_data,
    dbuf_amo_opnd_poison,
    dbuf_ev_valid,
    dbuf_ev_class,
    dbuf_ev_addr,
    dbuf_ev_node,
    dbuf_ev_info,
    dbuf_ev_cnt
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  input wire clk;
  input wire rst_n;
  input wire ing_dat_valid;
  // Target, response and error fields of inbound data are not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VH_DAT_W-1:0] ing_dat_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire trk_dbuf_arm_valid;
  input wire [VH_TRK_W-1:0] trk_dbuf_arm_trk;
  input wire [VH_GEN_W-1:0] trk_dbuf_arm_gen;
  input wire [1:0] trk_dbuf_arm_kind;
  input wire trk_dbuf_clr_valid;
  input wire [VH_TRK_W-1:0] trk_dbuf_clr_trk;
  input wire sf_dbuf_arm_valid;
  input wire [VH_BI_W-1:0] sf_dbuf_arm_bi;
  input wire [VH_GEN_W-1:0] sf_dbuf_arm_gen;
  input wire trk_dbuf_close_valid;
  input wire [VH_TRK_W-1:0] trk_dbuf_close_trk;
  input wire sf_dbuf_close_valid;
  input wire [VH_BI_W-1:0] sf_dbuf_close_bi;
  input wire dir_p4_mem_rd_valid;
  input wire [VH_TRK_W-1:0] dir_p4_mem_rd_trk;
  input wire [VH_DST_W-1:0] dir_p4_mem_rd_dst;
  input wire trk_mem_detach_valid;
  input wire [VH_TRK_W-1:0] trk_mem_detach_trk;
  input wire lld_rtn_valid;
  input wire [VH_DST_W-1:0] lld_rtn_dst;
  input wire [VH_BUF_W-1:0] lld_rtn_idx;
  input wire lld_rtn_beat;
  // Beats carry their own beat number, so the last flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire lld_rtn_last;
  input wire mem_rtn_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VH_BEAT_W-1:0] lld_rtn_data;
  input wire [VH_PSN_W-1:0] lld_rtn_poison;
  input wire mem_rtn_valid;
  input wire [VH_DST_W-1:0] mem_rtn_dst;
  input wire [VH_TRK_W-1:0] mem_rtn_trk;
  input wire mem_rtn_beat;
  input wire [VH_BEAT_W-1:0] mem_rtn_data;
  input wire [VH_PSN_W-1:0] mem_rtn_poison;
  input wire lld_dbuf_rd_valid;
  input wire [VH_BUF_W-1:0] lld_dbuf_rd_buf;
  input wire lld_dbuf_rd_beat;
  input wire mem_dbuf_rd_valid;
  input wire [VH_BUF_W-1:0] mem_dbuf_rd_buf;
  input wire mem_dbuf_rd_beat;
  input wire cmp_dbuf_rd_valid;
  input wire [VH_TRK_W-1:0] cmp_dbuf_rd_trk;
  input wire cmp_dbuf_rd_beat;
  input wire amo_dbuf_rd_valid;
  input wire [VH_TRK_W-1:0] amo_dbuf_rd_trk;
  input wire amo_dbuf_rd_beat;
  input wire amo_dbuf_wr_valid;
  input wire [VH_TRK_W-1:0] amo_dbuf_wr_trk;
  input wire amo_dbuf_wr_beat;
  input wire [VH_BEAT_W-1:0] amo_dbuf_wr_data;
  input wire [VH_PSN_W-1:0] amo_dbuf_wr_poison;
  output reg dbuf_trk_done_valid;
  output reg [VH_TRK_W-1:0] dbuf_trk_done_trk;
  output reg dbuf_trk_done_inval;
  output reg dbuf_trk_done_pdirty;
  output reg dbuf_trk_done_poison;
  output reg dbuf_sf_done_valid;
  output reg [VH_BI_W-1:0] dbuf_sf_done_bi;
  output reg dbuf_sf_done_pdirty;
  output wire dbuf_mem_rtn_ready;
  output wire dbuf_lld_rd_ready;
  output wire dbuf_mem_rd_ready;
  output wire dbuf_cmp_rd_ready;
  output wire dbuf_amo_rd_ready;
  output wire dbuf_amo_wr_ready;
  output reg [VH_BEAT_W-1:0] dbuf_rd_data;
  output reg [VH_BE_W-1:0] dbuf_rd_be;
  output reg [VH_PSN_W-1:0] dbuf_rd_poison;
  output reg dbuf_lld_rd_rvalid;
  output reg dbuf_mem_rd_rvalid;
  output reg dbuf_cmp_rd_rvalid;
  output reg dbuf_amo_rd_rvalid;
  output reg [2*VH_CHUNK_W-1:0] dbuf_amo_opnd_data;
  output reg [1:0] dbuf_amo_opnd_poison;
  output reg dbuf_ev_valid;
  output reg [VH_EV_W-1:0] dbuf_ev_class;
  output reg [VH_PA_W-1:0] dbuf_ev_addr;
  output reg [VH_NODE_W-1:0] dbuf_ev_node;
  output reg [VH_EV_INFO_W-1:0] dbuf_ev_info;
  output reg [VH_EV_N-1:0] dbuf_ev_cnt;

  // Beat address is {buffer, beat}
  localparam BEAT_N = 2 * VH_BUF_N;
  localparam BA_W = VH_BUF_W + 1;
  localparam BYTE_N = VH_CHUNK_W / 8;
  // Chunk word: {strobes, poison, data}
  localparam CWORD_W = VH_CHUNK_W + 1 + BYTE_N;
  localparam CCODE_W = CWORD_W + VH_ECC_W;
  // Operand word: {poison, data}
  localparam OWORD_W = VH_CHUNK_W + 1;
  localparam OCODE_W = OWORD_W + VH_ECC_W;

  // Arm kinds
  localparam ARM_NONE = 2'd0;
  localparam ARM_WR_LINE = 2'd1;
  localparam ARM_WR_OPND = 2'd2;
  localparam ARM_SNP_LINE = 2'd3;

  // Write kinds
  localparam WK_WRITER = 2'd0;
  localparam WK_FILL = 2'd1;
  localparam WK_OPND = 2'd2;
  localparam WK_ALU = 2'd3;

  // Write candidates, highest priority first. Memory returns and ALU writes share the last
  // one, and an ALU write waits while a memory return is queued.
  localparam CAND_N = 3;
  localparam C_LLD = 0;
  localparam C_ING = 1;
  localparam C_MEM = 2;

  // One-hot decoders of buffer and beat addresses, built from two small decoders each
  function automatic [VH_BUF_N-1:0] buf_dec;
    input [VH_BUF_W-1:0] idx;
    reg [7:0] low;
    reg [15:0] high;
    integer k;
    begin
      low  = 8'd1 << idx[2:0];
      high = 16'd1 << idx[VH_BUF_W-1:3];
      for (k = 0; k < VH_BUF_N; k = k + 1) buf_dec[k] = low[k&7] & high[k>>3];
    end
  endfunction

  function automatic [VH_TRK_N-1:0] trk_dec;
    input [VH_TRK_W-1:0] idx;
    reg [7:0] low;
    reg [7:0] high;
    integer k;
    begin
      low  = 8'd1 << idx[2:0];
      high = 8'd1 << idx[VH_TRK_W-1:3];
      for (k = 0; k < VH_TRK_N; k = k + 1) trk_dec[k] = low[k&7] & high[k>>3];
    end
  endfunction

  function automatic [2*VH_BUF_N-1:0] beat_dec;
    input [VH_BUF_W:0] addr;
    reg [15:0] low;
    reg [15:0] high;
    integer k;
    begin
      low  = 16'd1 << addr[3:0];
      high = 16'd1 << addr[VH_BUF_W:4];
      for (k = 0; k < 2 * VH_BUF_N; k = k + 1) beat_dec[k] = low[k&15] & high[k>>4];
    end
  endfunction

  // Inbound DAT decode
  wire [VH_DAT_OPC_W-1:0] in_opc = ing_dat_flit[VH_DAT_OPC_LSB+:VH_DAT_OPC_W];
  wire [VH_HTID_W-1:0] in_htid = ing_dat_flit[VH_DAT_HTID_LSB+:VH_HTID_W];
  wire in_bi = in_htid[VH_HTID_BI_BIT];
  wire [VH_GEN_W-1:0] in_gen = in_htid[VH_HTID_GEN_LSB+:VH_GEN_W];
  wire [VH_TRK_W-1:0] in_idx = in_htid[VH_TRK_W-1:0];
  wire in_beat = ing_dat_flit[VH_DAT_BEAT_BIT];
  wire [VH_BE_W-1:0] in_be = ing_dat_flit[VH_DAT_BE_LSB+:VH_BE_W];
  wire [VH_PSN_W-1:0] in_poison = ing_dat_flit[VH_DAT_PSN_LSB+:VH_PSN_W];
  wire [VH_BEAT_W-1:0] in_data = ing_dat_flit[VH_DAT_DATA_LSB+:VH_BEAT_W];
  wire in_inval = ing_dat_flit[VH_DAT_INVAL_BIT];
  wire in_pdirty = ing_dat_flit[VH_DAT_PDIRTY_BIT];
  wire [VH_NODE_W-1:0] in_src = ing_dat_flit[VH_DAT_SRC_LSB+:VH_NODE_W];
  wire [VH_BUF_W-1:0] in_buf = in_bi ? {1'b1, {(VH_BUF_W - 1 - VH_BI_W) {1'b0}}, in_idx[VH_BI_W-1:0]} :
      {1'b0, in_idx};
  wire in_idx_ok = !in_bi || (in_idx[VH_TRK_W-1:VH_BI_W] == {(VH_TRK_W - VH_BI_W) {1'b0}});

  // Arm state per buffer. WrData (a line or an operand) and SnpData are armed apart, so a
  // tracker can expect both at once (an atomic operand with snooped data, or a partial write
  // whose dirty owner returns its line).
  reg [1:0] wa_kind[0:VH_BUF_N-1];
  reg [VH_GEN_W-1:0] wa_gen[0:VH_BUF_N-1];
  reg [1:0] wa_rcv[0:VH_BUF_N-1];
  reg wa_inval[0:VH_BUF_N-1];
  reg wa_pdirty[0:VH_BUF_N-1];
  reg wa_poison[0:VH_BUF_N-1];
  reg sa_on[0:VH_BUF_N-1];
  reg [VH_GEN_W-1:0] sa_gen[0:VH_BUF_N-1];
  reg [1:0] sa_rcv[0:VH_BUF_N-1];
  reg sa_pdirty[0:VH_BUF_N-1];
  reg sa_poison[0:VH_BUF_N-1];

  wire in_is_wr = (in_opc == VH_DAT_WR_DATA);
  wire in_is_snp = (in_opc == VH_DAT_SNP_DATA);
  wire [1:0] in_wa_kind = wa_kind[in_buf];
  wire in_armed = in_is_wr ? (in_wa_kind != ARM_NONE) : (in_is_snp && sa_on[in_buf]);
  wire [VH_GEN_W-1:0] in_arm_gen = in_is_wr ? wa_gen[in_buf] : sa_gen[in_buf];
  wire [1:0] in_rcv = in_is_wr ? wa_rcv[in_buf] : sa_rcv[in_buf];
  wire [1:0] in_beat_bit = in_beat ? 2'b10 : 2'b01;
  wire [1:0] in_expect = (in_is_wr && in_wa_kind == ARM_WR_OPND) ? 2'b01 : 2'b11;
  wire in_accept = ing_dat_valid && in_idx_ok && in_armed && (in_arm_gen == in_gen) &&
      ((in_beat_bit & in_expect) != 2'b00) && ((in_beat_bit & in_rcv) == 2'b00);
  wire in_stray = ing_dat_valid && !in_accept;
  wire in_last = ((in_rcv | in_beat_bit) == in_expect);
  wire [1:0] in_wkind = in_is_snp ? WK_FILL : (in_wa_kind == ARM_WR_OPND) ? WK_OPND : WK_WRITER;

  wire [VH_BUF_W-1:0] trk_arm_buf = {1'b0, trk_dbuf_arm_trk};
  wire [VH_BUF_W-1:0] trk_clr_buf = {1'b0, trk_dbuf_clr_trk};
  wire [VH_BUF_W-1:0] sf_arm_buf = VH_BUF_BI_BASE[VH_BUF_W-1:0] + {4'd0, sf_dbuf_arm_bi};
  wire trk_arm_wr = (trk_dbuf_arm_kind == ARM_WR_LINE) || (trk_dbuf_arm_kind == ARM_WR_OPND);
  wire trk_arm_snp = (trk_dbuf_arm_kind == ARM_SNP_LINE);

  // Buffers whose WrData or SnpData arm is replaced or dropped this cycle
  wire [VH_BUF_N-1:0] trk_arm_dec = trk_dbuf_arm_valid ? buf_dec(trk_arm_buf) : {VH_BUF_N{1'b0}};
  wire [VH_BUF_N-1:0] sf_arm_dec = sf_dbuf_arm_valid ? buf_dec(sf_arm_buf) : {VH_BUF_N{1'b0}};
  wire [VH_BUF_N-1:0] clr_dec = (trk_dbuf_clr_valid ? buf_dec(
      trk_clr_buf
  ) : {VH_BUF_N{1'b0}}) | sf_arm_dec;
  wire [VH_BUF_N-1:0] in_dec = in_accept ? buf_dec(in_buf) : {VH_BUF_N{1'b0}};
  wire [VH_BUF_N-1:0] wr_reset = clr_dec | (trk_arm_snp ? {VH_BUF_N{1'b0}} : trk_arm_dec);
  wire [VH_BUF_N-1:0] snp_reset = clr_dec | (trk_arm_wr ? {VH_BUF_N{1'b0}} : trk_arm_dec);

  // Close. Every beat the writer has not sent is marked missing and the arm stops taking
  // beats. A beat accepted in the close cycle counts as received.
  wire [VH_BUF_W-1:0] trk_close_buf = {1'b0, trk_dbuf_close_trk};
  wire [VH_BUF_W-1:0] sf_close_buf = VH_BUF_BI_BASE[VH_BUF_W-1:0] + {4'd0, sf_dbuf_close_bi};
  wire [1:0] in_beat_got = in_accept ? in_beat_bit : 2'b00;

  wire [1:0] cw_kind = wa_kind[trk_close_buf];
  wire [1:0] cw_rcv = wa_rcv[trk_close_buf] |
      ((in_is_wr && in_buf == trk_close_buf) ? in_beat_got : 2'b00);
  wire [1:0] cw_expect = (cw_kind == ARM_WR_OPND) ? 2'b01 : 2'b11;
  wire [1:0] cw_miss = (cw_kind == ARM_NONE) ? 2'b00 : (cw_expect & ~cw_rcv);
  wire cw_close = trk_dbuf_close_valid && (cw_miss != 2'b00) && !wr_reset[trk_close_buf];
  wire cw_line = (cw_kind == ARM_WR_LINE);

  wire [1:0] cs_rcv = sa_rcv[trk_close_buf] |
      ((in_is_snp && in_buf == trk_close_buf) ? in_beat_got : 2'b00);
  wire [1:0] cs_miss = sa_on[trk_close_buf] ? ~cs_rcv : 2'b00;
  wire cs_close = trk_dbuf_close_valid && (cs_miss != 2'b00) && !snp_reset[trk_close_buf];

  wire [1:0] bc_rcv = sa_rcv[sf_close_buf] |
      ((in_is_snp && in_buf == sf_close_buf) ? in_beat_got : 2'b00);
  wire [1:0] bc_miss = sa_on[sf_close_buf] ? ~bc_rcv : 2'b00;
  wire bc_close = sf_dbuf_close_valid && (bc_miss != 2'b00) && !snp_reset[sf_close_buf];

  wire [VH_BUF_N-1:0] trk_close_dec = buf_dec(trk_close_buf);
  wire [VH_BUF_N-1:0] sf_close_dec = buf_dec(sf_close_buf);
  wire [VH_BUF_N-1:0] wr_close = cw_close ? trk_close_dec : {VH_BUF_N{1'b0}};
  wire [VH_BUF_N-1:0] snp_close = (cs_close ? trk_close_dec : {VH_BUF_N{1'b0}}) |
      (bc_close ? sf_close_dec : {VH_BUF_N{1'b0}});

  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < VH_BUF_N; b = b + 1) begin
        wa_kind[b]   <= ARM_NONE;
        wa_gen[b]    <= {VH_GEN_W{1'b0}};
        wa_rcv[b]    <= 2'b00;
        wa_inval[b]  <= 1'b0;
        wa_pdirty[b] <= 1'b0;
        wa_poison[b] <= 1'b0;
        sa_on[b]     <= 1'b0;
        sa_gen[b]    <= {VH_GEN_W{1'b0}};
        sa_rcv[b]    <= 2'b00;
        sa_pdirty[b] <= 1'b0;
        sa_poison[b] <= 1'b0;
      end
    end else begin
      for (b = 0; b < VH_BUF_N; b = b + 1) begin
        // WrData arm
        if (trk_arm_dec[b] && trk_arm_wr) begin
          wa_kind[b]   <= trk_dbuf_arm_kind;
          wa_gen[b]    <= trk_dbuf_arm_gen;
          wa_rcv[b]    <= 2'b00;
          wa_inval[b]  <= 1'b0;
          wa_pdirty[b] <= 1'b0;
          wa_poison[b] <= 1'b0;
        end else if (wr_reset[b]) begin
          wa_kind[b] <= ARM_NONE;
        end else if (in_dec[b] && in_is_wr) begin
          wa_rcv[b]    <= wa_rcv[b] | in_beat_bit | (wr_close[b] ? cw_miss : 2'b00);
          wa_inval[b]  <= wa_inval[b] | in_inval;
          wa_pdirty[b] <= wa_pdirty[b] | in_pdirty;
          wa_poison[b] <= wa_poison[b] | (|in_poison) | wr_close[b];
        end else if (wr_close[b]) begin
          wa_rcv[b]    <= wa_rcv[b] | cw_miss;
          wa_poison[b] <= 1'b1;
        end

        // SnpData arm
        if ((trk_arm_dec[b] && trk_arm_snp) || sf_arm_dec[b]) begin
          sa_on[b] <= 1'b1;
          sa_gen[b] <= sf_arm_dec[b] ? sf_dbuf_arm_gen : trk_dbuf_arm_gen;
          sa_rcv[b] <= 2'b00;
          sa_pdirty[b] <= 1'b0;
          sa_poison[b] <= 1'b0;
        end else if (snp_reset[b]) begin
          sa_on[b] <= 1'b0;
        end else if (in_dec[b] && in_is_snp) begin
          sa_rcv[b]    <= snp_close[b] ? 2'b11 : (sa_rcv[b] | in_beat_bit);
          sa_pdirty[b] <= sa_pdirty[b] | in_pdirty;
          sa_poison[b] <= sa_poison[b] | (|in_poison) | snp_close[b];
        end else if (snp_close[b]) begin
          sa_rcv[b]    <= 2'b11;
          sa_poison[b] <= 1'b1;
        end
      end
    end
  end

  // Inbound queue; it only fills when both halves are taken by constrained writes
  localparam IQ_W = VH_NODE_W + VH_GEN_W + 1 + 2 + BA_W + VH_PSN_W + VH_BE_W + VH_BEAT_W;
  localparam IQ_DEPTH = 8;

  // Ready is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire iq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] iq_level;
  wire [1:0] mq_level;
  wire iq_valid;
  wire iq_pop;
  wire [IQ_W-1:0] iq_head;

  vh_fifo #(
      .W(IQ_W),
      .DEPTH(IQ_DEPTH)
  ) u_ing_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(in_accept),
      .fifo_in_ready(iq_in_ready),
      .fifo_in_data({
        in_src, in_gen, in_last, in_wkind, in_buf, in_beat, in_poison, in_be, in_data
      }),
      .fifo_out_valid(iq_valid),
      .fifo_out_ready(iq_pop),
      .fifo_out_data(iq_head),
      .fifo_level(iq_level)
  );

  wire [VH_BEAT_W-1:0] iq_data = iq_head[VH_BEAT_W-1:0];
  wire [VH_BE_W-1:0] iq_be = iq_head[VH_BEAT_W+:VH_BE_W];
  wire [VH_PSN_W-1:0] iq_poison = iq_head[VH_BEAT_W+VH_BE_W+:VH_PSN_W];
  wire [BA_W-1:0] iq_addr = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+:BA_W];
  wire [1:0] iq_wkind = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+:2];
  wire iq_last = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+2];
  wire [VH_GEN_W-1:0] iq_gen = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+3+:VH_GEN_W];
  wire [VH_NODE_W-1:0] iq_src = iq_head[IQ_W-1-:VH_NODE_W];
  wire iq_snp = (iq_wkind == WK_FILL);
  wire [VH_BUF_W-1:0] iq_buf = iq_addr[BA_W-1:1];
  wire [1:0] iq_beat_bit = iq_addr[0] ? 2'b10 : 2'b01;

  // A queued beat is written only while its arm is still the one that took it. The arm can be
  // replaced while the beat waits, and the new owner must never see it.
  wire iq_arm_kept = iq_snp ?
      (sa_on[iq_buf] && (sa_gen[iq_buf] == iq_gen) && ((sa_rcv[iq_buf] & iq_beat_bit) != 2'b00) &&
       !snp_reset[iq_buf]) :
      ((wa_kind[iq_buf] == ((iq_wkind == WK_OPND) ? ARM_WR_OPND : ARM_WR_LINE)) &&
       (wa_gen[iq_buf] == iq_gen) && ((wa_rcv[iq_buf] & iq_beat_bit) != 2'b00) &&
       !wr_reset[iq_buf]);

  // Memory fill per tracker buffer: the beats of an issued fill not yet taken in. A close (the
  // timeout's memory detach or a buffer close) marks them missing, and a memory beat whose bit
  // is clear is late and dropped.
  reg [1:0] mf_wait[0:VH_TRK_N-1];
  wire mem_for_buf = mem_rtn_valid && (mem_rtn_dst == VH_DST_BUF);
  wire [1:0] mem_beat_bit = mem_rtn_beat ? 2'b10 : 2'b01;
  wire mem_live = (mf_wait[mem_rtn_trk] & mem_beat_bit) != 2'b00;
  wire mem_take = mem_for_buf && mem_live && dbuf_mem_rtn_ready;
  wire mem_late = mem_for_buf && !mem_live && dbuf_mem_rtn_ready;

  wire [VH_TRK_N-1:0] mf_issue = (dir_p4_mem_rd_valid && (dir_p4_mem_rd_dst == VH_DST_BUF)) ?
      trk_dec(
      dir_p4_mem_rd_trk
  ) : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] mf_close = (trk_mem_detach_valid ? trk_dec(
      trk_mem_detach_trk
  ) : {VH_TRK_N{1'b0}}) | (trk_dbuf_close_valid ? trk_dec(
      trk_dbuf_close_trk
  ) : {VH_TRK_N{1'b0}});
  wire [VH_TRK_N-1:0] mf_take = mem_take ? trk_dec(mem_rtn_trk) : {VH_TRK_N{1'b0}};

  // A beat taken in the cycle of the close counts as delivered
  reg [BEAT_N-1:0] close_mem_beat;
  integer t;

  always @* begin
    close_mem_beat = {BEAT_N{1'b0}};
    for (t = 0; t < VH_TRK_N; t = t + 1) begin
      if (mf_close[t] && !clr_dec[t] && !mf_issue[t])
        close_mem_beat[2*t+:2] = mf_wait[t] & ~(mf_take[t] ? mem_beat_bit : 2'b00);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < VH_TRK_N; t = t + 1) mf_wait[t] <= 2'b00;
    end else begin
      for (t = 0; t < VH_TRK_N; t = t + 1) begin
        if (clr_dec[t] || (mf_close[t] && !mf_issue[t])) mf_wait[t] <= 2'b00;
        else if (mf_issue[t]) mf_wait[t] <= 2'b11;
        else if (mf_take[t]) mf_wait[t] <= mf_wait[t] & ~mem_beat_bit;
      end
    end
  end

  // Memory returns wait here; RREADY follows the free space
  localparam MQ_W = BA_W + VH_PSN_W + VH_BEAT_W;

  wire mq_valid;
  wire mq_pop;
  wire [MQ_W-1:0] mq_head;
  wire mem_push = mem_for_buf && mem_live;

  vh_fifo #(
      .W(MQ_W),
      .DEPTH(2)
  ) u_mem_queue (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(mem_push),
      .fifo_in_ready(dbuf_mem_rtn_ready),
      .fifo_in_data({1'b0, mem_rtn_trk, mem_rtn_beat, mem_rtn_poison, mem_rtn_data}),
      .fifo_out_valid(mq_valid),
      .fifo_out_ready(mq_pop),
      .fifo_out_data(mq_head),
      .fifo_level(mq_level)
  );

  // The second queued beat is the last one taken in
  wire [BA_W-1:0] mq_head_addr = mq_head[VH_BEAT_W+VH_PSN_W+:BA_W];
  reg  [BA_W-1:0] mq_tail_addr;

  always @(posedge clk) begin
    if (mem_take) mq_tail_addr <= {1'b0, mem_rtn_trk, mem_rtn_beat};
  end

  // LLC returns are booked, so they are registered and written the next cycle
  reg lr_valid;
  reg [BA_W-1:0] lr_addr;
  reg [VH_BEAT_W-1:0] lr_data;
  reg [VH_PSN_W-1:0] lr_poison;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lr_valid <= 1'b0;
    else lr_valid <= lld_rtn_valid && (lld_rtn_dst == VH_DST_BUF);
  end

  always @(posedge clk) begin
    lr_addr   <= {lld_rtn_idx, lld_rtn_beat};
    lr_data   <= lld_rtn_data;
    lr_poison <= lld_rtn_poison;
  end

  // Beat state: which half holds writer data and which holds fill data
  reg [BEAT_N-1:0] bs_wr;
  reg [BEAT_N-1:0] bs_wr_half;
  reg [BEAT_N-1:0] bs_wr_full;
  reg [BEAT_N-1:0] bs_fill;
  reg [BEAT_N-1:0] bs_fill_half;
  // Beats closed as missing read as data 0 with every chunk poisoned, until real data lands
  reg [BEAT_N-1:0] bs_wr_psn;
  reg [BEAT_N-1:0] bs_fill_psn;

  // Candidate table. A free write prefers the half picked by its beat address, so the
  // writer halves of different buffers spread over both halves and their later fills rarely
  // compete for one.
  reg [CAND_N-1:0] cand_valid;
  reg [BA_W-1:0] cand_addr[0:CAND_N-1];
  reg [1:0] cand_kind[0:CAND_N-1];
  reg [VH_BEAT_W-1:0] cand_data[0:CAND_N-1];
  reg [VH_PSN_W-1:0] cand_poison[0:CAND_N-1];
  reg [VH_BE_W-1:0] cand_strb[0:CAND_N-1];
  reg [CAND_N-1:0] cand_pref;

  always @* begin
    cand_valid[C_LLD]  = lr_valid;
    cand_addr[C_LLD]   = lr_addr;
    cand_kind[C_LLD]   = WK_FILL;
    cand_data[C_LLD]   = lr_data;
    cand_poison[C_LLD] = lr_poison;
    cand_strb[C_LLD]   = {VH_BE_W{1'b0}};
    cand_pref[C_LLD]   = lr_addr[1] ^ lr_addr[0];

    cand_valid[C_ING]  = iq_valid;
    cand_addr[C_ING]   = iq_addr;
    cand_kind[C_ING]   = iq_wkind;
    cand_data[C_ING]   = iq_data;
    cand_poison[C_ING] = iq_poison;
    cand_strb[C_ING]   = (iq_wkind == WK_WRITER) ? iq_be : {VH_BE_W{1'b0}};
    cand_pref[C_ING]   = iq_addr[1] ^ iq_addr[0];

    cand_valid[C_MEM]  = mq_valid || amo_dbuf_wr_valid;
    cand_strb[C_MEM]   = {VH_BE_W{1'b0}};
    if (mq_valid) begin
      cand_addr[C_MEM]   = mq_head_addr;
      cand_kind[C_MEM]   = WK_FILL;
      cand_data[C_MEM]   = mq_head[VH_BEAT_W-1:0];
      cand_poison[C_MEM] = mq_head[VH_BEAT_W+:VH_PSN_W];
      cand_pref[C_MEM]   = mq_head[VH_BEAT_W+VH_PSN_W+1] ^ mq_head[VH_BEAT_W+VH_PSN_W];
    end else begin
      cand_addr[C_MEM]   = {1'b0, amo_dbuf_wr_trk, amo_dbuf_wr_beat};
      cand_kind[C_MEM]   = WK_ALU;
      cand_data[C_MEM]   = amo_dbuf_wr_data;
      cand_poison[C_MEM] = amo_dbuf_wr_poison;
      cand_pref[C_MEM]   = 1'b1;
    end
  end

  // Only a queued beat can go stale
  wire [CAND_N-1:0] cand_live = {1'b1, iq_arm_kept, 1'b1};

  // Placement. Writer data must avoid the half holding fill data and the other way round;
  // a fill over a fully written beat is dropped. Lower-priority writes wait for a free half.
  reg [CAND_N-1:0] need_fixed;
  reg [CAND_N-1:0] need_half;
  reg [CAND_N-1:0] need_drop;
  reg [CAND_N-1:0] pref;
  integer q;

  always @* begin
    for (q = 0; q < CAND_N; q = q + 1) begin
      need_fixed[q] = 1'b0;
      need_half[q]  = 1'b0;
      need_drop[q]  = 1'b0;
      case (cand_kind[q])
        WK_WRITER: begin
          need_fixed[q] = bs_fill[cand_addr[q]];
          need_half[q]  = !bs_fill_half[cand_addr[q]];
        end
        WK_FILL: begin
          need_drop[q]  = bs_wr[cand_addr[q]] && bs_wr_full[cand_addr[q]];
          need_fixed[q] = bs_wr[cand_addr[q]];
          need_half[q]  = !bs_wr_half[cand_addr[q]];
        end
        WK_OPND: need_drop[q] = 1'b1;
        default: ;
      endcase
      if (!cand_live[q]) begin
        need_drop[q]  = 1'b1;
        need_fixed[q] = 1'b0;
      end
    end
  end

  // A write free to take either half leaves the half that the next waiting write needs, or a
  // steady LLC stream could starve a constrained inbound beat.
  wire ing_fixed = cand_valid[C_ING] && need_fixed[C_ING] && !need_drop[C_ING];
  wire mem_fixed = cand_valid[C_MEM] && need_fixed[C_MEM] && !need_drop[C_MEM];

  always @* begin
    pref = cand_pref;
    if (ing_fixed) pref[C_LLD] = !need_half[C_ING];
    else if (mem_fixed) pref[C_LLD] = !need_half[C_MEM];
    if (mem_fixed) pref[C_ING] = !need_half[C_MEM];
  end

  reg [CAND_N-1:0] place;
  reg [CAND_N-1:0] place_drop;
  reg [CAND_N-1:0] place_half;
  reg [1:0] half_used;
  reg clash;
  integer k;
  integer j;

  always @* begin
    place      = {CAND_N{1'b0}};
    place_drop = {CAND_N{1'b0}};
    place_half = {CAND_N{1'b0}};
    half_used  = 2'b00;
    for (k = 0; k < CAND_N; k = k + 1) begin
      // Two writes of one kind to one beat in a cycle would lose one of them
      clash = 1'b0;
      for (j = 0; j < k; j = j + 1) begin
        if (place[j] && cand_kind[j] != WK_OPND && cand_kind[k] != WK_OPND &&
            cand_addr[j] == cand_addr[k] &&
            !((cand_kind[j] == WK_WRITER && cand_kind[k] == WK_FILL) ||
              (cand_kind[j] == WK_FILL && cand_kind[k] == WK_WRITER)))
          clash = 1'b1;
      end

      if (cand_valid[k] && !clash) begin
        if (need_drop[k]) begin
          place[k]      = 1'b1;
          place_drop[k] = 1'b1;
        end else if (need_fixed[k]) begin
          if (!half_used[need_half[k]]) begin
            place[k]                = 1'b1;
            place_half[k]           = need_half[k];
            half_used[need_half[k]] = 1'b1;
          end
        end else if (!half_used[pref[k]]) begin
          place[k]           = 1'b1;
          place_half[k]      = pref[k];
          half_used[pref[k]] = 1'b1;
        end else if (!half_used[!pref[k]]) begin
          place[k]            = 1'b1;
          place_half[k]       = !pref[k];
          half_used[!pref[k]] = 1'b1;
        end
      end
    end
  end

  assign iq_pop            = place[C_ING];
  assign mq_pop            = place[C_MEM] && mq_valid;
  assign dbuf_amo_wr_ready = place[C_MEM] && !mq_valid;

  // Beats marked missing by a close
  reg [BEAT_N-1:0] close_wr_beat;
  reg [BEAT_N-1:0] close_fill_beat;
  integer cb;

  always @* begin
    for (cb = 0; cb < BEAT_N; cb = cb + 1) begin
      close_wr_beat[cb] = wr_close[cb>>1] && cw_line && cw_miss[cb&1];
      close_fill_beat[cb] = (snp_close[cb>>1] && ((cb < 2 * VH_BUF_BI_BASE) ? cs_miss[cb&1] :
          bc_miss[cb&1])) || close_mem_beat[cb];
    end
  end

  // Landing beats of the placed writes
  wire [BEAT_N-1:0] cand_dec[0:CAND_N-1];

  genvar gd;
  generate
    for (gd = 0; gd < CAND_N; gd = gd + 1) begin : g_cand_dec
      assign cand_dec[gd] = (place[gd] && cand_live[gd] && cand_kind[gd] != WK_OPND) ? beat_dec(
          cand_addr[gd]
      ) : {BEAT_N{1'b0}};
    end
  endgenerate

  // Beat state update; a clear goes first so that a write of the new transaction wins
  integer e;
  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_wr        <= {BEAT_N{1'b0}};
      bs_wr_half   <= {BEAT_N{1'b0}};
      bs_wr_full   <= {BEAT_N{1'b0}};
      bs_fill      <= {BEAT_N{1'b0}};
      bs_fill_half <= {BEAT_N{1'b0}};
      bs_wr_psn    <= {BEAT_N{1'b0}};
      bs_fill_psn  <= {BEAT_N{1'b0}};
    end else begin
      for (e = 0; e < BEAT_N; e = e + 1) begin
        if (clr_dec[e>>1]) begin
          bs_wr[e]      <= 1'b0;
          bs_wr_full[e] <= 1'b0;
          bs_fill[e]    <= 1'b0;
        end
        for (m = 0; m < CAND_N; m = m + 1) begin
          if (cand_dec[m][e]) begin
            case (cand_kind[m])
              WK_WRITER: begin
                bs_wr[e]      <= 1'b1;
                bs_wr_psn[e]  <= 1'b0;
                bs_wr_half[e] <= place_half[m];
                bs_wr_full[e] <= &cand_strb[m];
              end
              WK_FILL: begin
                bs_fill[e]     <= 1'b1;
                bs_fill_psn[e] <= 1'b0;
                if (!place_drop[m]) bs_fill_half[e] <= place_half[m];
              end
              default: begin
                bs_wr[e]        <= 1'b0;
                bs_wr_full[e]   <= 1'b0;
                bs_fill[e]      <= 1'b1;
                bs_fill_half[e] <= place_half[m];
                bs_fill_psn[e]  <= 1'b0;
              end
            endcase
          end
        end
        if (close_wr_beat[e]) begin
          bs_wr[e]      <= 1'b1;
          bs_wr_full[e] <= 1'b1;
          bs_wr_psn[e]  <= 1'b1;
        end
        if (close_fill_beat[e]) begin
          bs_fill[e]     <= 1'b1;
          bs_fill_psn[e] <= 1'b1;
        end
      end
    end
  end

  // Every candidate is encoded while placement runs, so the code is off the select path
  wire [VH_BBEAT_CW-1:0] cand_code[0:CAND_N-1];

  genvar gk;
  genvar gc;
  generate
    for (gk = 0; gk < CAND_N; gk = gk + 1) begin : g_cand
      for (gc = 0; gc < VH_CHUNK_N; gc = gc + 1) begin : g_enc
        wire [CWORD_W-1:0] word = {
          cand_strb[gk][gc*BYTE_N+:BYTE_N],
          cand_poison[gk][gc],
          cand_data[gk][gc*VH_CHUNK_W+:VH_CHUNK_W]
        };
        wire [VH_ECC_W-1:0] check;
        vh_secded_enc #(
            .DW(CWORD_W),
            .CW(VH_ECC_W)
        ) u_enc (
            .enc_data_i (word),
            .enc_check_o(check)
        );
        assign cand_code[gk][gc*CCODE_W+:CCODE_W] = {check, word};
      end
    end
  endgenerate

  // Write ports, one per half
  reg [1:0] wr_en;
  reg [BA_W-1:0] wr_addr[0:1];
  reg [VH_BBEAT_CW-1:0] ram_wcode[0:1];
  integer h;
  integer n;

  always @* begin
    for (h = 0; h < 2; h = h + 1) begin
      wr_en[h]     = 1'b0;
      wr_addr[h]   = {BA_W{1'b0}};
      ram_wcode[h] = {VH_BBEAT_CW{1'b0}};
      for (n = 0; n < CAND_N; n = n + 1) begin
        if (place[n] && !place_drop[n] && place_half[n] == h[0]) begin
          wr_en[h]     = 1'b1;
          wr_addr[h]   = cand_addr[n];
          ram_wcode[h] = cand_code[n];
        end
      end
    end
  end

  // Memory reports a fill done once its last beat is in the memory queue, so a read of a beat
  // that still has a memory beat queued waits until that beat is written
  wire [BA_W-1:0] lld_rd_addr = {lld_dbuf_rd_buf, lld_dbuf_rd_beat};
  wire [BA_W-1:0] mem_rd_addr = {mem_dbuf_rd_buf, mem_dbuf_rd_beat};
  wire [BA_W-1:0] cmp_rd_addr = {1'b0, cmp_dbuf_rd_trk, cmp_dbuf_rd_beat};
  wire [BA_W-1:0] amo_rd_addr = {1'b0, amo_dbuf_rd_trk, amo_dbuf_rd_beat};
  wire mq_two = (mq_level == 2'd2);
  wire lld_rd_wait = (mq_valid && (mq_head_addr == lld_rd_addr)) ||
      (mq_two && (mq_tail_addr == lld_rd_addr));
  wire mem_rd_wait = (mq_valid && (mq_head_addr == mem_rd_addr)) ||
      (mq_two && (mq_tail_addr == mem_rd_addr));
  wire cmp_rd_wait = (mq_valid && (mq_head_addr == cmp_rd_addr)) ||
      (mq_two && (mq_tail_addr == cmp_rd_addr));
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
  wire [1:0] rd_gnt_idx;
  wire rd_any;

  vh_rr_arb #(
      .N(4)
  ) u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(rd_req),
      .arb_take(rd_any),
      .arb_gnt(rd_gnt),
      .arb_gnt_idx(rd_gnt_idx),
      .arb_any(rd_any)
  );

  assign dbuf_lld_rd_ready = rd_gnt[0];
  assign dbuf_mem_rd_ready = rd_gnt[1];
  assign dbuf_cmp_rd_ready = rd_gnt[2];
  assign dbuf_amo_rd_ready = rd_gnt[3];

  reg [BA_W-1:0] rd_addr;
  always @* begin
    case (rd_gnt_idx)
      2'd0: rd_addr = lld_rd_addr;
      2'd1: rd_addr = mem_rd_addr;
      2'd2: rd_addr = cmp_rd_addr;
      default: rd_addr = amo_rd_addr;
    endcase
  end

  // Halves
  wire [VH_BBEAT_CW-1:0] ram_rcode[0:1];

  genvar gh;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      vh_ram_1r1w #(
          .DEPTH(BEAT_N),
          .WIDTH(VH_BBEAT_CW)
      ) u_ram (
          .clk(clk),
          .ram_re(rd_any),
          .ram_raddr(rd_addr),
          .ram_rdata(ram_rcode[gh]),
          .ram_we(wr_en[gh]),
          .ram_waddr(wr_addr[gh]),
          .ram_wdata(ram_wcode[gh])
      );
    end
  endgenerate

  // Operand store, written from the inbound queue
  wire [2*OCODE_W-1:0] op_wcode;
  wire [2*OCODE_W-1:0] op_rcode;
  wire op_we = place[C_ING] && iq_arm_kept && (iq_wkind == WK_OPND);

  // An operand closed as missing reads poisoned until one is written
  wire [VH_TRK_N-1:0] op_written = op_we ? trk_dec(iq_buf[VH_TRK_W-1:0]) : {VH_TRK_N{1'b0}};
  wire op_closed = cw_kind == ARM_WR_OPND;
  reg [VH_TRK_N-1:0] op_psn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_psn <= {VH_TRK_N{1'b0}};
    else
      op_psn <= (op_psn & ~op_written[VH_TRK_N-1:0]) | ((cw_close && op_closed) ? trk_dec(
          trk_dbuf_close_trk
      ) : {VH_TRK_N{1'b0}});
  end

  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_op_enc
      wire [ OWORD_W-1:0] word = {iq_poison[gc], iq_data[gc*VH_CHUNK_W+:VH_CHUNK_W]};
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
      .ram_waddr(iq_addr[VH_TRK_W:1]),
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

  // Done, one per completed arm. Closed arms report once every beat queued ahead of the close
  // has been written, in cycles without a beat report.
  wire done_fire = place[C_ING] && iq_arm_kept && iq_last;
  wire any_close = cw_close || cs_close || bc_close;
  reg [VH_TRK_N-1:0] cw_pend;
  reg [VH_BUF_N-1:0] cs_pend;
  reg [3:0] fence;

  // Pending reports are picked in two levels, a group of eight and a bit within it
  localparam PEND_N = VH_TRK_N + VH_BUF_N;
  localparam GRP_N = PEND_N / 8;
  wire [PEND_N-1:0] pend = {cs_pend, cw_pend};
  reg [GRP_N-1:0] grp_any;
  integer g;

  always @* begin
    for (g = 0; g < GRP_N; g = g + 1) grp_any[g] = |pend[g*8+:8];
  end

  wire [GRP_N-1:0] grp_onehot;
  wire [4:0] grp_idx;
  wire pend_any;
  wire [7:0] bit_onehot;
  wire [2:0] bit_idx;
  // The picked group always has a bit set
  /* verilator lint_off UNUSEDSIGNAL */
  wire bit_any;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_ffs #(
      .N(GRP_N)
  ) u_grp_pick (
      .ffs_in(grp_any),
      .ffs_onehot(grp_onehot),
      .ffs_idx(grp_idx),
      .ffs_any(pend_any)
  );

  vh_ffs #(
      .N(8)
  ) u_bit_pick (
      .ffs_in(pend[{grp_idx, 3'b000}+:8]),
      .ffs_onehot(bit_onehot),
      .ffs_idx(bit_idx),
      .ffs_any(bit_any)
  );

  wire [7:0] pend_idx = {grp_idx, bit_idx};
  reg [PEND_N-1:0] pend_onehot;

  always @* begin
    for (g = 0; g < PEND_N; g = g + 1) pend_onehot[g] = grp_onehot[g>>3] && bit_onehot[g&7];
  end

  wire close_fire = pend_any && (fence == 4'd0) && !done_fire;
  wire close_snp = (pend_idx >= VH_TRK_N);
  wire [VH_BUF_W-1:0] close_buf = close_snp ? pend_idx[VH_BUF_W-1:0] - VH_TRK_N[VH_BUF_W-1:0] :
      pend_idx[VH_BUF_W-1:0];
  wire [PEND_N-1:0] pend_taken = close_fire ? pend_onehot : {PEND_N{1'b0}};
  wire [3:0] iq_level_next = iq_level + {3'd0, in_accept} - {3'd0, iq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_pend <= {VH_TRK_N{1'b0}};
      cs_pend <= {VH_BUF_N{1'b0}};
      fence   <= 4'd0;
    end else begin
      cw_pend <= (cw_pend & ~pend_taken[VH_TRK_N-1:0] & ~wr_reset[VH_TRK_N-1:0]) |
          wr_close[VH_TRK_N-1:0];
      cs_pend <= (cs_pend & ~pend_taken[VH_TRK_N+:VH_BUF_N] & ~snp_reset) | snp_close;
      if (any_close) fence <= iq_level_next;
      else if (iq_pop && fence != 4'd0) fence <= fence - 4'd1;
    end
  end

  wire [VH_BUF_W-1:0] done_buf = done_fire ? iq_buf : close_buf;
  wire done_snp = done_fire ? iq_snp : close_snp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_trk_done_valid <= 1'b0;
      dbuf_sf_done_valid  <= 1'b0;
    end else begin
      dbuf_trk_done_valid <= (done_fire || close_fire) && !done_buf[VH_BUF_W-1];
      dbuf_sf_done_valid  <= (done_fire || close_fire) && done_buf[VH_BUF_W-1];
    end
  end

  always @(posedge clk) begin
    dbuf_trk_done_trk    <= done_buf[VH_TRK_W-1:0];
    dbuf_trk_done_inval  <= !done_snp && wa_inval[done_buf];
    dbuf_trk_done_pdirty <= done_snp ? sa_pdirty[done_buf] : wa_pdirty[done_buf];
    dbuf_trk_done_poison <= done_snp ? sa_poison[done_buf] : wa_poison[done_buf];
    dbuf_sf_done_bi      <= done_buf[VH_BI_W-1:0];
    dbuf_sf_done_pdirty  <= sa_pdirty[done_buf];
  end

  // Events
  wire r1_op_read = r1_valid && r1_who[3];
  wire ev_ue = r1_valid && ((|mg_ue) || (r1_op_read && (|op_ue)));
  wire ev_ce = r1_valid && ((|mg_ce) || (r1_op_read && (|op_ce)));
  wire [VH_CHUNK_N-1:0] ev_ue_mask = mg_ue | {2'b00, r1_op_read ? op_ue : 2'b00};
  wire [VH_CHUNK_N-1:0] ev_ce_mask = mg_ce | {2'b00, r1_op_read ? op_ce : 2'b00};

  // A queued beat dropped for a replaced arm is counted in a later cycle without an inbound
  // stray. Such drops can come every cycle while strays do, so they are counted in a small
  // counter, and the first of a run keeps its log record. The counter never passes the
  // inbound queue depth, because every drop frees a queue entry that only a cycle without a
  // stray can fill again.
  localparam LATE_W = 4;
  wire late_drop = place[C_ING] && !iq_arm_kept;
  reg [LATE_W-1:0] late_cnt;
  reg late_rec;
  reg [VH_NODE_W-1:0] late_node;
  reg [VH_EV_INFO_W-1:0] late_info;
  wire late_report = (late_cnt != {LATE_W{1'b0}}) && !in_stray;
  wire late_log = late_report && late_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_cnt <= {LATE_W{1'b0}};
      late_rec <= 1'b0;
    end else begin
      late_cnt <= late_cnt + {{(LATE_W - 1) {1'b0}}, late_drop} -
          {{(LATE_W - 1) {1'b0}}, late_report};
      late_rec <= late_drop || (late_rec && !late_log);
    end
  end

  always @(posedge clk) begin
    if (late_drop && (late_log || !late_rec)) begin
      late_node <= iq_src;
      late_info <= {
        iq_snp ? VH_DAT_SNP_DATA : VH_DAT_WR_DATA,
        iq_addr[0],
        3'd0,
        iq_buf[VH_BUF_W-1],
        iq_gen,
        iq_buf[VH_BUF_W-1] ? {3'd0, iq_buf[VH_BI_W-1:0]} : iq_buf[VH_TRK_W-1:0]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_ev_valid <= 1'b0;
      dbuf_ev_cnt   <= {VH_EV_N{1'b0}};
    end else begin
      dbuf_ev_valid                <= ev_ue || ev_ce || in_stray || late_log || mem_late;
      dbuf_ev_cnt                  <= {VH_EV_N{1'b0}};
      dbuf_ev_cnt[VH_EV_BUF_UE]    <= ev_ue;
      dbuf_ev_cnt[VH_EV_BUF_CE]    <= ev_ce;
      dbuf_ev_cnt[VH_EV_DAT_STRAY] <= in_stray || late_report;
      dbuf_ev_cnt[VH_EV_AXI_LATE]  <= mem_late;
    end
  end

  always @(posedge clk) begin
    dbuf_ev_addr <= {VH_PA_W{1'b0}};
    if (ev_ue) begin
      dbuf_ev_class <= VH_EV_BUF_UE;
      dbuf_ev_node  <= {VH_NODE_W{1'b0}};
      dbuf_ev_info  <= {3'd0, r1_op_read, r1_addr, ev_ue_mask};
    end else if (in_stray) begin
      dbuf_ev_class <= VH_EV_DAT_STRAY;
      dbuf_ev_node  <= in_src;
      dbuf_ev_info  <= {in_opc, in_beat, 3'd0, in_htid};
    end else if (late_log) begin
      dbuf_ev_class <= VH_EV_DAT_STRAY;
      dbuf_ev_node  <= late_node;
      dbuf_ev_info  <= late_info;
    end else if (mem_late) begin
      // The buffers know neither the line nor the read slot of a late memory beat
      dbuf_ev_class <= VH_EV_AXI_LATE;
      dbuf_ev_node  <= {VH_NODE_W{1'b0}};
      dbuf_ev_info  <= {mem_rtn_trk, 6'd0, 2'd0, mem_rtn_beat, 1'b0};
    end else begin
      dbuf_ev_class <= VH_EV_BUF_CE;
      dbuf_ev_node  <= {VH_NODE_W{1'b0}};
      dbuf_ev_info  <= {3'd0, r1_op_read, r1_addr, ev_ce_mask};
    end
  end

endmodule
