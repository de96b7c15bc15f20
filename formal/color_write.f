../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_wr_history.sv
../rtl/mdr_color_blend.sv
../rtl/mdr_color_write.sv
color_write_check.sv
