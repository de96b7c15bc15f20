../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_beat_buf.sv
../../../rtl/mdr_index_fetch.sv
../../../rtl/mdr_vertex_decode.sv
../../../rtl/mdr_vertex_fetch.sv
../../../rtl/mdr_prim_asm.sv
tb_prim_asm.sv
