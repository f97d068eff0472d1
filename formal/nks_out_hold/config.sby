[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DNKS_OUT_HOLD nks_pkg.sv fakeregfile_64x64.sv nks_ram_1r1w.sv nks_out.sv nks_out_check.sv --top nks_out_check
prep -top nks_out_check

[files]
../rtl/nks_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/nks_ram_1r1w.sv
../rtl/nks_out.sv
nks_out_check.sv
