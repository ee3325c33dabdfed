[tasks]
chunk0
chunk1
chunk2
chunk3
chunk0_1
chunk0_2
chunk0_3
chunk1_2
chunk1_3
chunk2_3

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
chunk0: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=0 -G CHUNK_B=0 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk1: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=1 -G CHUNK_B=1 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk2: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=2 -G CHUNK_B=2 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk3: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=3 -G CHUNK_B=3 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk0_1: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=0 -G CHUNK_B=1 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk0_2: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=0 -G CHUNK_B=2 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk0_3: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=0 -G CHUNK_B=3 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk1_2: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=1 -G CHUNK_B=2 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk1_3: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=1 -G CHUNK_B=3 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
chunk2_3: read_slang --top vh_secded_beat_formal -I . -G CHUNK_A=2 -G CHUNK_B=3 vh_secded_enc.v vh_secded_dec.v vh_secded_beat_enc.v vh_secded_beat_dec.v vh_secded_beat_formal.sv
prep -top vh_secded_beat_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/common/vh_secded_enc.v
../../rtl/common/vh_secded_dec.v
../../rtl/common/vh_secded_beat_enc.v
../../rtl/common/vh_secded_beat_dec.v
vh_secded_beat_formal.sv
