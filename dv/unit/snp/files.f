+incdir+rtl/include
rtl/common/vh_rr_arb.v
rtl/common/vh_ffs.v
rtl/common/vh_ram_1r1w.v
rtl/snp/vh_snp_jobs.v
rtl/snp/vh_snp_send.v
rtl/snp/vh_snp_rsp.v
rtl/snp/vh_snp_report.v
rtl/snp/vh_snp.v
rtl/chk/vh_snp_chk.sv
dv/unit/snp/tb_snp.sv
