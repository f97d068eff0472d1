# STATUS busy of the changed top against the unchanged one, both builds

[tasks]
small
large

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL --libmap proof.map -f gate.f -f gold.f nks_qrd_top_busy.sv --top nks_qrd_top_proof
large: read_slang -DSYNTHESIS --libmap proof.map -f gate.f -f gold.f nks_qrd_top_busy.sv --top nks_qrd_top_proof
cutpoint w:u_g*.load_busy w:u_g*.step_busy w:u_g*.form_busy w:u_g*.ring_busy w:u_g*.apply_busy w:u_g*.out_busy w:u_g*.ctx_tvalid w:u_g*.vec_tvalid w:u_g*.ord_tvalid
prep -top nks_qrd_top_busy

[files]
../../../rtl
gold ../../../build/proof/gold
nks_qrd_top_busy.sv

[file gate.f]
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

[file gold.f]
gold/models/fakeregfile_64x64.sv
gold/nks_ram_1r1w.sv
gold/nks_qrd_regs.sv
gold/nks_qrd_rsqrt.sv
gold/nks_qrd_load.sv
gold/nks_qrd_step.sv
gold/nks_qrd_form.sv
gold/nks_qrd_ring.sv
gold/nks_qrd_apply.sv
gold/nks_qrd_out.sv
gold/nks_qrd_top.sv

[file proof.map]
library gold gold/models/fakeregfile_64x64.sv, gold/nks_ram_1r1w.sv, gold/nks_qrd_regs.sv,
  gold/nks_qrd_rsqrt.sv, gold/nks_qrd_load.sv, gold/nks_qrd_step.sv, gold/nks_qrd_form.sv,
  gold/nks_qrd_ring.sv, gold/nks_qrd_apply.sv, gold/nks_qrd_out.sv, gold/nks_qrd_top.sv;
