set flist [lindex $argv 0]
set top [lindex $argv 1]

yosys read_slang -f $flist --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# no latch of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*

# undriven, multiply driven and combinational loops
yosys check -assert
