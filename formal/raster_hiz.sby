[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --top raster_hiz_check mdr_pkg.sv mdr_raster_hiz.sv raster_hiz_check.sv
prep -flatten -top raster_hiz_check
cutpoint raster_hiz_check/w:u_hiz.zlo raster_hiz_check/w:u_hiz.zhi raster_hiz_check/w:u_hiz.s1_pmin_q raster_hiz_check/w:u_hiz.s1_pmax_q
opt_clean
memory_map
setundef -zero -init
opt -full

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_raster_hiz.sv
raster_hiz_check.sv
