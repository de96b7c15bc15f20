[options]
mode prove
timeout 900

# The two forms are parity functions of the same inputs, which a SAT solver
# cannot match in useful time. Their BDDs are small, so the miter is collapsed
# to BDDs first, which leaves constant outputs for the proof. A wrong bit
# fails the collapse instead, and the second engine then finds the trace.
[engines]
abc collapse; strash; pdr
smtbmc yices

[script]
read_slang -D FORMAL --top sig_crc_check sig_crc_pkg.sv sig_crc_check.sv
prep -top sig_crc_check

[files]
sig_crc_pkg.sv
sig_crc_check.sv
