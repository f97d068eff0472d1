# the estimator's output unit on the small build (seven-beat packets, six packets, eight
# reports), with a model of the smoothing unit that writes each packet's beats once in any
# order and keeps to the channel credits and report entries
# order: packets in order with TLAST on their last beat, no write into an occupied buffer
# word or report row and no read of an empty one, counts within the credits, credits a cycle
# after the last beat; bounded (BMC to depth 24)
# reports: reports in job order with their base tag; bounded (BMC to depth 20)
# progress: a formed beat is shown in the cycle after the channel port is free; bounded (BMC
# to depth 24)
# cover: three packets and two reports leave, three packets held behind a stalled port

[tasks]
order
reports
progress
cover

[options]
order: mode bmc
order: depth 24
reports: mode bmc
reports: depth 20
progress: mode bmc
progress: depth 24
cover: mode cover
cover: depth 40
timeout 400

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_OUT_ORDER nks_dmrs_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_dmrs_out.sv nks_dmrs_out_check.sv --top nks_dmrs_out_check
reports: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_OUT_REPORTS nks_dmrs_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_dmrs_out.sv nks_dmrs_out_check.sv --top nks_dmrs_out_check
progress: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_OUT_PROGRESS nks_dmrs_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_dmrs_out.sv nks_dmrs_out_check.sv --top nks_dmrs_out_check
cover: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL -DNKS_DMRS_OUT_COVER nks_dmrs_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_dmrs_out.sv nks_dmrs_out_check.sv --top nks_dmrs_out_check
prep -flatten -top nks_dmrs_out_check
# the squares of the report's power sums reach no property, so their products are left free,
# and the buffer is proved as flops because the solver is far slower on it as an array
cutpoint t:$mul
memory_map

[files]
../rtl/nks_dmrs_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/nks_ram_1r1w.sv
../rtl/nks_dmrs_out.sv
nks_dmrs_out_check.sv
