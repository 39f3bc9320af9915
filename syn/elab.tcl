set top $::env(TKD_ELAB_TOP)
set slang_args $::env(TKD_ELAB_ARGS)
set libs [expr {[info exists ::env(TKD_ELAB_LIBS)] ? $::env(TKD_ELAB_LIBS) : ""}]

# macros stay black boxes, read from their liberty files
foreach lib $libs {
  yosys read_liberty -lib $lib
}

yosys read_slang {*}$slang_args --top $top

yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# undriven and multiply driven nets, combinational loops
yosys check -assert

# no latch may survive proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*
