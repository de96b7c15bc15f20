[options]
mode bmc
depth 32
timeout 900

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -D FORMAL --top color_write_check mdr_pkg.sv mdr_ring_ptr.sv mdr_fifo.sv mdr_wr_history.sv color_blend_stub.sv mdr_color_write.sv color_write_check.sv
prep -top color_write_check
memory_map
setundef -zero -init
opt -full

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_wr_history.sv
../rtl/mdr_color_write.sv
color_blend_stub.sv
color_write_check.sv
