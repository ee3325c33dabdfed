+incdir+rtl/include
rtl/common/vh_ffs.v
rtl/common/vh_fifo.v
rtl/chk/vh_fifo_chk.sv
rtl/arb/vh_arb.v
rtl/chk/vh_arb_chk.sv
dv/unit/arb/tb_arb.sv
