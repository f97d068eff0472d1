[tasks]
order
banks

[options]
mode prove
depth 8

[engines]
abc pdr

[script]
order: read_slang -DSYNTHESIS -DNKS_MERGE_ORDER nks_pkg.sv nks_merge_bank.sv nks_merge.sv nks_merge_check.sv --top nks_merge_check
banks: read_slang -DSYNTHESIS -DNKS_MERGE_BANKS nks_pkg.sv nks_merge_bank.sv nks_merge.sv nks_merge_check.sv --top nks_merge_check
prep -top nks_merge_check

[files]
../rtl/nks_pkg.sv
../rtl/nks_merge_bank.sv
../rtl/nks_merge.sv
nks_merge_check.sv
