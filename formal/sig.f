../rtl/mdr_pkg.sv
../rtl/mdr_sig.sv
sig_crc_pkg.sv
sig_check.sv
