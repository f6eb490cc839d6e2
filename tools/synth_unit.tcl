# Anoa-IFU unit synthesis

# Take the repository, unit, output and platform folders and the thread count
lassign $argv root unit out platform threads
if {$threads eq ""} {
  set threads 1
}

set macros {fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeregfile_64x64 fakeregfile_32x46}

proc progress {text} {
  global unit
  puts "synth $unit: $text"
  flush stdout
}

# Read the slow-corner cells, macros last
# The macro libraries time in ns and the cells in ps, so the cells go first
# to set the time unit.
progress "reading libraries"
set lib_dir $platform/lib/NLDM
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$name
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Read the technology and cell views
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# Keep to the platform's cell list
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_thread_count $threads

# Keep every register in its written polarity
# The equivalence check pairs registers one to one, and a register that holds
# its complement fails it.
set_design_rules -same_polarity

# Read the sources of the file list
set sources {}
set channel [open $root/rtl/af_ifu.f r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {[regexp {^rtl/.*\.s?v$} $line]} {
    lappend sources $root/$line
  }
}
close $channel
progress "[llength $sources] source files"
read_rtl -top $unit -include $root/rtl/include -define AF_ASAP7_MACROS \
  -ignore_assertions {*}$sources

# Constrain and build
progress "reading constraints"
set ::env(DESIGN_NAME) $unit
set pre_layout 1
read_sdc $root/syn/constraints.sdc
progress "synthesizing"
file delete -force $out/stages
synthesize -effort medium -stages $out/stages

# Write the netlist and reports
progress "writing netlist and reports"
write_netlist -flat $out/netlist.v
report_results > $out/results.txt
report_design_area > $out/area.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
report_checks -path_count 20 -digits 1 > $out/paths.txt

progress "worst setup slack [format %.1f [worst_slack]] ps"
progress "done"
