../rtl/mdr_pkg.sv
../rtl/mdr_raster_hiz.sv
raster_hiz_check.sv
