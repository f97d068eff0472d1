# the engine's output buffers at three slots, three-beat packets and four to eight entries
# order: beats in order and once each, occupancy, no overflow under the credit rules, credits
# and departures a cycle after their beat, rule 3 at the context port, presentation of a
# waiting beat unless rule 3 holds it; unbounded (k-induction, k = 6)
# hold: a stalled beat is held with its data; unbounded (k-induction, k = 6)

[tasks]
order
hold

[options]
mode prove
depth 6
timeout 400

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DSYNTHESIS -DNKS_QRD_OUT_ORDER nks_qrd_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_qrd_out.sv nks_qrd_out_check.sv --top nks_qrd_out_check
hold: read_slang -DSYNTHESIS -DNKS_QRD_OUT_HOLD nks_qrd_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_qrd_out.sv nks_qrd_out_check.sv --top nks_qrd_out_check
prep -top nks_qrd_out_check

[files]
../rtl/nks_qrd_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/nks_ram_1r1w.sv
../rtl/nks_qrd_out.sv
nks_qrd_out_check.sv
