../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
fifo_check.sv
