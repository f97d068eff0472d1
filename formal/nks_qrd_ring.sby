# the engine's slot ring at six slots and four open, with a loader, apply and output model
# owner: allocation only of the next slot in ring order while it is FREE and fewer than four
# slots are open, freeing only of a closed slot whose packet has left and that owes no z,
# binding only to an open slot, outstanding counts in range; unbounded (k-induction, k = 8)
# bind: binding rules 1 to 4 on the slot states at the start of the cycle, the slots closed
# as stale, errors and barriers, rx_tready and the receive buffer order; unbounded
# (k-induction, k = 9)
# cover: stale closing of two slots, an unmatched vector and an allocation in one cycle,
# reuse of a slot, allocation held by the open limit and by a slot not yet FREE

[tasks]
owner
bind
cover

[options]
owner: mode prove
owner: depth 8
bind: mode prove
bind: depth 9
cover: mode cover
cover: depth 12
timeout 400

[engines]
owner: smtbmc bitwuzla
bind: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
owner: read_slang -DSYNTHESIS -DNKS_QRD_RING_OWNER nks_qrd_pkg.sv nks_qrd_ring.sv nks_qrd_ring_check.sv --top nks_qrd_ring_check
bind: read_slang -DSYNTHESIS -DNKS_QRD_RING_BIND nks_qrd_pkg.sv nks_qrd_ring.sv nks_qrd_ring_check.sv --top nks_qrd_ring_check
cover: read_slang -DSYNTHESIS -DNKS_QRD_RING_COVER nks_qrd_pkg.sv nks_qrd_ring.sv nks_qrd_ring_check.sv --top nks_qrd_ring_check
prep -top nks_qrd_ring_check

[files]
../rtl/nks_qrd_pkg.sv
../rtl/nks_qrd_ring.sv
nks_qrd_ring_check.sv
