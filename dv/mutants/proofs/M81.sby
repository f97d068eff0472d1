# the report layers of the changed output unit against the old register, both builds

[tasks]
small
large

[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
small: read_slang -DSYNTHESIS -DNKS_BUILD_SMALL nks_dmrs_tables_pkg.sv nks_dmrs_pkg.sv fakeregfile_64x64.sv nks_ram_1r1w.sv nks_dmrs_out.sv nks_dmrs_out_layers_check.sv --top nks_dmrs_out
large: read_slang -DSYNTHESIS nks_dmrs_tables_pkg.sv nks_dmrs_pkg.sv fakeregfile_64x64.sv nks_ram_1r1w.sv nks_dmrs_out.sv nks_dmrs_out_layers_check.sv --top nks_dmrs_out
prep -top nks_dmrs_out

[files]
../../../rtl/nks_dmrs_tables_pkg.sv
../../../rtl/nks_dmrs_pkg.sv
../../../rtl/models/fakeregfile_64x64.sv
../../../rtl/nks_ram_1r1w.sv
../../../rtl/nks_dmrs_out.sv
nks_dmrs_out_layers_check.sv
