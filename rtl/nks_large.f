rtl/nks_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/nks_ram_1r1w.sv
rtl/nks_ctx_regs.sv
rtl/nks_ctx_load.sv
rtl/nks_ctx_ring.sv
rtl/nks_admit.sv
rtl/nks_ctx.sv
rtl/nks_babai_row.sv
rtl/nks_babai.sv
rtl/nks_expand.sv
rtl/nks_merge_bank.sv
rtl/nks_merge.sv
rtl/nks_cancel.sv
rtl/nks_llr_capture.sv
rtl/nks_llr_final.sv
rtl/nks_llr.sv
rtl/nks_out.sv
rtl/nks_lane.sv
rtl/nks_top.sv
