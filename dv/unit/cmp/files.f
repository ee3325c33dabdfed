+incdir+rtl/include
rtl/common/vh_fifo.v
rtl/common/vh_rr_arb.v
rtl/common/vh_ram_1r1w.v
rtl/chk/vh_fifo_chk.sv
rtl/cmp/vh_cmp.v
rtl/chk/vh_cmp_chk.sv
dv/unit/cmp/tb_cmp.sv
