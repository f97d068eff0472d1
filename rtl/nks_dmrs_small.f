+define+NKS_BUILD_SMALL
rtl/nks_dmrs_tables_pkg.sv
rtl/nks_dmrs_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/nks_ram_1r1w.sv
rtl/nks_dmrs_regs.sv
rtl/nks_dmrs_job.sv
rtl/nks_dmrs_seq.sv
rtl/nks_dmrs_despread_sums.sv
rtl/nks_dmrs_despread.sv
rtl/nks_dmrs_noise.sv
rtl/nks_dmrs_smooth.sv
rtl/nks_dmrs_out.sv
rtl/nks_dmrs_top.sv
