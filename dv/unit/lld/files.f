+incdir+rtl/include
rtl/common/vh_ram_1p.v
rtl/common/vh_rr_arb.v
rtl/common/vh_secded_enc.v
rtl/common/vh_secded_dec.v
rtl/common/vh_secded_beat_dec.v
rtl/common/vh_secded_beat_enc.v
rtl/lld/vh_lld.v
rtl/lld/vh_lld_rtn.v
rtl/lld/vh_lld_scrub.v
rtl/lld/vh_lld_fill.v
rtl/chk/vh_lld_chk.sv
rtl/chk/vh_lld_rtn_chk.sv
dv/unit/lld/tb_lld.sv
