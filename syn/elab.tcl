# Elaboration check of one build
yosys -import
set top $::env(ELAB_TOP)
set flist $::env(ELAB_FLIST)
set params {}
foreach assignment $::env(ELAB_PARAMS) {
  lappend params -G $assignment
}

# Read and elaborate
yosys read_slang --std 1364-2005 --keep-hierarchy -I rtl/include -f $flist --top $top {*}$params
yosys hierarchy -check -top $top
yosys proc

# Reject latches and bad nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat -top $top
