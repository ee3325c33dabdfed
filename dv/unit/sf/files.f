+incdir+rtl/include
rtl/common/vh_ram_1r1w.v
rtl/common/vh_secded_enc.v
rtl/common/vh_tag_dec.v
rtl/common/vh_secded_dec.v
rtl/sf/vh_sf_bi.v
rtl/sf/vh_sf_bi_slot.v
rtl/sf/vh_sf_bi_send.v
rtl/sf/vh_sf_row.v
rtl/sf/vh_sf_pipe.v
rtl/sf/vh_sf_way.v
rtl/sf/vh_sf.v
rtl/chk/vh_sf_chk.sv
dv/unit/sf/tb_sf.sv
