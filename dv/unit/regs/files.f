+incdir+rtl/include
+incdir+dv/unit/regs
rtl/common/vh_ffs.v
rtl/regs/vh_regs.v
rtl/ras/vh_ras.v
rtl/chk/vh_regs_chk.sv
rtl/chk/vh_ras_chk.sv
dv/unit/regs/tb_regs.sv
