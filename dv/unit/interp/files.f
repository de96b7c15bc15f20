../../../rtl/mdr_pkg.sv
../../../rtl/mdr_fp_pkg.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_beat_buf.sv
../../../rtl/mdr_interp_persp_plane.sv
../../../rtl/mdr_interp_persp.sv
../../../rtl/mdr_interp_fixed.sv
../../../rtl/mdr_interp.sv
tb_interp.sv
