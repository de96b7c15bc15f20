../rtl/mdr_fifo.sv
fifo_check.sv
