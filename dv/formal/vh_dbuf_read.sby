[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_dbuf_read_formal -I . vh_rr_arb.v vh_ram_1r1w.v vh_secded_enc.v vh_secded_dec.v vh_dbuf_merge.v vh_dbuf_read_addr.v vh_dbuf_read.v vh_dbuf_read_formal.sv
prep -top vh_dbuf_read_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/include/vh_flit.vh
../../rtl/include/vh_dbuf.vh
../../rtl/common/vh_rr_arb.v
../../rtl/common/vh_ram_1r1w.v
../../rtl/common/vh_secded_enc.v
../../rtl/common/vh_secded_dec.v
../../rtl/dbuf/vh_dbuf_merge.v
../../rtl/dbuf/vh_dbuf_read_addr.v
../../rtl/dbuf/vh_dbuf_read.v
vh_dbuf_read_formal.sv
