# the changed former against the unchanged one, small build, under the record invariant

[gold]
read_slang -DSYNTHESIS -DNKS_BUILD_SMALL @GOLD@/nks_qrd_pkg.sv @GOLD@/nks_qrd_form.sv @PROOFS@/nks_qrd_form_write.sv --top nks_qrd_form_write
prep -top nks_qrd_form_write

[gate]
read_slang -DSYNTHESIS -DNKS_BUILD_SMALL @GATE@/nks_qrd_pkg.sv @GATE@/nks_qrd_form.sv @PROOFS@/nks_qrd_form_write.sv --top nks_qrd_form_write
prep -top nks_qrd_form_write

# The write data is compared only where it leaves the wrapper. The filtered
# record and the zero flag are left to the partitions that read them, so that
# the filter and the former's own zeroing meet in one partition.
[match *]
gold-nomatch q_wr_data
gold-nomatch u_form.q_wr_data_o
gold-nomatch record
gold-nomatch u_form.rec_i
gold-nomatch u_form.qwrite_zero

[strategy sat]
use sat
depth 5
