[options]
mode bmc
depth 30
timeout 1500

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -D FORMAL --top bin_check mdr_pkg.sv mdr_ring_ptr.sv mdr_fifo.sv mdr_ram_sp.sv mdr_bin_alloc.sv mdr_tile_state.sv mdr_bin_cache.sv bin_check.sv
prep -top bin_check
memory_map
setundef -zero -init
opt -full

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_ram_sp.sv
../rtl/mdr_bin_alloc.sv
../rtl/mdr_tile_state.sv
../rtl/mdr_bin_cache.sv
bin_check.sv
