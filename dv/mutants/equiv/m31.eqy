[gold]
read_slang --keep-hierarchy --top mdr_line_back mdr_pkg.sv mdr_fp_pkg.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv
blackbox mdr_recip* mdr_line_rsqrt*
prep -top mdr_line_back

[gate]
read_slang --keep-hierarchy --top mdr_line_back mdr_pkg.sv mdr_fp_pkg.sv mdr_recip.sv mdr_line_rsqrt.sv mutant.sv
blackbox mdr_recip* mdr_line_rsqrt*
prep -top mdr_line_back

[strategy sat]
use sat
depth 1
