../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_plane_bank.sv
../../../rtl/mdr_depth_plane.sv
../../../rtl/mdr_tile_plane.sv
../../../rtl/mdr_tile_load.sv
../../../rtl/mdr_tile_store.sv
../../../rtl/mdr_sig.sv
../../../rtl/mdr_tile_buf.sv
tb_tile_buf.sv
