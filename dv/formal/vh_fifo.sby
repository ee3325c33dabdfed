[tasks]
depth3
depth4

[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc bitwuzla

[script]
depth3: read_slang --top vh_fifo_formal -G DEPTH=3 vh_fifo.v vh_fifo_formal.sv
depth4: read_slang --top vh_fifo_formal -G DEPTH=4 vh_fifo.v vh_fifo_formal.sv
prep -top vh_fifo_formal

[files]
../../rtl/common/vh_fifo.v
vh_fifo_formal.sv
