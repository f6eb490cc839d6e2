# Anoa-IFU synthesis at the slow corner

# Take the repository, output and platform folders, the thread count and the seed
lassign $argv root out platform threads seed
if {$threads eq ""} {
  set threads 1
}
if {$seed eq ""} {
  set seed 0
}

set top af_ifu
set filelist $root/rtl/af_ifu.f
set sdc $root/syn/constraints.sdc
set macros {fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeregfile_64x64 fakeregfile_32x46}
set array_limit 4096

# Report progress
proc progress {text} {
  puts "synth: $text"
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

# Collect the sources of the file list
set sources {}
set channel [open $filelist r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {[regexp {^rtl/.*\.s?v$} $line]} {
    lappend sources $root/$line
  }
}
close $channel
progress "[llength $sources] source files"

read_rtl -top $top -include $root/rtl/include -define AF_ASAP7_MACROS \
  -ignore_assertions {*}$sources

# Constrain and build
progress "reading constraints"
set pre_layout 1
read_sdc $sdc

# Build for 80% of the period
# The synthesis tool trades every picosecond that its own layout estimate
# leaves for area. That estimate credits inputs with the clock tree's delay
# and counts the buffers that layout puts on wide nets, and the ideal-clock
# timing that this target checks counts neither, so without a margin paths
# moved by a few hundred picoseconds either way between builds of nearly the
# same sources. At 85% paths still failed by up to 97 ps. The area grows by
# about 0.3%.
set_layout_estimate -figures {aim 0.80}
# Build from a fixed seed. gatesyn then gives the same netlist for the same
# sources, libraries, constraints and settings at any thread count, and a
# figure moves only when one of these changes.
progress "synthesizing (seed $seed, $threads threads)"
synthesize -effort medium -seed $seed
progress "writing netlist and reports"

write_netlist -flat $out/$top.v
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out/failing_endpoints.txt
report_checks -path_count 1000000 -slack_max 250 -format end -digits 1 > $out/near_endpoints.txt
report_checks -path_count 50 -digits 1 > $out/paths.txt
report_check_types -digits 1 > $out/design_rules.txt
write_register_record -flat -declared $out/registers.tsv

# List the macros
set channel [open $out/macros.txt w]
set total 0
foreach macro $macros {
  set cells [get_cells -quiet -filter "ref_name == $macro" *]
  puts $channel [format "%-20s %3d" $macro [llength $cells]]
  foreach cell [lsort [lmap c $cells {get_full_name $c}]] {
    puts $channel "  $cell"
  }
  incr total [llength $cells]
}
puts $channel [format "%-20s %3d" total $total]
close $channel

# Find arrays left in flip-flops
# Bits of unpacked arrays carry two or more indexes in the record, and a
# vector wider than the limit is listed too, as it stores a packed array.
set bits [dict create]
set channel [open $out/registers.tsv r]
gets $channel
while {[gets $channel line] >= 0} {
  set fields [split $line "\t"]
  if {[lindex $fields 1] ne "kept"} {
    continue
  }
  set name [lindex $fields 0]
  if {![regexp {^(.*?)((\[[^\]]*\])+)$} $name -> base indexes]} {
    continue
  }
  set kind [expr {[regexp -all {\[} $indexes] > 1 ? "array" : "vector"}]
  dict incr bits "$kind $base"
}
close $channel

set channel [open $out/arrays.txt w]
puts $channel "Register arrays and vectors of more than $array_limit bits in flip-flops"
set found 0
dict for {key count} $bits {
  if {$count > $array_limit} {
    puts $channel [format "%-7s %-60s %6d bits" {*}$key $count]
    incr found
  }
}
if {$found == 0} {
  puts $channel "none"
}
puts $channel "\nLargest arrays in flip-flops"
set arrays {}
dict for {key count} $bits {
  if {[lindex $key 0] eq "array"} {
    lappend arrays [list [lindex $key 1] $count]
  }
}
foreach entry [lrange [lsort -integer -decreasing -index 1 $arrays] 0 7] {
  puts $channel [format "  %-60s %6d bits" {*}$entry]
}
close $channel

# Name the unit of a start or end point
proc unit_of {point} {
  if {[regexp {^(u_[A-Za-z0-9_]+)\.} $point -> unit]} {
    return $unit
  }
  return port
}

# Fold bit and instance indexes so that one path of a bus stands for all
proc shape_of {point} {
  regsub -all {\[[0-9]+\]} $point {[*]} point
  return $point
}

# Summarize endpoints within 250 ps of failing by unit
set by_unit [dict create]
set worst_of_shape [dict create]
set failing_shapes 0
set channel [open $out/near_endpoints.txt r]
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    error "unparsed endpoint line: $line"
  }
  set unit [unit_of $end]
  if {![dict exists $by_unit $unit]} {
    dict set by_unit $unit [list 0 $slack]
  }
  lassign [dict get $by_unit $unit] count worst
  if {$slack < 0} {
    incr count
  }
  dict set by_unit $unit [list $count [expr {min($worst, $slack)}]]
  set shape "[shape_of $start] [shape_of $end]"
  if {![dict exists $worst_of_shape $shape]} {
    dict set worst_of_shape $shape [list $slack $start $end]
    if {$slack < 0} {
      incr failing_shapes
    }
  }
}
close $channel

set channel [open $out/units.txt w]
puts $channel "Endpoints within 250 ps of failing, by unit"
puts $channel [format "%-16s %10s %12s" unit failing "worst (ps)"]
dict for {unit figures} $by_unit {
  puts $channel [format "%-16s %10d %12.1f" $unit {*}$figures]
}
if {[dict size $by_unit] == 0} {
  puts $channel "none"
}
close $channel

# Trace the ten worst distinct paths and count their logic depth
set ranked [lsort -real -index 0 [dict values $worst_of_shape]]
set rows {}
foreach entry [lrange $ranked 0 9] {
  lassign $entry slack start end
  report_checks -to [get_pins $end] -digits 1 > $out/path.tmp
  set channel [open $out/path.tmp r]
  set cells [dict create]
  while {[gets $channel line] >= 0} {
    if {[regexp {(\S+)/(\S+) -> \S+ \(} $line -> cell from_pin]} {
      if {![regexp {^(CLK|clk|CK)$} $from_pin]} {
        dict set cells $cell 1
      }
    }
  }
  close $channel
  set depth [dict size $cells]
  lappend rows [list [unit_of $end] $slack $depth $start $end]
}
file delete $out/path.tmp

set channel [open $out/worst_paths.txt w]
puts $channel "Ten worst distinct setup paths, grouped by the unit of the end point"
puts $channel "($failing_shapes distinct paths fail)"
puts $channel "(indexes folded; slack in ps; depth counts cells after the launch)"
foreach row [lsort -index 0 [lsort -real -index 1 $rows]] {
  lassign $row unit slack depth start end
  puts $channel [format "%-14s %8.1f %4d  %s -> %s" $unit $slack $depth $start $end]
}
if {[llength $rows] == 0} {
  puts $channel "none within 250 ps"
}
close $channel

progress "worst setup slack [format %.1f [worst_slack]] ps, $failing_shapes distinct failing paths"
progress "done"
