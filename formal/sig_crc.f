sig_crc_check.sv
