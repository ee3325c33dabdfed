// Beat SECDED pair with up to two flipped bits in the 292-bit coded beat. Each task
// places the flips in one chunk or in two chunks, which keeps every solver call small.
module vh_secded_beat_formal #(
    parameter CHUNK_A = 0,
    parameter CHUNK_B = 0
) (
    input wire [255:0] beat_data,
    input wire [  3:0] beat_poison,
    input wire [ 72:0] flip_a,
    input wire [ 72:0] flip_b
);

  `include "vh_params.vh"

  wire [VH_BEAT_CW-1:0] beat_coded;
  wire [VH_BEAT_CW-1:0] beat_stored;
  wire [VH_BEAT_W-1:0] beat_data_out;
  wire [VH_PSN_W-1:0] beat_poison_out;
  wire [VH_CHUNK_N-1:0] beat_ce;
  wire [VH_CHUNK_N-1:0] beat_ue;
  wire [VH_CHUNK_N*VH_ECC_W-1:0] beat_syndrome;

  vh_secded_beat_enc u_enc (
      .beat_data_i  (beat_data),
      .beat_poison_i(beat_poison),
      .beat_coded_o (beat_coded)
  );

  // At most one bit in each flip word, and two different bits in one chunk
  always @* begin
    assume ((flip_a & (flip_a - 1'b1)) == {VH_CHUNK_CW{1'b0}});
    assume ((flip_b & (flip_b - 1'b1)) == {VH_CHUNK_CW{1'b0}});
    assume (CHUNK_A != CHUNK_B || (flip_a & flip_b) == {VH_CHUNK_CW{1'b0}});
  end

  reg [VH_BEAT_CW-1:0] flip_beat;
  always @* begin
    flip_beat = {VH_BEAT_CW{1'b0}};
    flip_beat[CHUNK_A*VH_CHUNK_CW+:VH_CHUNK_CW] = flip_a;
    flip_beat[CHUNK_B*VH_CHUNK_CW+:VH_CHUNK_CW] =
        flip_beat[CHUNK_B*VH_CHUNK_CW+:VH_CHUNK_CW] ^ flip_b;
  end
  assign beat_stored = beat_coded ^ flip_beat;

  vh_secded_beat_dec u_dec (
      .beat_coded_i(beat_stored),
      .beat_data_o(beat_data_out),
      .beat_poison_o(beat_poison_out),
      .beat_ce_o(beat_ce),
      .beat_ue_o(beat_ue),
      .beat_syndrome_o(beat_syndrome)
  );

  reg [1:0] chunk_flips;
  reg restored;
  reg flags_ok;
  integer c;
  always @* begin
    restored = 1'b1;
    flags_ok = 1'b1;
    for (c = 0; c < VH_CHUNK_N; c = c + 1) begin
      chunk_flips = {1'b0, |flip_beat[c*VH_CHUNK_CW+:VH_CHUNK_CW]} +
          {1'b0, CHUNK_A == CHUNK_B && CHUNK_A == c && flip_a != 0 && flip_b != 0};
      if (chunk_flips != 2'd2 &&
          (beat_data_out[c*VH_CHUNK_W+:VH_CHUNK_W] != beat_data[c*VH_CHUNK_W+:VH_CHUNK_W] ||
           beat_poison_out[c] != beat_poison[c]))
        restored = 1'b0;
      if (beat_ce[c] != (chunk_flips == 2'd1) || beat_ue[c] != (chunk_flips == 2'd2))
        flags_ok = 1'b0;
    end
  end

  always @* begin
    a_secded_restored : assert (restored);
    a_secded_flags : assert (flags_ok);
  end

endmodule
