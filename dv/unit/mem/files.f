+incdir+rtl/include
rtl/common/vh_ffs.v
rtl/common/vh_fifo.v
rtl/common/vh_ram_1r1w.v
rtl/common/vh_rr_arb.v
rtl/common/vh_secded_enc.v
rtl/common/vh_secded_dec.v
rtl/common/vh_secded_beat_dec.v
rtl/common/vh_secded_beat_enc.v
rtl/mem/vh_mem_wd.v
rtl/mem/vh_mem_axi_addr.v
rtl/mem/vh_mem_wq.v
rtl/mem/vh_mem_rtn.v
rtl/mem/vh_mem_ev.v
rtl/mem/vh_mem_serve.v
rtl/mem/vh_mem_slots.v
rtl/mem/vh_mem_rows.v
rtl/mem/vh_mem.v
rtl/chk/vh_fifo_chk.sv
rtl/chk/vh_mem_chk.sv
dv/unit/mem/tb_mem.sv
