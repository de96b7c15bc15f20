../../../rtl/mdr_pkg.sv
../../../rtl/mdr_fp_pkg.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_recip.sv
../../../rtl/mdr_line_rsqrt.sv
../../../rtl/mdr_line_back.sv
../../../rtl/mdr_line_front.sv
../../../rtl/mdr_line_store.sv
../../../rtl/mdr_line_setup.sv
tb_line_setup.sv
