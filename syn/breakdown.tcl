# Cell breakdown of one unit by module and by kind

yosys -import

set root $::env(PKD_ROOT)
set out $::env(PKD_OUT)
set top $::env(PKD_TOP)

# Read the macros as black boxes and the sources as the flow does
set macros {}
foreach lib $::env(PKD_MACRO_LIBS) {
  read_liberty -lib $lib
  lappend macros --blackboxed-module [file rootname [file tail $lib]]
}
set params {}
foreach {key value} $::env(PKD_TOP_PARAMS) {
  lappend params -G $key=$value
}
set sources [concat \
  [lsort [glob $root/rtl/$::env(PKD_UNIT)/*.v]] \
  [lsort [glob $root/rtl/common/*.v]] \
  [lsort [glob $root/rtl/common/macros/*.v]]]
read_slang -D SYNTHESIS -D PKD_SYNTH_MACROS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $top -I$root/rtl/include {*}$params {*}$macros {*}$sources
setattr -unset init
hierarchy -check -top $top

# Run the coarse steps without flattening and expand the small memories
synth -top $top -run :fine
opt -fast -full
memory_map
opt -full

# Map one kind at a time and count after each
set liberty {}
foreach lib $::env(PKD_LIBS) {
  lappend liberty -liberty $lib
}
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set kinds {
  flops {t:$*dff* t:$*dlatch*}
  arith {t:$alu t:$macc t:$macc_v2 t:$mul t:$add t:$sub t:$neg t:$lcu t:$fa t:$lt t:$le t:$gt t:$ge}
  mux {t:$mux t:$pmux t:$bmux t:$demux t:$shift t:$shiftx t:$shl t:$shr t:$sshl t:$sshr}
  other {c:*}
}
foreach {kind selection} $kinds {
  puts "breakdown: mapping $kind"

  # Tag every coarse cell of a later kind, so the cells that one mapping makes are mapped with it
  set picked [lindex $selection 0]
  foreach item [lrange $selection 1 end] {
    lappend picked $item %u
  }
  setattr -unset src t:\$*
  setattr -set src "\"pkd_later\"" t:\$* t:\$_* %d {*}$picked %d
  for {set pass 0} {$pass < 8} {incr pass} {
    techmap -map +/techmap.v -map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
      t:\$* t:\$_* %d a:src=pkd_later %d
  }
  if {$kind == "flops"} {
    dfflibmap {*}$liberty {*}$dont_use
  }
  select -assert-none t:\$* t:\$_* %d a:src=pkd_later %d
  opt_clean
  abc {*}$liberty {*}$dont_use t:\$_*
  opt_clean
  tee -q -o $out/$kind.json stat -json
}
puts "breakdown: wrote $out"
