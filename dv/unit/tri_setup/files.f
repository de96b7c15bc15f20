../../../rtl/mdr_pkg.sv
../../../rtl/mdr_fp_pkg.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_recip.sv
../../../rtl/mdr_tri_edges.sv
../../../rtl/mdr_tri_planes.sv
../../../rtl/mdr_tri_persp.sv
../../../rtl/mdr_tri_record.sv
../../../rtl/mdr_tri_row.sv
../../../rtl/mdr_tri_setup.sv
tb_tri_setup.sv
