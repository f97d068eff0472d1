# order: beats in vid order and once each, occupancy, credits returned a cycle
# after their beat, slot release and presentation of a waiting beat; unbounded
# (k-induction, k = 8)
# hold: a stalled beat is held with its data; unbounded (k-induction, k = 8)

[tasks]
order
hold

[options]
mode prove
depth 8
timeout 400

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -DNKS_OUT_ORDER nks_pkg.sv fakeregfile_64x64.sv nks_ram_1r1w.sv nks_out.sv nks_out_check.sv --top nks_out_check
hold: read_slang -DSYNTHESIS -DNKS_OUT_HOLD nks_pkg.sv fakeregfile_64x64.sv nks_ram_1r1w.sv nks_out.sv nks_out_check.sv --top nks_out_check
prep -top nks_out_check

[files]
../rtl/nks_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/nks_ram_1r1w.sv
../rtl/nks_out.sv
nks_out_check.sv
