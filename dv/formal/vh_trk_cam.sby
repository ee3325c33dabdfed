[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top vh_trk_cam_formal vh_trk_cam.v vh_trk_cam_formal.sv
prep -top vh_trk_cam_formal
# Successor pointers as flip-flops, so the chain invariants see them bit by bit
memory_map
opt -fast

[files]
../../rtl/include/vh_widths.vh
../../rtl/trk/vh_trk_cam.v
vh_trk_cam_formal.sv
