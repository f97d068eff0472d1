# the engine's ring and output buffers together, with loader, former and apply models
# rules: the three output order rules at the ports; unbounded (k-induction, k = 6)
# cover: a packet held by an unmatched vector of its own allocation cycle and taken at the
# vector's edge, a bound vector waiting for its packet and leaving right after it

[tasks]
rules
cover

[options]
rules: mode prove
rules: depth 6
cover: mode cover
cover: depth 12
timeout 400

[engines]
rules: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
rules: read_slang -DSYNTHESIS -DNKS_QRD_ORDER_RULES nks_qrd_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_qrd_ring.sv nks_qrd_out.sv nks_qrd_order_check.sv --top nks_qrd_order_check
cover: read_slang -DSYNTHESIS -DNKS_QRD_ORDER_COVER nks_qrd_pkg.sv nks_ram_1r1w.sv fakeregfile_64x64.sv nks_qrd_ring.sv nks_qrd_out.sv nks_qrd_order_check.sv --top nks_qrd_order_check
prep -top nks_qrd_order_check

[files]
../rtl/nks_qrd_pkg.sv
../rtl/models/fakeregfile_64x64.sv
../rtl/nks_ram_1r1w.sv
../rtl/nks_qrd_ring.sv
../rtl/nks_qrd_out.sv
nks_qrd_order_check.sv
