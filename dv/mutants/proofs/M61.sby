[tasks]
small
large

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL nks_qrd_pkg.sv nks_qrd_apply.sv nks_qrd_apply_beat_check.sv --top nks_qrd_apply
large: read_slang -DSYNTHESIS nks_qrd_pkg.sv nks_qrd_apply.sv nks_qrd_apply_beat_check.sv --top nks_qrd_apply
prep -top nks_qrd_apply

[files]
../../../rtl/nks_qrd_pkg.sv
../../../rtl/nks_qrd_apply.sv
nks_qrd_apply_beat_check.sv
