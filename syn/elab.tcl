# Elaboration check: no latch, combinational loop, undriven or multiply driven net

set filelist [lindex $argv 0]
yosys read_slang -f $filelist --top pkd_top
yosys hierarchy -check -top pkd_top
yosys proc
yosys flatten
yosys opt_clean

# Refuse any latch, there are no intended ones
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Refuse undriven and multiply driven nets and combinational loops
yosys check -assert -noinit

# Elaborate the top again with every unit and the reset synchronizer as a black box
# The units are timed one at a time against budgets that split the period between them, so any
# gate or flip-flop in the top itself would lie on a path that no run times.
set boxes {pkd_fe pkd_dec pkd_mf pkd_str pkd_fsc pkd_seq pkd_mxe pkd_pp pkd_spad pkd_dmap pkd_regs
           pkd_rst_sync}
set options {}
foreach box $boxes {
  lappend options --blackboxed-module $box
}
yosys design -reset
yosys read_slang -f $filelist --top pkd_top {*}$options
yosys hierarchy -check -top pkd_top
yosys proc
yosys opt_clean

# Refuse any cell of the top other than one instance of each box
set others [list pkd_top/t:*]
foreach box $boxes {
  yosys select -assert-count 1 pkd_top/t:$box
  lappend others pkd_top/t:$box %d
}
yosys select -assert-none {*}$others
