[gold]
read_slang --top mdr_sig mdr_pkg.sv mdr_sig.sv
prep -top mdr_sig
opt -full
opt_clean -purge

[gate]
read_slang --top mdr_sig mdr_pkg.sv mutant.sv
prep -top mdr_sig
opt -full
opt_clean -purge

# Every partition lies between matched registers, so one step decides it
[strategy sat]
use sat
depth 1
