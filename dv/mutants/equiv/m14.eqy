[gold]
read_slang --top mdr_raster_fine mdr_pkg.sv mdr_raster_fine.sv
prep -top mdr_raster_fine
opt -full
opt_clean -purge

[gate]
read_slang --top mdr_raster_fine mdr_pkg.sv mutant.sv
prep -top mdr_raster_fine
opt -full
opt_clean -purge

# Every partition lies between matched registers, so one step decides it
[strategy sat]
use sat
depth 1
