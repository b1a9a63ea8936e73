# Yosys synthesis of sj_top on ASAP7 for make synth, one build per call.
# Environment: SJ_BUILD (large or small), SJ_OUT (output folder), FLOW_HOME.
yosys -import

set root [file normalize [file dirname [info script]]/..]
set build $::env(SJ_BUILD)
set out $::env(SJ_OUT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set period 1739
set macro_min_bits 4096

# Build parameters
array set build_params {
  large {Lanes 2 NumSlots 256 NumCtx 256 NumNs 32}
  small {Lanes 1 NumSlots 32 NumCtx 64 NumNs 8}
}

# Slow-corner libraries, RVT only, and the memory macros
set std_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend std_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz]
}
set seq_lib [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macros {fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x256 fakeram7_64x256}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}
set liberty_args {}
foreach lib [concat $std_libs $seq_lib $macro_libs] {
  lappend liberty_args -liberty $lib
}
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# Sources: the RTL with the flow's RAM wrappers in place of the behavioural ones
read_liberty -overwrite -setattr liberty_cell -lib {*}$std_libs $seq_lib {*}$macro_libs
set sources [list $root/rtl/sj_pkg.sv $root/rtl/aes/sj_aes_pkg.sv \
  $root/syn/asap7/sj_ram_1p.sv $root/syn/asap7/sj_ram_1r1w.sv]
foreach file [lsort [glob $root/rtl/*.sv $root/rtl/*/*.sv]] {
  if {[lsearch -exact $sources $file] < 0 && ![string match */rtl/chk/* $file] &&
      ![string match */rtl/common/sj_ram_* $file]} {
    lappend sources $file
  }
}
set param_args {}
foreach {name value} $build_params($build) {
  lappend param_args -G $name=$value
}
read_slang -D SYNTHESIS --keep-hierarchy --ignore-assertions --top sj_top \
  {*}$param_args {*}$sources
setattr -unset init
hierarchy -check -top sj_top

# Units and lanes keep their own module, so cells can be counted per unit
setattr -mod -set keep_hierarchy 1 sj_ingress* sj_egress* sj_xts_seq* sj_ctx* \
  sj_scope* sj_tweak_gen* sj_tweak_jump* sj_cts* sj_keymgr* sj_regs* sj_aes_lane*
synth -top sj_top -flatten -noabc -run :fine

# The flow refuses a memory over 4096 bits, so every one must have gone to
# macros. An offender is reported and fails the run at the end, after the
# netlist and reports are written.
set oversized {}
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set depth [rtlil::get_param -uint $module $instance SIZE]
  if {$width * $depth > $macro_min_bits} {
    lappend oversized "$path: $depth x $width = [expr {$width * $depth}] bits"
  }
}
set memories [open $out/memories.txt w]
puts $memories [join $oversized "\n"]
close $memories

synth -top sj_top -noabc -run fine:
opt -purge
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero

set constraints [open $out/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$liberty_args \
  {*}$dont_use_args -constr $out/abc.constr -D $period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

tee -o $out/stat.txt stat {*}$liberty_args -top sj_top

# Cells and area per kept module, named by its instance
set stat_text [tee -q -s result.string stat {*}$liberty_args -top sj_top]
set table [open $out/cells.txt w]
puts $table [format "%-44s %9s %10s %6s" instance cells "area um2" macros]
set totals {0 0 0}
foreach section [lrange [split [string map {"\n=== " "\x01"} $stat_text] "\x01"] 1 end] {
  if {![regexp {^(\S+) ===} $section -> module] ||
      ![regexp {\n\s*(\d+)\s+\S+\s+cells\n} $section -> cells] ||
      ![regexp {Chip area for (?:top )?module '[^']*': ([0-9.]+)} $section -> area]} {
    continue
  }
  set macro_count 0
  foreach line [split $section "\n"] {
    if {[regexp {^\s*(\d+)\s+\S+\s+fake\S+$} $line -> count]} {
      incr macro_count $count
    }
  }
  set instance [expr {[regexp {\$sj_top\.(.*)$} $module -> path] ? $path : $module}]
  puts $table [format "%-44s %9d %10.0f %6d" $instance $cells $area $macro_count]
  lassign $totals total_cells total_area total_macros
  set totals [list [expr {$total_cells + $cells}] [expr {$total_area + $area}] \
    [expr {$total_macros + $macro_count}]]
}
puts $table [format "%-44s %9d %10.0f %6d" total {*}$totals]
close $table
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

if {[llength $oversized] > 0} {
  error "memories over $macro_min_bits bits, see $out/memories.txt"
}
