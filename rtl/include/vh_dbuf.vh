// Line buffer definitions, included inside the vh_dbuf module bodies after vh_params.vh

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
