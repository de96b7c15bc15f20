../../../rtl/mdr_pkg.sv
../../../rtl/mdr_ring_ptr.sv
../../../rtl/mdr_fifo.sv
../../../rtl/mdr_cmd_regs.sv
../../../rtl/mdr_cmd_ring.sv
../../../rtl/mdr_cmd_seq.sv
../../../rtl/mdr_cmd_fence.sv
../../../rtl/mdr_cmd_sig.sv
../../../rtl/mdr_cmd_proc.sv
tb_cmd_proc.sv
