# streams and APB closed in reset and at the first edge after it, APB ready
# from the second edge; unbounded (k-induction, k = 2)

[options]
mode prove
depth 2
timeout 400

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS nks_pkg.sv nks_ctx_regs.sv nks_ctx_load.sv nks_ctx_ring.sv nks_admit.sv nks_ctx.sv nks_ctx_check.sv --top nks_ctx_check
prep -top nks_ctx_check

[files]
../rtl/nks_pkg.sv
../rtl/nks_ctx_regs.sv
../rtl/nks_ctx_load.sv
../rtl/nks_ctx_ring.sv
../rtl/nks_admit.sv
../rtl/nks_ctx.sv
nks_ctx_check.sv
