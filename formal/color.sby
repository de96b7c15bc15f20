[options]
mode bmc
depth 15
timeout 900

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -D FORMAL --top color_check mdr_pkg.sv mdr_ring_ptr.sv mdr_fifo.sv mdr_ram_sp.sv mdr_ahead_queue.sv mdr_color_dispatch.sv mdr_color_seq.sv color_check.sv
prep -top color_check
memory_map
setundef -zero -init
opt -full

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_ram_sp.sv
../rtl/mdr_ahead_queue.sv
../rtl/mdr_color_dispatch.sv
../rtl/mdr_color_seq.sv
color_check.sv
