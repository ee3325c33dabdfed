+incdir+rtl/include
rtl/common/vh_ffs.v
rtl/common/vh_fifo.v
rtl/common/vh_rr_arb.v
rtl/common/vh_ram_1r1w.v
rtl/common/vh_secded_enc.v
rtl/common/vh_secded_dec.v
rtl/chk/vh_fifo_chk.sv
rtl/dbuf/vh_dbuf.v
rtl/dbuf/vh_dbuf_arm.v
rtl/dbuf/vh_dbuf_place.v
rtl/dbuf/vh_dbuf_read.v
rtl/dbuf/vh_dbuf_read_addr.v
rtl/dbuf/vh_dbuf_merge.v
rtl/dbuf/vh_dbuf_owe.v
rtl/chk/vh_dbuf_chk.sv
rtl/amo/vh_amo.v
rtl/chk/vh_amo_chk.sv
rtl/cmp/vh_cmp.v
rtl/chk/vh_cmp_chk.sv
dv/unit/amo/tb_amo.sv
