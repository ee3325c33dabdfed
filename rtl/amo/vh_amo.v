// Far atomic ALU. The tracker posts one operation per tracker; we pick pending ones in
// round-robin order, read the target beat from the line buffer and the operand from the
// operand store, compute in two stages and write the beat back through the buffer's
// second write port. The old value is kept per tracker for the one-beat CompData.
module vh_amo (
    clk,
    rst_n,
    trk_amo_valid,
    trk_amo_trk,
    trk_amo_opc,
    trk_amo_size,
    trk_amo_offset,
    amo_trk_done_valid,
    amo_trk_done_trk,
    amo_trk_done_poison,
    amo_trk_done_wrote,
    amo_dbuf_rd_valid,
    amo_dbuf_rd_trk,
    amo_dbuf_rd_beat,
    dbuf_amo_rd_ready,
    dbuf_amo_rd_rvalid,
    dbuf_rd_data,
    dbuf_rd_poison,
    dbuf_amo_opnd_data,
    dbuf_amo_opnd_poison,
    amo_dbuf_wr_valid,
    amo_dbuf_wr_trk,
    amo_dbuf_wr_beat,
    amo_dbuf_wr_data,
    amo_dbuf_wr_poison,
    dbuf_amo_wr_ready,
    cmp_amo_rd_valid,
    cmp_amo_rd_trk,
    amo_cmp_rd_rvalid,
    amo_cmp_rd_data,
    amo_cmp_rd_poison
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  input wire clk;
  input wire rst_n;
  input wire trk_amo_valid;
  input wire [VH_TRK_W-1:0] trk_amo_trk;
  input wire [VH_REQ_OPC_W-1:0] trk_amo_opc;
  input wire [VH_REQ_SIZE_W-1:0] trk_amo_size;
  // Atomics are at least 4-byte aligned, so the two low offset bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VH_LINE_LSB-1:0] trk_amo_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg amo_trk_done_valid;
  output reg [VH_TRK_W-1:0] amo_trk_done_trk;
  output reg amo_trk_done_poison;
  output reg amo_trk_done_wrote;
  output wire amo_dbuf_rd_valid;
  output wire [VH_TRK_W-1:0] amo_dbuf_rd_trk;
  output wire amo_dbuf_rd_beat;
  input wire dbuf_amo_rd_ready;
  input wire dbuf_amo_rd_rvalid;
  input wire [VH_BEAT_W-1:0] dbuf_rd_data;
  input wire [VH_PSN_W-1:0] dbuf_rd_poison;
  input wire [2*VH_CHUNK_W-1:0] dbuf_amo_opnd_data;
  input wire [1:0] dbuf_amo_opnd_poison;
  output wire amo_dbuf_wr_valid;
  output wire [VH_TRK_W-1:0] amo_dbuf_wr_trk;
  output wire amo_dbuf_wr_beat;
  output wire [VH_BEAT_W-1:0] amo_dbuf_wr_data;
  output wire [VH_PSN_W-1:0] amo_dbuf_wr_poison;
  input wire dbuf_amo_wr_ready;
  input wire cmp_amo_rd_valid;
  input wire [VH_TRK_W-1:0] cmp_amo_rd_trk;
  output reg amo_cmp_rd_rvalid;
  output reg [VH_CHUNK_W-1:0] amo_cmp_rd_data;
  output reg amo_cmp_rd_poison;

  localparam ST_IDLE = 2'd0;
  localparam ST_READ = 2'd1;
  localparam ST_EXEC = 2'd2;
  localparam ST_WRITE = 2'd3;

  // Old value word: value and poison under one code
  localparam OLD_DW = 65;
  localparam OLD_W = OLD_DW + VH_ECC_W;

  // Pending operations
  reg  [    VH_TRK_N-1:0] op_pending;
  reg  [VH_REQ_OPC_W-1:0] op_opc     [0:VH_TRK_N-1];
  reg                     op_wide    [0:VH_TRK_N-1];
  reg  [             3:0] op_offset  [0:VH_TRK_N-1];

  reg  [             1:0] amo_state;
  wire [    VH_TRK_N-1:0] pick_gnt;
  wire [    VH_TRK_W-1:0] pick_idx;
  wire                    pick_any;
  wire                    read_take;

  vh_rr_arb #(
      .N(VH_TRK_N)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .arb_req(op_pending),
      .arb_take(read_take),
      .arb_gnt(pick_gnt),
      .arb_gnt_idx(pick_idx),
      .arb_any(pick_any)
  );

  assign amo_dbuf_rd_valid = (amo_state == ST_IDLE) && pick_any;
  assign amo_dbuf_rd_trk   = pick_idx;
  assign amo_dbuf_rd_beat  = op_offset[pick_idx][3];
  assign read_take         = amo_dbuf_rd_valid && dbuf_amo_rd_ready;

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_pending <= {VH_TRK_N{1'b0}};
    end else begin
      for (t = 0; t < VH_TRK_N; t = t + 1) begin
        if (trk_amo_valid && trk_amo_trk == t[VH_TRK_W-1:0]) op_pending[t] <= 1'b1;
        else if (read_take && pick_gnt[t]) op_pending[t] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (trk_amo_valid) begin
      op_opc[trk_amo_trk]    <= trk_amo_opc;
      op_wide[trk_amo_trk]   <= (trk_amo_size == 3'd3);
      op_offset[trk_amo_trk] <= trk_amo_offset[5:2];
    end
  end

  // Operation in flight
  reg  [VH_TRK_W-1:0] cur_trk;
  reg  [         4:0] cur_opc;
  reg                 cur_wide;
  reg  [         3:0] cur_offset;

  reg  [         1:0] amo_state_next;
  wire                write_done;

  always @* begin
    amo_state_next = amo_state;
    case (amo_state)
      ST_IDLE:  if (read_take) amo_state_next = ST_READ;
      ST_READ:  if (dbuf_amo_rd_rvalid) amo_state_next = ST_EXEC;
      ST_EXEC:  amo_state_next = ST_WRITE;
      ST_WRITE: if (write_done) amo_state_next = ST_IDLE;
      default:  amo_state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) amo_state <= ST_IDLE;
    else amo_state <= amo_state_next;
  end

  always @(posedge clk) begin
    if (read_take) begin
      cur_trk    <= pick_idx;
      cur_opc    <= op_opc[pick_idx];
      cur_wide   <= op_wide[pick_idx];
      cur_offset <= op_offset[pick_idx];
    end
  end

  // Stage 1: align operands, add and compare
  reg [255:0] s1_beat;
  reg [3:0] s1_beat_poison;
  reg [63:0] s1_chunk;
  reg s1_chunk_poison;
  reg [63:0] s1_old;
  reg [63:0] s1_operand;
  reg s1_operand_poison;
  reg [63:0] s1_sum;
  reg s1_slt;
  reg s1_ult;
  reg s1_eq;

  wire [1:0] chunk_sel = cur_offset[2:1];
  wire [63:0] rd_chunk = dbuf_rd_data[chunk_sel*VH_CHUNK_W+:VH_CHUNK_W];
  wire rd_chunk_poison = dbuf_rd_poison[chunk_sel];
  wire [31:0] rd_half = cur_offset[0] ? rd_chunk[63:32] : rd_chunk[31:0];
  wire [63:0] op_a = cur_wide ? rd_chunk : {32'd0, rd_half};
  wire [63:0] op_b = cur_wide ? dbuf_amo_opnd_data[63:0] : {32'd0, dbuf_amo_opnd_data[31:0]};
  wire [63:0] op_c = cur_wide ? dbuf_amo_opnd_data[127:64] : {32'd0, dbuf_amo_opnd_data[95:64]};
  wire [63:0] sx_a = cur_wide ? rd_chunk : {{32{rd_half[31]}}, rd_half};
  wire [ 63:0] sx_b = cur_wide ? dbuf_amo_opnd_data[63:0] :
      {{32{dbuf_amo_opnd_data[31]}}, dbuf_amo_opnd_data[31:0]};
  wire is_cas = (cur_opc == VH_REQ_ATOM_CAS);

  always @(posedge clk) begin
    if (amo_state == ST_READ && dbuf_amo_rd_rvalid) begin
      s1_beat           <= dbuf_rd_data;
      s1_beat_poison    <= dbuf_rd_poison;
      s1_chunk          <= rd_chunk;
      s1_chunk_poison   <= rd_chunk_poison;
      s1_old            <= op_a;
      s1_operand        <= op_b;
      s1_operand_poison <= dbuf_amo_opnd_poison[0] | (is_cas & dbuf_amo_opnd_poison[1]);
      s1_sum            <= op_a + op_b;
      s1_slt            <= $signed(sx_a) < $signed(sx_b);
      s1_ult            <= op_a < op_b;
      s1_eq             <= op_a == op_c;
    end
  end

  // Stage 2: pick the result and merge it into the beat
  reg [63:0] result;
  always @* begin
    case (cur_opc)
      VH_REQ_ATOM_ADD:  result = s1_sum;
      VH_REQ_ATOM_SWAP: result = s1_operand;
      VH_REQ_ATOM_CAS:  result = s1_operand;
      VH_REQ_ATOM_SMIN: result = s1_slt ? s1_old : s1_operand;
      VH_REQ_ATOM_SMAX: result = s1_slt ? s1_operand : s1_old;
      VH_REQ_ATOM_UMIN: result = s1_ult ? s1_old : s1_operand;
      VH_REQ_ATOM_UMAX: result = s1_ult ? s1_operand : s1_old;
      default:          result = s1_old;
    endcase
  end

  reg [63:0] s2_old;
  reg [255:0] s2_beat;
  reg [3:0] s2_beat_poison;
  reg s2_tgt_poison;
  reg s2_write;
  reg s2_write_sent;

  wire [63:0] new_chunk = cur_wide ? result :
      (cur_offset[0] ? {result[31:0], s1_chunk[31:0]} : {s1_chunk[63:32], result[31:0]});
  wire do_write = !s1_chunk_poison && (!(cur_opc == VH_REQ_ATOM_CAS) || s1_eq);

  integer c;
  always @(posedge clk) begin
    if (amo_state == ST_EXEC) begin
      s2_old        <= cur_wide ? s1_old : {32'd0, s1_old[31:0]};
      s2_tgt_poison <= s1_chunk_poison;
      s2_write      <= do_write;
      for (c = 0; c < VH_CHUNK_N; c = c + 1) begin
        if (cur_offset[2:1] == c[1:0]) begin
          s2_beat[c*VH_CHUNK_W+:VH_CHUNK_W] <= new_chunk;
          // A poisoned operand leaves its result poisoned rather than silently good
          s2_beat_poison[c] <= s1_operand_poison;
        end else begin
          s2_beat[c*VH_CHUNK_W+:VH_CHUNK_W] <= s1_beat[c*VH_CHUNK_W+:VH_CHUNK_W];
          s2_beat_poison[c] <= s1_beat_poison[c];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_write_sent <= 1'b0;
    else if (amo_state == ST_EXEC) s2_write_sent <= 1'b0;
    else if (amo_dbuf_wr_valid && dbuf_amo_wr_ready) s2_write_sent <= 1'b1;
  end

  assign amo_dbuf_wr_valid  = (amo_state == ST_WRITE) && s2_write && !s2_write_sent;
  assign amo_dbuf_wr_trk    = cur_trk;
  assign amo_dbuf_wr_beat   = cur_offset[3];
  assign amo_dbuf_wr_data   = s2_beat;
  assign amo_dbuf_wr_poison = s2_beat_poison;
  assign write_done         = !s2_write || (amo_dbuf_wr_valid && dbuf_amo_wr_ready);

  // Completion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) amo_trk_done_valid <= 1'b0;
    else amo_trk_done_valid <= (amo_state == ST_WRITE) && write_done;
  end

  always @(posedge clk) begin
    amo_trk_done_trk    <= cur_trk;
    amo_trk_done_poison <= s2_tgt_poison;
    amo_trk_done_wrote  <= s2_write;
  end

  // Old value store
  wire [VH_ECC_W-1:0] old_check;
  wire [   OLD_W-1:0] old_rdata;
  wire                old_we = (amo_state == ST_WRITE) && write_done;

  vh_secded_enc #(
      .DW(OLD_DW),
      .CW(VH_ECC_W)
  ) u_old_enc (
      .enc_data_i ({s2_tgt_poison, s2_old}),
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
      .ram_we(old_we),
      .ram_waddr(cur_trk),
      .ram_wdata({old_check, s2_tgt_poison, s2_old})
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

  // An uncorrectable old value goes out poisoned; a single-bit error is simply corrected
  always @(posedge clk) begin
    amo_cmp_rd_data   <= old_fixed[63:0];
    amo_cmp_rd_poison <= old_fixed[64] | old_ue;
  end

endmodule
