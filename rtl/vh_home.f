+incdir+rtl/include
rtl/amo/vh_amo.v
rtl/arb/vh_arb.v
rtl/arb/vh_arb_owed.v
rtl/arb/vh_arb_hold.v
rtl/cmp/vh_cmp.v
rtl/common/vh_ffs.v
rtl/common/vh_fifo.v
rtl/common/vh_ram_1p.v
rtl/common/vh_ram_1r1w.v
rtl/common/vh_rr_arb.v
rtl/common/vh_rst_sync.v
rtl/common/vh_secded_dec.v
rtl/common/vh_secded_beat_dec.v
rtl/common/vh_secded_beat_enc.v
rtl/common/vh_secded_enc.v
rtl/common/vh_tag_dec.v
rtl/dbuf/vh_dbuf.v
rtl/dbuf/vh_dbuf_arm.v
rtl/dbuf/vh_dbuf_owe.v
rtl/dbuf/vh_dbuf_place.v
rtl/dbuf/vh_dbuf_read.v
rtl/dbuf/vh_dbuf_read_addr.v
rtl/dbuf/vh_dbuf_merge.v
rtl/egr/vh_egr.v
rtl/egr/vh_egr_chan.v
rtl/excl/vh_excl.v
rtl/ing/vh_ing.v
rtl/ing/vh_ing_crd.v
rtl/lld/vh_lld.v
rtl/lld/vh_lld_rtn.v
rtl/lld/vh_lld_scrub.v
rtl/lld/vh_lld_fill.v
rtl/llt/vh_llt.v
rtl/mem/vh_mem.v
rtl/mem/vh_mem_wd.v
rtl/mem/vh_mem_axi_addr.v
rtl/mem/vh_mem_wq.v
rtl/mem/vh_mem_rtn.v
rtl/mem/vh_mem_ev.v
rtl/mem/vh_mem_serve.v
rtl/mem/vh_mem_slots.v
rtl/mem/vh_mem_rows.v
rtl/ras/vh_ras.v
rtl/ras/vh_fence.v
rtl/regs/vh_regs.v
rtl/sf/vh_sf.v
rtl/sf/vh_sf_bi.v
rtl/sf/vh_sf_bi_slot.v
rtl/sf/vh_sf_bi_send.v
rtl/sf/vh_sf_row.v
rtl/sf/vh_sf_pipe.v
rtl/sf/vh_sf_way.v
rtl/snp/vh_snp_jobs.v
rtl/snp/vh_snp_send.v
rtl/snp/vh_snp_rsp.v
rtl/snp/vh_snp_report.v
rtl/snp/vh_snp.v
rtl/trk/vh_dir_io.v
rtl/trk/vh_dir_req.v
rtl/trk/vh_dir_dec.v
rtl/trk/vh_dir_stage.v
rtl/trk/vh_trk.v
rtl/trk/vh_trk_cam.v
rtl/trk/vh_trk_p0_choice.v
rtl/trk/vh_trk_p0.v
rtl/trk/vh_trk_timer.v
rtl/trk/vh_trk_hold.v
rtl/trk/vh_trk_wait.v
rtl/trk/vh_trk_address.v
rtl/trk/vh_trk_request.v
rtl/trk/vh_trk_result.v
rtl/trk/vh_trk_seq.v
rtl/trk/vh_trk_progress.v
rtl/trk/vh_trk_pend.v
rtl/trk/vh_trk_send.v
rtl/trk/vh_trk_pin.v
rtl/trk/vh_trk_restore.v
rtl/vh_home.v
