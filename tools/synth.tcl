# Full-design synthesis at the slow corner

lassign $argv list sdc outdir threads libdir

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
puts "synth: [llength $files] sources, [llength $macros] macro models"

read_liberty {*}$cells {*}$macros
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# Keep each unit apart so that its area and paths can be reported
set_keep_hierarchy cor_ingest cor_pfb cor_fft cor_requant cor_ring cor_mem cor_regs \
  cor_detect cor_normalize cor_dedisp cor_boxcar cor_sifter

# Build memories that no wrapper maps to a macro from registers, and list them
set_memory_limit 65536

read_rtl -top cor_top {*}$files
read_sdc $sdc
synthesize

report_results > $outdir/results.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_wns > $outdir/wns.txt
report_tns > $outdir/tns.txt
report_cell_usage > $outdir/cells.txt
report_memories > $outdir/memories.txt
report_checks -group_path_count 5000 > $outdir/paths.txt
write_netlist $outdir/cor_top.v
