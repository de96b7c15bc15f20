../rtl/mdr_pkg.sv
../rtl/mdr_sig.sv
sig_check.sv
