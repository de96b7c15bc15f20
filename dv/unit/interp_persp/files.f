../../../rtl/mdr_pkg.sv
../../../rtl/mdr_fp_pkg.sv
../../../rtl/mdr_recip.sv
../../../rtl/mdr_interp_persp.sv
tb_interp_persp.sv
