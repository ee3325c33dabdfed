rtl/chk/vh_amo_chk.sv
rtl/chk/vh_arb_chk.sv
rtl/chk/vh_arb_hold_chk.sv
rtl/chk/vh_arb_owed_chk.sv
rtl/chk/vh_cmp_chk.sv
rtl/chk/vh_dbuf_chk.sv
rtl/chk/vh_egr_chk.sv
rtl/chk/vh_excl_chk.sv
rtl/chk/vh_fence_chk.sv
rtl/chk/vh_fifo_chk.sv
rtl/chk/vh_ing_chk.sv
rtl/chk/vh_lld_chk.sv
rtl/chk/vh_lld_rtn_chk.sv
rtl/chk/vh_llt_chk.sv
rtl/chk/vh_mem_chk.sv
rtl/chk/vh_ras_chk.sv
rtl/chk/vh_regs_chk.sv
rtl/chk/vh_rr_arb_chk.sv
rtl/chk/vh_sf_chk.sv
rtl/chk/vh_snp_chk.sv
rtl/chk/vh_trk_cam_chk.sv
rtl/chk/vh_trk_chk.sv
rtl/chk/vh_trk_fence_chk.sv
rtl/chk/vh_trk_p0_chk.sv
rtl/chk/vh_trk_seq_chk.sv
rtl/chk/vh_trk_send_chk.sv
