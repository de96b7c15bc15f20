[gold]
read_slang --keep-hierarchy --top mdr_bin_cache mdr_pkg.sv mdr_ram_sp.sv mdr_bin_cache.sv
blackbox mdr_ram_sp*
prep -top mdr_bin_cache

[gate]
read_slang --keep-hierarchy --top mdr_bin_cache mdr_pkg.sv mdr_ram_sp.sv mutant.sv
blackbox mdr_ram_sp*
prep -top mdr_bin_cache

[strategy sat]
use sat
depth 5
