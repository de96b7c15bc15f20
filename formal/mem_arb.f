../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_mem_arb_track.sv
../rtl/mdr_mem_arb_rd.sv
../rtl/mdr_mem_arb_wr.sv
../rtl/mdr_mem_arb.sv
mem_arb_check.sv
