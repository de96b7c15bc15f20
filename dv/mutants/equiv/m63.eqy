[gold]
read_slang --top mdr_raster_hiz mdr_pkg.sv mdr_raster_hiz.sv
prep -top mdr_raster_hiz
opt -full
opt_clean -purge

[gate]
read_slang --top mdr_raster_hiz mdr_pkg.sv mutant.sv
prep -top mdr_raster_hiz
opt -full
opt_clean -purge

# The corner terms stay inside the partitions of the bases, which take the
# gradients' signs and the terms together
[match mdr_raster_hiz]
gold-nomatch corner_x
gold-nomatch corner_y
gate-nomatch corner_x
gate-nomatch corner_y

# Every partition lies between matched registers, so one step decides it
[strategy sat]
use sat
depth 1
