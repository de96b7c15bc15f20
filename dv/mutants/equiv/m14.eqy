[gold]
read_slang --top mdr_raster_fine mdr_pkg.sv mdr_raster_fine.sv
prep -top mdr_raster_fine

[gate]
read_slang --top mdr_raster_fine mdr_pkg.sv mutant.sv
prep -top mdr_raster_fine

[strategy sat]
use sat
depth 5
