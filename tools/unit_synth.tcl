# Unit synthesis for layout and equivalence

lassign $argv top list sdc outdir threads libdir defines

# Read the slow-corner cells, then the macros that the design instantiates
set cells {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  lappend cells $libdir/$name
}

set files {}
set macros {}
set handle [open $list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[string match "rtl/asap7/fake*.sv" $line]} {
    lappend macros $libdir/[file rootname [file tail $line]].lib
  } else {
    lappend files $line
  }
}
close $handle
puts "unit synth: $top from [llength $files] sources, defines {$defines}"

read_liberty {*}$cells {*}$macros
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_thread_count $threads

# Keep every register in its own polarity, so the equivalence check can pair them
set_design_rules -same_polarity

# Build memories that no wrapper maps to a macro from registers, as the full
# synthesis does
set_memory_limit 65536

set define_args {}
foreach define $defines {
  lappend define_args -define $define
}
read_rtl -top $top {*}$define_args {*}$files
read_sdc $sdc
synthesize -stages $outdir/stages

report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_memories > $outdir/memories.txt
write_netlist $outdir/$top.v
write_reference -findings $outdir/reference.findings $outdir/reference.v
