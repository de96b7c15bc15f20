../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_ahead_queue.sv
tb_ahead_queue.sv
