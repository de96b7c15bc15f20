../../../rtl/mdr_pkg.sv
../../../rtl/mdr_raster_hiz.sv
tb_raster_hiz.sv
