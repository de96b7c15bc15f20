../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_sched_buf.sv
../../../rtl/mdr_sched_walk.sv
../../../rtl/mdr_sched_list.sv
../../../rtl/mdr_sched_rec.sv
../../../rtl/mdr_sched_emit.sv
../../../rtl/mdr_tile_sched.sv
tb_tile_sched.sv
