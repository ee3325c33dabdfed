+incdir+rtl/include
rtl/common/vh_fifo.v
rtl/chk/vh_fifo_chk.sv
rtl/ing/vh_ing_crd.v
rtl/ing/vh_ing.v
rtl/chk/vh_ing_chk.sv
rtl/egr/vh_egr_chan.v
rtl/egr/vh_egr.v
rtl/chk/vh_egr_chk.sv
dv/unit/ing/tb_ing.sv
