# the changed register block of the estimator against the unchanged one, both seen through APB4 reads

[gold]
read_slang -DSYNTHESIS @GOLD@/nks_dmrs_tables_pkg.sv @GOLD@/nks_dmrs_pkg.sv @GOLD@/nks_dmrs_regs.sv @PROOFS@/nks_dmrs_regs_read.sv --top nks_dmrs_regs_read
prep -top nks_dmrs_regs_read

[gate]
read_slang -DSYNTHESIS @GATE@/nks_dmrs_tables_pkg.sv @GATE@/nks_dmrs_pkg.sv @GATE@/nks_dmrs_regs.sv @PROOFS@/nks_dmrs_regs_read.sv --top nks_dmrs_regs_read
prep -top nks_dmrs_regs_read

# the read data is compared only where it leaves the block
[match *]
gold-nomatch read_data
gold-nomatch u_regs.prdata

[strategy sat]
use sat
depth 5
