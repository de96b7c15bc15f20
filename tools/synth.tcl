# Full-size synthesis of the block to the slow corner of IHP SG13G2 with its SRAM macros.
# gatesyn tools/synth.tcl TOP FILELIST OUTDIR
lassign $argv top filelist out
set root [file normalize [file join [file dirname [info script]] ..]]
set kit [file join $::env(PDK_ROOT) ihp-sg13g2 libs.ref]
file mkdir $out

read_liberty [file join $kit sg13g2_stdcell lib sg13g2_stdcell_slow_1p08V_125C.lib]
read_lef -tech [file join $kit sg13g2_stdcell lef sg13g2_tech.lef]
read_lef [file join $kit sg13g2_stdcell lef sg13g2_stdcell.lef]
foreach words {64 256 512 1024 2048} {
  read_liberty [file join $kit sg13g2_sram lib RM_IHPSG13_1P_${words}x64_c2_bm_bist_slow_1p08V_125C.lib]
  read_lef [file join $kit sg13g2_sram lef RM_IHPSG13_1P_${words}x64_c2_bm_bist.lef]
}

# File list entries are relative to the list
set dir [file dirname [file join $root $filelist]]
set files {}
foreach line [split [read [open [file join $root $filelist]]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend files [file join $dir $line]
  }
}
lappend files [file join $root rtl mdr_sram_macro.sv]

read_rtl -top $top -define SYNTHESIS=1 -define MDR_SRAM_MACROS=1 -ignore_assertions {*}$files
link_design $top
read_sdc [file join $root syn $top.sdc]
synthesize
write_verilog [file join $out $top.v]
report_estimate -path_count 4
