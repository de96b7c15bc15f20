[options]
mode cover
depth 10
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D COVER --top sig_check mdr_pkg.sv mdr_sig.sv sig_crc_pkg.sv sig_check.sv
prep -top sig_check

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_sig.sv
sig_crc_pkg.sv
sig_check.sv
