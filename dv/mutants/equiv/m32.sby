[tasks]
order
values
stage1
stage2
outputs

[options]
mode prove
depth 1

[engines]
order: smtbmc yices
values: smtbmc bitwuzla -- --noincr
stage1: smtbmc bitwuzla -- --noincr
stage2: smtbmc bitwuzla -- --noincr
outputs: smtbmc bitwuzla -- --noincr

[script]
order: read_slang -D FORMAL -D M32_STEP=1 --top m32_check mdr_pkg.sv mdr_fp_pkg.sv mdr_ram_sp.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv mdr_line_front.sv mdr_line_store.sv mdr_line_setup.sv mutant.sv m32_check.sv
values: read_slang -D FORMAL -D M32_STEP=2 --top m32_check mdr_pkg.sv mdr_fp_pkg.sv mdr_ram_sp.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv mdr_line_front.sv mdr_line_store.sv mdr_line_setup.sv mutant.sv m32_check.sv
stage1: read_slang -D FORMAL -D M32_STEP=3 --top m32_check mdr_pkg.sv mdr_fp_pkg.sv mdr_ram_sp.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv mdr_line_front.sv mdr_line_store.sv mdr_line_setup.sv mutant.sv m32_check.sv
stage2: read_slang -D FORMAL -D M32_STEP=4 --top m32_check mdr_pkg.sv mdr_fp_pkg.sv mdr_ram_sp.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv mdr_line_front.sv mdr_line_store.sv mdr_line_setup.sv mutant.sv m32_check.sv
outputs: read_slang -D FORMAL -D M32_STEP=5 --top m32_check mdr_pkg.sv mdr_fp_pkg.sv mdr_ram_sp.sv mdr_recip.sv mdr_line_rsqrt.sv mdr_line_back.sv mdr_line_front.sv mdr_line_store.sv mdr_line_setup.sv mutant.sv m32_check.sv
prep -top m32_check
cutpoint w:u_dut.credit
memory_map
opt -full
opt_clean -purge

[files]
mdr_pkg.sv
mdr_fp_pkg.sv
mdr_ram_sp.sv
mdr_recip.sv
mdr_line_rsqrt.sv
mdr_line_back.sv
mdr_line_front.sv
mdr_line_store.sv
mdr_line_setup.sv
mutant.sv
m32_check.sv
