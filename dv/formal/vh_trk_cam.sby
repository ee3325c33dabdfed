[options]
mode bmc
depth 10
timeout 600

[engines]
abc bmc3

[script]
read_slang --top vh_trk_cam_formal vh_trk_cam.v vh_trk_cam_formal.sv
prep -top vh_trk_cam_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/trk/vh_trk_cam.v
vh_trk_cam_formal.sv
