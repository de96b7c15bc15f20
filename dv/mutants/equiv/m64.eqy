# The mutated loop indexes a third RAM past the two-entry arrays, which the
# reader refuses as an error unless it is told to take it as a warning. The
# read-ahead FIFO's storage is mapped to registers, so that its words match
# one by one.
[gold]
read_slang --top mdr_ahead_queue -Wno-error=index-oob mdr_pkg.sv mdr_sram_macro.sv mdr_ram_sp.sv mdr_ring_ptr.sv mdr_fifo.sv mdr_ahead_queue.sv
prep -flatten -top mdr_ahead_queue
memory_map
opt -full
opt_clean -purge

[gate]
read_slang --top mdr_ahead_queue -Wno-error=index-oob mdr_pkg.sv mdr_sram_macro.sv mdr_ram_sp.sv mdr_ring_ptr.sv mdr_fifo.sv mutant.sv
prep -flatten -top mdr_ahead_queue
memory_map
opt -full
opt_clean -purge

# Every partition lies between matched registers, so one step decides it
[strategy sat]
use sat
depth 1
