../../../rtl/mdr_pkg.sv
../../../rtl/mdr_fp_pkg.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_recip.sv
../../../rtl/mdr_interp_persp.sv
../../../rtl/mdr_interp_delay.sv
../../../rtl/mdr_interp.sv
tb_interp.sv
