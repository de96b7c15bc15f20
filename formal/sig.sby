[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --top sig_check mdr_pkg.sv mdr_sig.sv sig_crc_pkg.sv sig_check.sv
prep -top sig_check

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_sig.sv
sig_crc_pkg.sv
sig_check.sv
