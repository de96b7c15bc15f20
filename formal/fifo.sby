[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL --top fifo_check mdr_ring_ptr.sv mdr_fifo.sv fifo_check.sv
prep -top fifo_check

[files]
../rtl/mdr_ring_ptr.sv
../rtl/mdr_fifo.sv
fifo_check.sv
