../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_ram_sp.sv
../../../rtl/mdr_wr_history.sv
../../../rtl/mdr_depth_test.sv
../../../rtl/mdr_ahead_queue.sv
../../../rtl/mdr_plane_bank.sv
../../../rtl/mdr_depth_plane.sv
../../../rtl/mdr_depth.sv
tb_depth.sv
