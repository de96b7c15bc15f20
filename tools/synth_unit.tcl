# Synthesis of one unit for layout, to the slow corner of IHP SG13G2 with its SRAM macros.
# gatesyn tools/synth_unit.tcl TOP FILELIST SDC OUTDIR [PARAMETER=VALUE ..]
set params [lassign $argv top filelist sdc out]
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

# Cells that the layout platform keeps out
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Registers keep their polarity, so that the equivalence checker pairs them by name
set_design_rules -same_polarity

# File list entries are relative to the list
set dir [file dirname [file join $root $filelist]]
set files {}
set list_file [open [file join $root $filelist]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "//*" $line]} {
    lappend files [file join $dir $line]
  }
}
close $list_file
lappend files [file join $root rtl mdr_sram_macro.sv]

foreach param $params {
  read_rtl -parameter $param
}
read_rtl -top $top -define SYNTHESIS=1 -define MDR_SRAM_MACROS=1 -ignore_assertions {*}$files
link_design $top
read_sdc [file join $root $sdc]
synthesize -stages [file join $out stages]
write_verilog [file join $out $top.v]
report_cell_usage
report_estimate -path_count 2
