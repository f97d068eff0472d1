# one merge unit at K max 2, parents from a slicer model with QPSK or 16-QAM rows,
# diagonals of 16 to 19 and exact residuals
# order: survivors sorted, none after an empty slot, the first is the smallest child,
# at most K; bounded, BMC to depth 20 (about six minutes here)
# banks: one bank retires at a time, fills land in a free bank; unbounded (abc pdr)
# cover: two live survivors, a saturated survivor, equal metrics

[tasks]
order
banks
cover

[options]
order: mode bmc
order: depth 20
banks: mode prove
cover: mode cover
cover: depth 12
order: timeout 600
banks: timeout 400
cover: timeout 400

[engines]
order: abc bmc3
banks: abc pdr
cover: smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -DNKS_MERGE_ORDER nks_pkg.sv nks_merge_bank.sv nks_merge.sv nks_merge_check.sv --top nks_merge_check
banks: read_slang -DSYNTHESIS -DNKS_MERGE_BANKS nks_pkg.sv nks_merge_bank.sv nks_merge.sv nks_merge_check.sv --top nks_merge_check
cover: read_slang -DSYNTHESIS -DNKS_MERGE_COVER nks_pkg.sv nks_merge_bank.sv nks_merge.sv nks_merge_check.sv --top nks_merge_check
prep -top nks_merge_check

[files]
../rtl/nks_pkg.sv
../rtl/nks_merge_bank.sv
../rtl/nks_merge.sv
nks_merge_check.sv
