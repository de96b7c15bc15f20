../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_ram_sp.sv
../rtl/mdr_bin_alloc.sv
../rtl/mdr_tile_state.sv
../rtl/mdr_bin_cache.sv
bin_check.sv
