rtl/nks_qrd_pkg.sv
rtl/models/fakeregfile_64x64.sv
rtl/nks_ram_1r1w.sv
rtl/nks_qrd_regs.sv
rtl/nks_qrd_rsqrt.sv
rtl/nks_qrd_load.sv
rtl/nks_qrd_step.sv
rtl/nks_qrd_form.sv
rtl/nks_qrd_ring.sv
rtl/nks_qrd_apply.sv
rtl/nks_qrd_out.sv
rtl/nks_qrd_top.sv
