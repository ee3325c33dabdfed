// Inbound side of the line buffers: DAT decode and the check against each buffer's WrData and
// SnpData arms, the closes of the tracker and back-invalidation timeouts, the inbound queue,
// and the done reports. Each arm holds the node its data must come from, and a beat from any
// other node is a stray. A queued beat is checked again when it reaches the head, because its
// arm can be replaced while it waits, and a beat dropped there is counted as a stray.
`include "vh_widths.vh"

module vh_dbuf_arm (
    input wire clk,
    input wire rst_n,

    // Inbound DAT; target, response and error fields are not used
    input wire ing_dat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_DAT_W-1:0] ing_dat_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Inbound RSP; only the SnpResp header fields are read
    input wire ing_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_RSP_W-1:0] ing_rsp_flit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Arms, clears and closes
    input wire                  trk_dbuf_arm_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_arm_trk,
    input wire [ `VH_GEN_W-1:0] trk_dbuf_arm_gen,
    input wire [           1:0] trk_dbuf_arm_kind,
    input wire [`VH_NODE_W-1:0] trk_dbuf_arm_node,
    input wire                  trk_dbuf_clr_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_clr_trk,
    input wire                  sf_dbuf_arm_valid,
    input wire [  `VH_BI_W-1:0] sf_dbuf_arm_bi,
    input wire [ `VH_GEN_W-1:0] sf_dbuf_arm_gen,
    input wire [`VH_NODE_W-1:0] sf_dbuf_arm_node,
    input wire                  trk_dbuf_close_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_close_trk,
    input wire                  trk_dbuf_tmo_valid,
    input wire [ `VH_TRK_W-1:0] trk_dbuf_tmo_trk,
    input wire                  sf_dbuf_close_valid,
    input wire [  `VH_BI_W-1:0] sf_dbuf_close_bi,

    // Inbound queue head
    output wire                  iq_valid,
    output wire [           7:0] iq_addr,
    output wire [           1:0] iq_wkind,
    output wire [`VH_BEAT_W-1:0] iq_data,
    output wire [ `VH_PSN_W-1:0] iq_poison,
    output wire [  `VH_BE_W-1:0] iq_be,
    output wire                  iq_arm_kept,
    input  wire                  iq_pop,

    // Buffers cleared and beats closed as missing
    output wire [  `VH_BUF_N-1:0] clr_dec,
    output reg  [2*`VH_BUF_N-1:0] close_wr_beat,
    output reg  [2*`VH_BUF_N-1:0] close_fill_beat,
    output wire                   op_close_valid,

    // Done
    output reg                 dbuf_trk_done_valid,
    output reg [`VH_TRK_W-1:0] dbuf_trk_done_trk,
    output reg                 dbuf_trk_done_inval,
    output reg                 dbuf_trk_done_pdirty,
    output reg                 dbuf_trk_done_poison,
    output reg                 dbuf_sf_done_valid,
    output reg [ `VH_BI_W-1:0] dbuf_sf_done_bi,
    output reg                 dbuf_sf_done_pdirty,
    output reg                 dbuf_sf_done_closed,

    // Strays and stale drops
    output wire                     in_stray,
    output wire [   `VH_NODE_W-1:0] stray_node,
    output wire [`VH_EV_INFO_W-1:0] stray_info,
    output wire                     late_report,
    output wire                     late_drop,
    output wire [   `VH_NODE_W-1:0] late_node,
    output wire [`VH_EV_INFO_W-1:0] late_info,

    // Beats that a close leaves missing, with the arm they were owed to
    output wire                  owe_wr_valid,
    output wire                  owe_snp_valid,
    output wire [ `VH_TRK_W-1:0] owe_trk,
    output wire [`VH_NODE_W-1:0] owe_wr_node,
    output wire [ `VH_GEN_W-1:0] owe_wr_gen,
    output wire [           1:0] owe_wr_miss,
    output wire [`VH_NODE_W-1:0] owe_snp_node,
    output wire [ `VH_GEN_W-1:0] owe_snp_gen,
    output wire [           1:0] owe_snp_miss,
    output wire                  owe_bi_valid,
    output wire [  `VH_BI_W-1:0] owe_bi,
    output wire [`VH_NODE_W-1:0] owe_bi_node,
    output wire [ `VH_GEN_W-1:0] owe_bi_gen,
    output wire [           1:0] owe_bi_miss
);

  // Shared definitions, not all of them are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "vh_params.vh"
  `include "vh_flit.vh"
  `include "vh_dbuf.vh"
  /* verilator lint_on UNUSEDPARAM */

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
  reg [VH_NODE_W-1:0] wa_node[0:VH_BUF_N-1];
  reg [1:0] wa_rcv[0:VH_BUF_N-1];
  reg wa_inval[0:VH_BUF_N-1];
  reg wa_pdirty[0:VH_BUF_N-1];
  reg wa_poison[0:VH_BUF_N-1];
  reg sa_on[0:VH_BUF_N-1];
  reg [VH_GEN_W-1:0] sa_gen[0:VH_BUF_N-1];
  reg [VH_NODE_W-1:0] sa_node[0:VH_BUF_N-1];
  reg [1:0] sa_rcv[0:VH_BUF_N-1];
  reg sa_pdirty[0:VH_BUF_N-1];
  reg sa_poison[0:VH_BUF_N-1];
  reg sa_quiet[0:VH_BUF_N-1];
  // Beats that a timed-out tracker refused from the arm's sender, kept for the close
  reg [1:0] wa_late[0:VH_TRK_N-1];
  reg [1:0] sa_late[0:VH_TRK_N-1];

  // A SnpResp with dhome clear from the sender of an open SnpData arm means that no data
  // comes for it. The arm stays open until its job ends, but a close then leaves no debt.
  wire [VH_HTID_W-1:0] rsp_htid = ing_rsp_flit[VH_RSP_HTID_LSB+:VH_HTID_W];
  wire rsp_bi = rsp_htid[VH_HTID_BI_BIT];
  wire [VH_TRK_W-1:0] rsp_idx = rsp_htid[VH_TRK_W-1:0];
  wire [VH_BUF_W-1:0] rsp_buf = rsp_bi ?
      {1'b1, {(VH_BUF_W - 1 - VH_BI_W) {1'b0}}, rsp_idx[VH_BI_W-1:0]} : {1'b0, rsp_idx};
  wire rsp_idx_ok = !rsp_bi || (rsp_idx[VH_TRK_W-1:VH_BI_W] == {(VH_TRK_W - VH_BI_W) {1'b0}});
  wire rsp_quiet = ing_rsp_valid && rsp_idx_ok &&
      (ing_rsp_flit[VH_RSP_OPC_LSB+:VH_RSP_OPC_W] == VH_RSP_SNP_RESP) &&
      !ing_rsp_flit[VH_RSP_DHOME_BIT] && sa_on[rsp_buf] &&
      (sa_gen[rsp_buf] == rsp_htid[VH_HTID_GEN_LSB+:VH_GEN_W]) &&
      (sa_node[rsp_buf] == ing_rsp_flit[VH_RSP_SRC_LSB+:VH_NODE_W]);

  // Tracker timeout. The timeout is decided a cycle before its notice arrives here, and its
  // close comes later still. From the notice until the close or a new arm we refuse beats for
  // that tracker, so a beat that the timeout could not hear is a stray and is never written
  // while TRK_TIMEOUT is logged.
  reg [VH_TRK_N-1:0] trk_timed_out;
  wire in_timed_out = !in_bi && ((trk_dbuf_tmo_valid && (trk_dbuf_tmo_trk == in_idx)) ||
      trk_timed_out[in_idx]);

  wire in_is_wr = (in_opc == VH_DAT_WR_DATA);
  wire in_is_snp = (in_opc == VH_DAT_SNP_DATA);
  wire [1:0] in_wa_kind = wa_kind[in_buf];
  wire in_armed = in_is_wr ? (in_wa_kind != ARM_NONE) : (in_is_snp && sa_on[in_buf]);
  wire [VH_GEN_W-1:0] in_arm_gen = in_is_wr ? wa_gen[in_buf] : sa_gen[in_buf];
  wire [VH_NODE_W-1:0] in_arm_node = in_is_wr ? wa_node[in_buf] : sa_node[in_buf];
  // Sender check, in parallel with the generation compare
  wire in_node_ok = (in_arm_node == in_src) || (in_arm_node == VH_NODE_ANY);
  wire [1:0] in_rcv = in_is_wr ? wa_rcv[in_buf] : sa_rcv[in_buf];
  wire [1:0] in_beat_bit = in_beat ? 2'b10 : 2'b01;
  wire [1:0] in_expect = (in_is_wr && in_wa_kind == ARM_WR_OPND) ? 2'b01 : 2'b11;
  wire in_fits = ing_dat_valid && in_idx_ok && in_armed && (in_arm_gen == in_gen) && in_node_ok &&
      ((in_beat_bit & in_expect) != 2'b00);
  wire in_accept = in_fits && ((in_beat_bit & in_rcv) == 2'b00) && !in_timed_out;
  // A beat refused only because its tracker has timed out is a stray, but it still pays the
  // sender's debt. We keep it per arm until the close, which then leaves it out of the debt.
  wire in_late = in_fits && in_timed_out;
  assign in_stray   = ing_dat_valid && !in_accept;
  assign stray_node = in_src;
  assign stray_info = {in_opc, in_beat, 3'd0, in_htid};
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
  assign clr_dec = (trk_dbuf_clr_valid ? buf_dec(trk_clr_buf) : {VH_BUF_N{1'b0}}) | sf_arm_dec;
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

  wire cs_quiet = sa_quiet[trk_close_buf] || (rsp_quiet && (rsp_buf == trk_close_buf));
  wire bc_quiet = sa_quiet[sf_close_buf] || (rsp_quiet && (rsp_buf == sf_close_buf));

  // Debts left by a tracker close, without the late beats of the timed-out window
  wire [1:0] in_late_bit = in_late ? in_beat_bit : 2'b00;
  wire in_close_trk = !in_bi && (in_idx == trk_dbuf_close_trk);
  wire [1:0] cw_late = wa_late[trk_dbuf_close_trk] | ((in_is_wr && in_close_trk) ? in_late_bit :
      2'b00);
  wire [1:0] cs_late = sa_late[trk_dbuf_close_trk] | ((in_is_snp && in_close_trk) ? in_late_bit :
      2'b00);
  wire [1:0] cw_owed = cw_miss & ~cw_late;
  wire [1:0] cs_owed = cs_miss & ~cs_late;

  assign owe_wr_valid  = cw_close && (cw_owed != 2'b00);
  assign owe_snp_valid = cs_close && !cs_quiet && (cs_owed != 2'b00);
  assign owe_trk       = trk_dbuf_close_trk;
  assign owe_wr_node   = wa_node[trk_close_buf];
  assign owe_wr_gen    = wa_gen[trk_close_buf];
  assign owe_wr_miss   = cw_owed;
  assign owe_snp_node  = sa_node[trk_close_buf];
  assign owe_snp_gen   = sa_gen[trk_close_buf];
  assign owe_snp_miss  = cs_owed;
  assign owe_bi_valid  = bc_close && !bc_quiet;
  assign owe_bi        = sf_dbuf_close_bi;
  assign owe_bi_node   = sa_node[sf_close_buf];
  assign owe_bi_gen    = sa_gen[sf_close_buf];
  assign owe_bi_miss   = bc_miss;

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
        wa_node[b]   <= VH_NODE_NONE;
        wa_rcv[b]    <= 2'b00;
        wa_inval[b]  <= 1'b0;
        wa_pdirty[b] <= 1'b0;
        wa_poison[b] <= 1'b0;
        sa_on[b]     <= 1'b0;
        sa_gen[b]    <= {VH_GEN_W{1'b0}};
        sa_node[b]   <= VH_NODE_NONE;
        sa_rcv[b]    <= 2'b00;
        sa_pdirty[b] <= 1'b0;
        sa_poison[b] <= 1'b0;
        sa_quiet[b]  <= 1'b0;
      end
    end else begin
      for (b = 0; b < VH_BUF_N; b = b + 1) begin
        // WrData arm
        if (trk_arm_dec[b] && trk_arm_wr) begin
          wa_kind[b]   <= trk_dbuf_arm_kind;
          wa_gen[b]    <= trk_dbuf_arm_gen;
          wa_node[b]   <= trk_dbuf_arm_node;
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
          sa_node[b] <= sf_arm_dec[b] ? sf_dbuf_arm_node : trk_dbuf_arm_node;
          sa_rcv[b] <= 2'b00;
          sa_pdirty[b] <= 1'b0;
          sa_poison[b] <= 1'b0;
          sa_quiet[b] <= 1'b0;
        end else if (snp_reset[b]) begin
          sa_on[b] <= 1'b0;
        end else if (in_dec[b] && in_is_snp) begin
          // An arm open to any core keeps the sender of its first beat for the second
          sa_node[b]   <= in_src;
          sa_rcv[b]    <= snp_close[b] ? 2'b11 : (sa_rcv[b] | in_beat_bit);
          sa_pdirty[b] <= sa_pdirty[b] | in_pdirty;
          sa_poison[b] <= sa_poison[b] | (|in_poison) | snp_close[b];
        end else if (snp_close[b]) begin
          sa_rcv[b]    <= 2'b11;
          sa_poison[b] <= 1'b1;
        end
        if (rsp_quiet && (rsp_buf == b[VH_BUF_W-1:0]) && !trk_arm_dec[b] && !sf_arm_dec[b])
          sa_quiet[b] <= 1'b1;
      end
    end
  end

  // Late beats of timed-out trackers, by arm
  integer l;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < VH_TRK_N; l = l + 1) begin
        wa_late[l] <= 2'b00;
        sa_late[l] <= 2'b00;
      end
    end else begin
      for (l = 0; l < VH_TRK_N; l = l + 1) begin
        if (wr_reset[l]) wa_late[l] <= 2'b00;
        else if (in_is_wr && !in_bi && in_idx == l[VH_TRK_W-1:0])
          wa_late[l] <= wa_late[l] | in_late_bit;
        if (snp_reset[l]) sa_late[l] <= 2'b00;
        else if (in_is_snp && !in_bi && in_idx == l[VH_TRK_W-1:0])
          sa_late[l] <= sa_late[l] | in_late_bit;
      end
    end
  end

  // Trackers timed out and not yet closed
  wire [VH_TRK_N-1:0] tmo_dec = trk_dbuf_tmo_valid ? trk_dec(trk_dbuf_tmo_trk) : {VH_TRK_N{1'b0}};
  wire [VH_TRK_N-1:0] tmo_end = (trk_dbuf_close_valid ? trk_dec(
      trk_dbuf_close_trk
  ) : {VH_TRK_N{1'b0}}) | wr_reset[VH_TRK_N-1:0] | snp_reset[VH_TRK_N-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) trk_timed_out <= {VH_TRK_N{1'b0}};
    else trk_timed_out <= (trk_timed_out & ~tmo_end) | tmo_dec;
  end

  // Inbound queue; it only fills when both halves are taken by constrained writes
  localparam IQ_W = VH_NODE_W + VH_GEN_W + 1 + 2 + BA_W + VH_PSN_W + VH_BE_W + VH_BEAT_W;
  localparam IQ_DEPTH = 8;

  // Ready is watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire iq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] iq_level;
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

  assign iq_data = iq_head[VH_BEAT_W-1:0];
  assign iq_be = iq_head[VH_BEAT_W+:VH_BE_W];
  assign iq_poison = iq_head[VH_BEAT_W+VH_BE_W+:VH_PSN_W];
  assign iq_addr = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+:BA_W];
  assign iq_wkind = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+:2];
  wire iq_last = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+2];
  wire [VH_GEN_W-1:0] iq_gen = iq_head[VH_BEAT_W+VH_BE_W+VH_PSN_W+BA_W+3+:VH_GEN_W];
  wire [VH_NODE_W-1:0] iq_src = iq_head[IQ_W-1-:VH_NODE_W];
  wire iq_snp = (iq_wkind == WK_FILL);
  wire [VH_BUF_W-1:0] iq_buf = iq_addr[BA_W-1:1];
  wire [1:0] iq_beat_bit = iq_addr[0] ? 2'b10 : 2'b01;

  // A queued beat is written only while its arm is still the one that took it. The arm can be
  // replaced while the beat waits, and the new owner must never see it.
  assign iq_arm_kept = iq_snp ?
      (sa_on[iq_buf] && (sa_gen[iq_buf] == iq_gen) && ((sa_rcv[iq_buf] & iq_beat_bit) != 2'b00) &&
       !snp_reset[iq_buf]) :
      ((wa_kind[iq_buf] == ((iq_wkind == WK_OPND) ? ARM_WR_OPND : ARM_WR_LINE)) &&
       (wa_gen[iq_buf] == iq_gen) && ((wa_rcv[iq_buf] & iq_beat_bit) != 2'b00) &&
       !wr_reset[iq_buf]);

  // Beats marked missing by a close
  integer cb;

  always @* begin
    for (cb = 0; cb < BEAT_N; cb = cb + 1) begin
      close_wr_beat[cb] = wr_close[cb>>1] && cw_line && cw_miss[cb&1];
      close_fill_beat[cb] = snp_close[cb>>1] && ((cb < 2 * VH_BUF_BI_BASE) ? cs_miss[cb&1] :
          bc_miss[cb&1]);
    end
  end

  // An operand closed as missing reads poisoned until one is written
  assign op_close_valid = cw_close && (cw_kind == ARM_WR_OPND);

  // Done, one per completed arm. Closed arms report once every beat queued ahead of the close
  // has been written, in cycles without a beat report.
  wire done_fire = iq_pop && iq_arm_kept && iq_last;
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
    // A closed arm never completes with a beat, so its report is always a close report
    dbuf_sf_done_closed  <= !done_fire;
  end

  // A queued beat dropped for a replaced arm is logged at once, but its count has to wait for a
  // cycle without an inbound stray, because the counter takes one event of a class per cycle.
  // Such drops can come every cycle while strays do, so they wait in a small counter. It never
  // passes the inbound queue depth, because every drop frees a queue entry that only a cycle
  // without a stray can fill again.
  localparam LATE_W = 4;
  reg [LATE_W-1:0] late_cnt;

  assign late_drop = iq_pop && !iq_arm_kept;
  assign late_report = (late_cnt != {LATE_W{1'b0}}) && !in_stray;
  assign late_node = iq_src;
  assign late_info = {
    iq_snp ? VH_DAT_SNP_DATA : VH_DAT_WR_DATA,
    iq_addr[0],
    3'd0,
    iq_buf[VH_BUF_W-1],
    iq_gen,
    iq_buf[VH_BUF_W-1] ? {3'd0, iq_buf[VH_BI_W-1:0]} : iq_buf[VH_TRK_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_cnt <= {LATE_W{1'b0}};
    else
      late_cnt <= late_cnt + {{(LATE_W - 1) {1'b0}}, late_drop} -
          {{(LATE_W - 1) {1'b0}}, late_report};
  end

endmodule
