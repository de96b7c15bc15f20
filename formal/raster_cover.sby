[options]
mode cover
depth 24
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D COVER --top raster_check mdr_pkg.sv mdr_ring_ptr.sv raster_front_stub.sv raster_coarse_stub.sv raster_fine_stub.sv mdr_raster_zplane.sv raster_hiz_stub.sv raster_emit_stub.sv mdr_raster_smooth.sv mdr_raster.sv raster_check.sv
prep -top raster_check
memory_map
setundef -zero -init
opt -full
techmap
opt -fast

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_raster_smooth.sv
../rtl/mdr_raster.sv
raster_front_stub.sv
raster_coarse_stub.sv
raster_fine_stub.sv
raster_emit_stub.sv
../rtl/mdr_raster_zplane.sv
raster_hiz_stub.sv
raster_check.sv
