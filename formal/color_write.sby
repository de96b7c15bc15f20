[options]
mode bmc
depth 24
timeout 900

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -D FORMAL --top color_write_check mdr_pkg.sv color_blend_stub.sv mdr_color_write.sv color_write_check.sv
prep -top color_write_check
memory_map
setundef -zero -init
opt -full

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_color_write.sv
color_blend_stub.sv
color_write_check.sv
