# the estimator's despread unit on the small build, with a job queue of two, one to three
# blocks a job and two tag bits; the job queue, the sequences and the credit returns are models
# pairing: pairing rules, credits, report entries, records and accumulators; bounded (BMC to
# depth 40, 28 in CI)
# order: tokens in job and block order, one per block, with their kinds and faults, enabled
# from one reset on single-symbol jobs; bounded (BMC to depth 30, 29 in CI)
# progress: a token that may be admitted is admitted within eight cycles; bounded (BMC to
# depth 40, 30 in CI)
# cover: a closed job, a block token, a second token of a job, a report-only token, a tag
# fault and an orphan, all reached by step 28 (depth 30 in CI)

[tasks]
pairing
order
progress
cover

[options]
pairing: mode bmc
pairing: depth 40
order: mode bmc
order: depth 30
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 40
timeout 600

[engines]
smtbmc bitwuzla

[script]
pairing: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_DESPREAD_PAIRING nks_dmrs_pkg.sv nks_dmrs_despread_sums.sv nks_dmrs_despread.sv nks_dmrs_despread_check.sv --top nks_dmrs_despread_check
order: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_DESPREAD_ORDER nks_dmrs_pkg.sv nks_dmrs_despread_sums.sv nks_dmrs_despread.sv nks_dmrs_despread_check.sv --top nks_dmrs_despread_check
progress: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_DESPREAD_PROGRESS nks_dmrs_pkg.sv nks_dmrs_despread_sums.sv nks_dmrs_despread.sv nks_dmrs_despread_check.sv --top nks_dmrs_despread_check
cover: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_DESPREAD_COVER nks_dmrs_pkg.sv nks_dmrs_despread_sums.sv nks_dmrs_despread.sv nks_dmrs_despread_check.sv --top nks_dmrs_despread_check
prep -flatten -top nks_dmrs_despread_check

[files]
../rtl/nks_dmrs_pkg.sv
../rtl/nks_dmrs_despread_sums.sv
../rtl/nks_dmrs_despread.sv
nks_dmrs_despread_check.sv
