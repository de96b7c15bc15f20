../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_raster_stipple.sv
../rtl/mdr_raster_front.sv
../rtl/mdr_raster_coarse.sv
../rtl/mdr_raster_fine.sv
../rtl/mdr_raster_zplane.sv
../rtl/mdr_raster_hiz.sv
../rtl/mdr_raster_emit.sv
../rtl/mdr_raster_smooth.sv
../rtl/mdr_raster.sv
raster_check.sv
