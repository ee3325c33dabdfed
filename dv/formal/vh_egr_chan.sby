[tasks]
mesh15
mesh3

[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
mesh15: read_slang --top vh_egr_chan_formal -I . -G MESH_N=15 vh_egr_chan.v vh_egr_chan_formal.sv
mesh3: read_slang --top vh_egr_chan_formal -I . -G MESH_N=3 vh_egr_chan.v vh_egr_chan_formal.sv
prep -top vh_egr_chan_formal

[files]
../../rtl/include/vh_widths.vh
../../rtl/include/vh_params.vh
../../rtl/egr/vh_egr_chan.v
vh_egr_chan_formal.sv
