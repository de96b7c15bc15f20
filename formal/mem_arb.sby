[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL -D ADDRESS_ONLY --top mem_arb_check mdr_pkg.sv mdr_ring_ptr.sv mdr_fifo.sv mdr_mem_arb_track.sv mdr_mem_arb_rd.sv mdr_mem_arb_wr.sv mdr_mem_arb.sv mem_arb_check.sv
prep -top mem_arb_check

[files]
../rtl/mdr_pkg.sv
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
../rtl/mdr_mem_arb_track.sv
../rtl/mdr_mem_arb_rd.sv
../rtl/mdr_mem_arb_wr.sv
../rtl/mdr_mem_arb.sv
mem_arb_check.sv
