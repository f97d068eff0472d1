# slot ring and admission with a loader, pipeline and output model around them
# slots: ownership, freeing of an idle closed slot, binding at the handshake to
# the oldest live slot with the tag, closing by TLAST, admission only of a
# loaded slot, allocation order; unbounded (k-induction, k = 8)
# flow: admission spacing, credit range and count, progress of a ready head
# vector; unbounded (k-induction, k = 12)
# cover: a stale slot freed, an unmatched vector, a ready head admitted after
# the longest wait, a vector bound to a loading slot, a loading slot closed,
# a vector of a closed slot admitted

[tasks]
slots
flow
cover

[options]
slots: mode prove
slots: depth 8
flow: mode prove
flow: depth 12
cover: mode cover
cover: depth 24
timeout 400

[engines]
slots: smtbmc bitwuzla
flow: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
slots: read_slang -DSYNTHESIS -DNKS_ADMIT_SLOTS nks_pkg.sv nks_ctx_ring.sv nks_admit.sv nks_admit_check.sv --top nks_admit_check
flow: read_slang -DSYNTHESIS -DNKS_ADMIT_FLOW nks_pkg.sv nks_ctx_ring.sv nks_admit.sv nks_admit_check.sv --top nks_admit_check
cover: read_slang -DSYNTHESIS -DNKS_ADMIT_COVER nks_pkg.sv nks_ctx_ring.sv nks_admit.sv nks_admit_check.sv --top nks_admit_check
prep -top nks_admit_check

[files]
../rtl/nks_pkg.sv
../rtl/nks_ctx_ring.sv
../rtl/nks_admit.sv
nks_admit_check.sv
