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
