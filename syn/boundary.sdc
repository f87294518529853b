# Unit boundary constraints, one period split between driver and receiver

current_design $::env(DESIGN_NAME)

set clk_period 3125
set io_delay [expr {$clk_period * 0.5}]
set flop_delay [expr {$clk_period * 0.1}]

# Earliest change of a port after the clock
# This is the smallest clock-to-output delay of the ASAP7 flip-flops at the fast corner (DFFHQNx1 at the
# smallest slew and load of its FF table) with no wire. Every input may change that early, and every
# output must hold until then, so a driver that meets its output hold check meets its receiver's input.
set hold_delay 32

create_clock -name clk -period $clk_period [get_ports clk]

# Take the port delays from the clock at one flip-flop of the unit
# The reference is the first edge-triggered flip-flop by name. Its clock arrival is the unit's insertion
# delay, which the layout report gives, and the top-level tree must bring the reference of every unit to
# the same arrival, that is reach the clock port of each unit earlier by that unit's own insertion delay.
# With an ideal clock this changes nothing.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend clock_pins [get_full_name $pin]
  }
}
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

# Split the period between the driving and the receiving unit
set_input_delay -max $io_delay -clock clk {*}$reference [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock clk {*}$reference [all_outputs]

# Hold every port against the earliest change of a neighbouring flip-flop
set_input_delay -min $hold_delay -clock clk {*}$reference [all_inputs -no_clocks]
set_output_delay -min [expr {-$hold_delay}] -clock clk {*}$reference [all_outputs]

# Give most of the period to the receiver of a port that its driver takes straight from a flip-flop
# These are the reg_* buses of the register block, the sequencer's seq_primary_now (reg_seq_primary
# at the scratchpad) and offered tag count, the engine's drain header and the scratchpad's replay
# state. The driver then has to meet the
# complementary output delay, and timing.tcl counts every cell other than an inverter or a buffer
# between such an output and its flip-flop.
set flop_inputs [get_ports -quiet -filter "direction == input" \
    {reg_* seq_tag_cnt* mxe_drn_valid mxe_drn_row* mxe_drn_job* spad_src_hold spad_src_run}]
set flop_outputs [get_ports -quiet -filter "direction == output" \
    {reg_* seq_primary_now seq_tag_cnt* mxe_drn_valid mxe_drn_row* mxe_drn_job* spad_src_hold
     spad_src_run}]
if {[llength $flop_inputs] > 0} {
  set_input_delay -max $flop_delay -clock clk {*}$reference $flop_inputs
}
if {[llength $flop_outputs] > 0} {
  set_output_delay -max [expr {$clk_period - $flop_delay}] -clock clk {*}$reference $flop_outputs
}

# Give the frame unit's tagging stage the budgets of its neighbours in the unit
# Its fsc_*_r inputs are registered configuration and layout fields of pkd_fsc, the lock state and
# acquisition of pkd_fsc_sync and the frequency, phase steps and landing step of the carrier loop come
# straight from flip-flops of those modules, and its fsc_sym_* outputs are combinational tags that the
# correlator registers after its 8-bit quantizer and the backup measurement registers as they arrive.
# The 50/50 split would charge the logic between them twice. make synth of fsc times these paths whole.
set unit_flop_inputs [get_ports -quiet -filter "direction == input" \
    {fsc_*_r fsc_state* fsc_epoch* fsc_acq_* fsc_car_omega* fsc_car_dtheta* fsc_car_land_*}]
set unit_quick_outputs [get_ports -quiet -filter "direction == output" {fsc_sym_*}]
if {[llength $unit_flop_inputs] > 0} {
  set_input_delay -max $flop_delay -clock clk {*}$reference $unit_flop_inputs
}
if {[llength $unit_quick_outputs] > 0} {
  set_output_delay -max [expr {$clk_period * 0.2}] -clock clk {*}$reference $unit_quick_outputs
}

# Give the fine frequency stage the budgets of its neighbours in the carrier loop
# Its angle, tag and slope inputs are the shared CORDIC's registered results after a gate or a 16-bit
# subtract in pkd_fsc_car, its loop frequency input is the loop's frequency register, and its stage,
# word, anchor and answer-taken outputs reach the loop update registers of pkd_fsc_car through a few
# gates. The 50/50 split would leave the few gates of the stage's decision between them no time at all.
# make synth of fsc times these paths whole.
set fine_quick_inputs [get_ports -quiet -filter "direction == input" \
    {fsc_fine_ang* fsc_fine_kind* fsc_fine_ok fsc_fine_use fsc_fine_par fsc_fine_first fsc_fine_final
     fsc_fine_shd fsc_fine_desc* fsc_fine_ferr* fsc_fine_uw_good}]
set fine_quick_outputs [get_ports -quiet -filter "direction == output" \
    {fsc_fine_active fsc_fine_word fsc_fine_anchor fsc_fine_shd_take}]
set fine_flop_inputs [get_ports -quiet -filter "direction == input" {fsc_fine_omega*}]
if {[llength $fine_flop_inputs] > 0} {
  set_input_delay -max $flop_delay -clock clk {*}$reference $fine_flop_inputs
}
if {[llength $fine_quick_inputs] > 0} {
  set_input_delay -max [expr {$clk_period * 0.25}] -clock clk {*}$reference $fine_quick_inputs
}
if {[llength $fine_quick_outputs] > 0} {
  set_output_delay -max [expr {$clk_period * 0.25}] -clock clk {*}$reference $fine_quick_outputs
}
