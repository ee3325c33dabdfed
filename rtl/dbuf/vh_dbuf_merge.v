// Line buffer read merge: corrects the beat from both halves and lays writer bytes over fill
// bytes. A chunk the writer covered whole keeps the writer's poison alone; any other chunk
// carries the fill's poison ORed with the writer's, and an uncorrectable chunk is poisoned.
`include "vh_widths.vh"

module vh_dbuf_merge (
    input  wire [`VH_BBEAT_CW-1:0] mg_code0,
    input  wire [`VH_BBEAT_CW-1:0] mg_code1,
    input  wire                    mg_use_wr,
    input  wire                    mg_wr_half,
    input  wire                    mg_use_fill,
    input  wire                    mg_fill_half,
    input  wire                    mg_wr_psn,
    input  wire                    mg_fill_psn,
    output reg  [  `VH_BEAT_W-1:0] mg_data,
    output reg  [    `VH_BE_W-1:0] mg_be,
    output reg  [   `VH_PSN_W-1:0] mg_poison,
    output reg  [ `VH_CHUNK_N-1:0] mg_ce,
    output reg  [ `VH_CHUNK_N-1:0] mg_ue
);

  `include "vh_params.vh"
  `include "vh_flit.vh"

  localparam BYTE_N = VH_CHUNK_W / 8;
  localparam CWORD_W = VH_CHUNK_W + 1 + BYTE_N;
  localparam CCODE_W = CWORD_W + VH_ECC_W;
  // A beat closed as missing: every strobe, poison, data 0
  localparam [CWORD_W-1:0] MISSING_WORD = {{BYTE_N{1'b1}}, 1'b1, {VH_CHUNK_W{1'b0}}};

  // Correct both halves
  wire [VH_BBEAT_CW-1:0] code[0:1];
  wire [CWORD_W-1:0] dec_word[0:1][0:VH_CHUNK_N-1];
  wire [VH_CHUNK_N-1:0] dec_ce[0:1];
  wire [VH_CHUNK_N-1:0] dec_ue[0:1];

  assign code[0] = mg_code0;
  assign code[1] = mg_code1;

  genvar gh;
  genvar gc;
  generate
    for (gh = 0; gh < 2; gh = gh + 1) begin : g_half
      for (gc = 0; gc < VH_CHUNK_N; gc = gc + 1) begin : g_dec
        // Syndromes are not logged by the buffers
        /* verilator lint_off UNUSEDSIGNAL */
        wire [VH_ECC_W-1:0] syndrome;
        /* verilator lint_on UNUSEDSIGNAL */
        vh_secded_dec #(
            .DW(CWORD_W),
            .CW(VH_ECC_W)
        ) u_dec (
            .dec_data_i    (code[gh][gc*CCODE_W+:CWORD_W]),
            .dec_check_i   (code[gh][gc*CCODE_W+CWORD_W+:VH_ECC_W]),
            .dec_data_o    (dec_word[gh][gc]),
            .dec_ce_o      (dec_ce[gh][gc]),
            .dec_ue_o      (dec_ue[gh][gc]),
            .dec_syndrome_o(syndrome)
        );
      end
    end
  endgenerate

  // Merge writer bytes over fill bytes
  reg [CWORD_W-1:0] w_word;
  reg [CWORD_W-1:0] f_word;
  reg [BYTE_N-1:0] strb;
  reg covered;
  reg f_used;
  integer c;
  integer y;

  always @* begin
    mg_data   = {VH_BEAT_W{1'b0}};
    mg_be     = {VH_BE_W{1'b0}};
    mg_poison = {VH_PSN_W{1'b0}};
    mg_ce     = {VH_CHUNK_N{1'b0}};
    mg_ue     = {VH_CHUNK_N{1'b0}};
    w_word    = {CWORD_W{1'b0}};
    f_word    = {CWORD_W{1'b0}};
    strb      = {BYTE_N{1'b0}};
    covered   = 1'b0;
    f_used    = 1'b0;
    y         = 0;
    for (c = 0; c < VH_CHUNK_N; c = c + 1) begin
      w_word = mg_wr_psn ? MISSING_WORD : dec_word[mg_wr_half][c];
      f_word = mg_fill_psn ? MISSING_WORD : dec_word[mg_fill_half][c];
      strb = mg_use_wr ? w_word[VH_CHUNK_W+1+:BYTE_N] : {BYTE_N{1'b0}};
      covered = &strb;
      f_used = mg_use_fill && !covered;
      for (y = 0; y < BYTE_N; y = y + 1) begin
        if (strb[y]) mg_data[c*VH_CHUNK_W+y*8+:8] = w_word[y*8+:8];
        else if (mg_use_fill) mg_data[c*VH_CHUNK_W+y*8+:8] = f_word[y*8+:8];
      end
      mg_be[c*BYTE_N+:BYTE_N] = mg_use_fill ? {BYTE_N{1'b1}} : strb;
      mg_ce[c] = (mg_use_wr && !mg_wr_psn && dec_ce[mg_wr_half][c]) ||
          (f_used && !mg_fill_psn && dec_ce[mg_fill_half][c]);
      mg_ue[c] = (mg_use_wr && !mg_wr_psn && dec_ue[mg_wr_half][c]) ||
          (f_used && !mg_fill_psn && dec_ue[mg_fill_half][c]);
      mg_poison[c] = mg_ue[c] || (mg_use_wr && w_word[VH_CHUNK_W]) ||
          (f_used && f_word[VH_CHUNK_W]);
    end
  end

endmodule
