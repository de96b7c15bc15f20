sig_crc_pkg.sv
sig_crc_check.sv
