// Far atomic ALU. The tracker posts one operation per tracker, and we start one pending
// operation per cycle in round-robin order: read the target beat and the operand from the
// line buffer, align, compute, and write the beat back through the buffer's second write
// port. The read request leaves from a register that is loaded with the next pick, or with a
// new post when nothing is pending, so the buffer's read port sees no arbiter delay. A write that meets backpressure holds the last stage, and
// the operations behind it are sent back to pending and read again later, which is safe
// because nothing else writes a buffer while its atomic runs.
`include "vh_widths.vh"

module vh_amo (
    input wire clk,
    input wire rst_n,

    // Posted operations
    input wire trk_amo_valid,
    input wire [`VH_TRK_W-1:0] trk_amo_trk,
    // The atomic opcodes differ only in their three low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`VH_REQ_OPC_W-1:0] trk_amo_opc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_REQ_SIZE_W-1:0] trk_amo_size,
    // Atomics are at least 4-byte aligned, so the two low offset bits are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [5:0] trk_amo_offset,
    /* verilator lint_on UNUSEDSIGNAL */

    // Completion
    output reg                 amo_trk_done_valid,
    output reg [`VH_TRK_W-1:0] amo_trk_done_trk,
    output reg                 amo_trk_done_poison,
    output reg                 amo_trk_done_wrote,

    // Line buffer read
    output wire amo_dbuf_rd_valid,
    output wire [`VH_TRK_W-1:0] amo_dbuf_rd_trk,
    output wire amo_dbuf_rd_beat,
    input wire dbuf_amo_rd_ready,
    // The buffer answers a fixed two cycles after it takes a read, so only the checker
    // watches this strobe
    /* verilator lint_off UNUSEDSIGNAL */
    input wire dbuf_amo_rd_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`VH_BEAT_W-1:0] dbuf_rd_data,
    input wire [`VH_PSN_W-1:0] dbuf_rd_poison,
    input wire [2*`VH_CHUNK_W-1:0] dbuf_amo_opnd_data,
    input wire [1:0] dbuf_amo_opnd_poison,

    // Line buffer write
    output wire amo_dbuf_wr_valid,
    output wire [`VH_TRK_W-1:0] amo_dbuf_wr_trk,
    output wire amo_dbuf_wr_beat,
    output wire [`VH_BEAT_W-1:0] amo_dbuf_wr_data,
    output wire [`VH_PSN_W-1:0] amo_dbuf_wr_poison,
    input wire dbuf_amo_wr_ready,

    // Old value for the CompData
    input  wire                   cmp_amo_rd_valid,
    input  wire [  `VH_TRK_W-1:0] cmp_amo_rd_trk,
    output reg                    amo_cmp_rd_rvalid,
    output reg  [`VH_CHUNK_W-1:0] amo_cmp_rd_data,
    output reg                    amo_cmp_rd_poison
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  // Operation fields: low three opcode bits, 64-bit size, offset of the 32-bit word
  localparam OPC_W = 3;
  localparam WORD_W = 4;
  localparam FIELD_W = OPC_W + 1 + WORD_W;
  localparam [OPC_W-1:0] OP_ADD = VH_REQ_ATOM_ADD[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_SWAP = VH_REQ_ATOM_SWAP[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_CAS = VH_REQ_ATOM_CAS[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_SMIN = VH_REQ_ATOM_SMIN[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_SMAX = VH_REQ_ATOM_SMAX[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_UMIN = VH_REQ_ATOM_UMIN[OPC_W-1:0];
  localparam [OPC_W-1:0] OP_UMAX = VH_REQ_ATOM_UMAX[OPC_W-1:0];

  // Old value word: value and poison under one code
  localparam OLD_DW = VH_CHUNK_W + 1;
  localparam OLD_W = OLD_DW + VH_ECC_W;

  // Pending operations
  reg [VH_TRK_N-1:0] op_pending;
  // The target beat is needed in the cycle of the pick, before the field RAM can answer
  reg [VH_TRK_N-1:0] op_beat;
  wire [VH_TRK_N-1:0] pick_gnt;
  wire [VH_TRK_W-1:0] pick_idx;
  wire pick_any;
  wire pick_take;
  wire hold;
  wire replay;
  wire [VH_TRK_W-1:0] replay_trk;

  // Read request register
  reg rq_valid;
  reg [VH_TRK_W-1:0] rq_trk;
  reg rq_beat;
  wire rd_take;
  wire rq_free;
  wire post_direct;

  vh_rr_arb #(
      .N(VH_TRK_N)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(op_pending),
      .arb_take(pick_take),
      .arb_gnt(pick_gnt),
      .arb_gnt_idx(pick_idx),
      .arb_any(pick_any)
  );

  // The buffer holds a read whose beat still has a memory beat in its queue. No new read
  // starts while the write stage is held, because it would only be replayed. We take the
  // hold of the previous cycle, which keeps the buffer's write placement out of its read
  // port timing. A read that starts in the first held cycle is replayed like any other.
  reg hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 1'b0;
    else hold_q <= hold;
  end

  assign amo_dbuf_rd_valid = rq_valid && !hold_q;
  assign amo_dbuf_rd_trk = rq_trk;
  assign amo_dbuf_rd_beat = rq_beat;
  assign rd_take = amo_dbuf_rd_valid && dbuf_amo_rd_ready;

  // A post skips the pending set only when that is empty, which keeps the round-robin order
  // and gives a lone atomic the same read cycle as a combinational pick would
  assign rq_free = !rq_valid || rd_take;
  assign pick_take = rq_free && pick_any;
  assign post_direct = rq_free && !pick_any && trk_amo_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rq_valid <= 1'b0;
    else if (rq_free) rq_valid <= pick_any || trk_amo_valid;
  end

  always @(posedge clk) begin
    if (pick_take) begin
      rq_trk  <= pick_idx;
      rq_beat <= op_beat[pick_idx];
    end else if (post_direct) begin
      rq_trk  <= trk_amo_trk;
      rq_beat <= trk_amo_offset[5];
    end
  end

  wire [VH_TRK_N-1:0] post_onehot = {{(VH_TRK_N - 1) {1'b0}}, trk_amo_valid && !post_direct} <<
      trk_amo_trk;
  wire [VH_TRK_N-1:0] replay_onehot = {{(VH_TRK_N - 1) {1'b0}}, replay} << replay_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_pending <= {VH_TRK_N{1'b0}};
    else
      op_pending <= (op_pending & ~(pick_gnt &{VH_TRK_N{pick_take}})) | post_onehot | replay_onehot;
  end

  always @(posedge clk) begin
    if (trk_amo_valid) op_beat[trk_amo_trk] <= trk_amo_offset[5];
  end

  // Field store, read when a pending operation is picked
  wire [FIELD_W-1:0] post_fields = {
    trk_amo_opc[OPC_W-1:0], trk_amo_size == 3'd3, trk_amo_offset[5:2]
  };
  wire [FIELD_W-1:0] field_rdata;

  vh_ram_1r1w #(
      .DEPTH(VH_TRK_N),
      .WIDTH(FIELD_W)
  ) u_fields (
      .clk(clk),
      .ram_re(rd_take),
      .ram_raddr(rq_trk),
      .ram_rdata(field_rdata),
      .ram_we(trk_amo_valid),
      .ram_waddr(trk_amo_trk),
      .ram_wdata(post_fields)
  );

  // Stages Q1 and Q2: the buffer answers two cycles after it takes the read
  reg q1_valid;
  reg q2_valid;
  reg [VH_TRK_W-1:0] q1_trk;
  reg [VH_TRK_W-1:0] q2_trk;
  reg [FIELD_W-1:0] q2_fields;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid <= 1'b0;
      q2_valid <= 1'b0;
    end else begin
      q1_valid <= rd_take;
      q2_valid <= q1_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_take) q1_trk <= rq_trk;
    q2_trk    <= q1_trk;
    q2_fields <= field_rdata;
  end

  assign replay_trk = q2_trk;

  // Stage S1: align the target word and the operands, then one add and the compares side by
  // side, and merge the result into the beat. The beat and the operands come from flops at
  // the buffer's read output, so the alignment costs only a few mux levels ahead of the add.
  wire [OPC_W-1:0] q2_opc = q2_fields[FIELD_W-1-:OPC_W];
  wire q2_wide = q2_fields[WORD_W];
  wire [WORD_W-1:0] q2_word = q2_fields[WORD_W-1:0];
  wire [1:0] q2_chunk_sel = q2_word[2:1];
  wire [VH_CHUNK_W-1:0] rd_chunk = dbuf_rd_data[q2_chunk_sel*VH_CHUNK_W+:VH_CHUNK_W];
  wire [31:0] rd_half = q2_word[0] ? rd_chunk[63:32] : rd_chunk[31:0];

  wire [VH_CHUNK_W-1:0] s1_a = q2_wide ? rd_chunk : {32'd0, rd_half};
  wire [VH_CHUNK_W-1:0] s1_b = q2_wide ? dbuf_amo_opnd_data[63:0] :
      {32'd0, dbuf_amo_opnd_data[31:0]};
  wire [VH_CHUNK_W-1:0] s1_c = q2_wide ? dbuf_amo_opnd_data[127:64] :
      {32'd0, dbuf_amo_opnd_data[95:64]};
  wire s1_b_poison = dbuf_amo_opnd_poison[0] | ((q2_opc == OP_CAS) & dbuf_amo_opnd_poison[1]);

  // Flipping the sign bit turns the signed compare into an unsigned one
  wire [VH_CHUNK_W-1:0] sign_flip = q2_wide ? {1'b1, 63'd0} : {32'd0, 1'b1, 31'd0};
  wire [VH_CHUNK_W-1:0] s1_sum = s1_a + s1_b;
  wire s1_ult = s1_a < s1_b;
  wire s1_slt = (s1_a ^ sign_flip) < (s1_b ^ sign_flip);
  wire s1_eq = s1_a == s1_c;

  reg [VH_CHUNK_W-1:0] s1_result;
  always @* begin
    case (q2_opc)
      OP_ADD:  s1_result = s1_sum;
      OP_SWAP: s1_result = s1_b;
      OP_CAS:  s1_result = s1_b;
      OP_SMIN: s1_result = s1_slt ? s1_a : s1_b;
      OP_SMAX: s1_result = s1_slt ? s1_b : s1_a;
      OP_UMIN: s1_result = s1_ult ? s1_a : s1_b;
      OP_UMAX: s1_result = s1_ult ? s1_b : s1_a;
      default: s1_result = s1_a;
    endcase
  end

  wire s1_tgt_poison = dbuf_rd_poison[q2_chunk_sel];
  wire [VH_CHUNK_W-1:0] s1_new_chunk = q2_wide ? s1_result :
      (q2_word[0] ? {s1_result[31:0], rd_chunk[31:0]} : {rd_chunk[63:32], s1_result[31:0]});
  wire s1_write = !s1_tgt_poison && ((q2_opc != OP_CAS) || s1_eq);

  reg s2_valid;
  reg [VH_TRK_W-1:0] s2_trk;
  reg s2_beat_sel;
  reg [VH_BEAT_W-1:0] s2_beat;
  reg [VH_PSN_W-1:0] s2_beat_poison;
  reg s2_write;

  assign hold   = s2_valid && s2_write && !dbuf_amo_wr_ready;
  assign replay = q2_valid && hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (!hold) s2_valid <= q2_valid;
  end

  integer c;
  always @(posedge clk) begin
    if (q2_valid && !hold) begin
      s2_trk      <= q2_trk;
      s2_beat_sel <= q2_word[WORD_W-1];
      s2_write    <= s1_write;
      for (c = 0; c < VH_CHUNK_N; c = c + 1) begin
        if (q2_chunk_sel == c[1:0]) begin
          s2_beat[c*VH_CHUNK_W+:VH_CHUNK_W] <= s1_new_chunk;
          // A poisoned operand leaves its result poisoned rather than silently good
          s2_beat_poison[c] <= s1_b_poison;
        end else begin
          s2_beat[c*VH_CHUNK_W+:VH_CHUNK_W] <= dbuf_rd_data[c*VH_CHUNK_W+:VH_CHUNK_W];
          s2_beat_poison[c] <= dbuf_rd_poison[c];
        end
      end
    end
  end

  // Write back
  assign amo_dbuf_wr_valid  = s2_valid && s2_write;
  assign amo_dbuf_wr_trk    = s2_trk;
  assign amo_dbuf_wr_beat   = s2_beat_sel;
  assign amo_dbuf_wr_data   = s2_beat;
  assign amo_dbuf_wr_poison = s2_beat_poison;

  // Completion
  // An operation is reported done as it enters S2, a cycle before its write can land. Once
  // there it is never replayed, and the buffer holds every other read of the beat while the
  // write is outstanding, so the final pass may start at once.
  wire s2_enter = q2_valid && !hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) amo_trk_done_valid <= 1'b0;
    else amo_trk_done_valid <= s2_enter;
  end

  always @(posedge clk) begin
    if (s2_enter) begin
      amo_trk_done_trk    <= q2_trk;
      amo_trk_done_poison <= s1_tgt_poison;
      amo_trk_done_wrote  <= s1_write;
    end
  end

  // Old value store
  wire [VH_ECC_W-1:0] old_check;
  wire [   OLD_W-1:0] old_rdata;

  vh_secded_enc #(
      .DW(OLD_DW),
      .CW(VH_ECC_W)
  ) u_old_enc (
      .enc_data_i ({s1_tgt_poison, s1_a}),
      .enc_check_o(old_check)
  );

  vh_ram_1r1w #(
      .DEPTH(VH_TRK_N),
      .WIDTH(OLD_W)
  ) u_old_ram (
      .clk(clk),
      .ram_re(cmp_amo_rd_valid),
      .ram_raddr(cmp_amo_rd_trk),
      .ram_rdata(old_rdata),
      .ram_we(s2_enter),
      .ram_waddr(q2_trk),
      .ram_wdata({old_check, s1_tgt_poison, s1_a})
  );

  reg                 old_rd_valid;
  wire [  OLD_DW-1:0] old_fixed;
  wire                old_ue;
  // A corrected single-bit error in the old value needs no action
  /* verilator lint_off UNUSEDSIGNAL */
  wire                old_ce;
  wire [VH_ECC_W-1:0] old_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  vh_secded_dec #(
      .DW(OLD_DW),
      .CW(VH_ECC_W)
  ) u_old_dec (
      .dec_data_i    (old_rdata[OLD_DW-1:0]),
      .dec_check_i   (old_rdata[OLD_W-1:OLD_DW]),
      .dec_data_o    (old_fixed),
      .dec_ce_o      (old_ce),
      .dec_ue_o      (old_ue),
      .dec_syndrome_o(old_syndrome)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_rd_valid      <= 1'b0;
      amo_cmp_rd_rvalid <= 1'b0;
    end else begin
      old_rd_valid      <= cmp_amo_rd_valid;
      amo_cmp_rd_rvalid <= old_rd_valid;
    end
  end

  // An uncorrectable old value goes out poisoned
  always @(posedge clk) begin
    amo_cmp_rd_data   <= old_fixed[VH_CHUNK_W-1:0];
    amo_cmp_rd_poison <= old_fixed[VH_CHUNK_W] | old_ue;
  end

endmodule
