../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_ram_sp.sv
../rtl/mdr_ahead_queue.sv
../rtl/mdr_color_dispatch.sv
../rtl/mdr_color_seq.sv
color_check.sv
