+incdir+rtl/include
rtl/common/vh_rr_arb.v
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
rtl/trk/vh_dir_io.v
rtl/trk/vh_dir_req.v
rtl/trk/vh_dir_dec.v
rtl/trk/vh_dir_stage.v
rtl/trk/vh_trk.v
rtl/chk/vh_trk_cam_chk.sv
rtl/chk/vh_trk_chk.sv
rtl/chk/vh_trk_fence_chk.sv
rtl/chk/vh_trk_p0_chk.sv
rtl/chk/vh_trk_seq_chk.sv
rtl/chk/vh_trk_send_chk.sv
dv/unit/trk/tb_trk.sv
