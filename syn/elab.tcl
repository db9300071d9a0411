# Elaboration check of one build
yosys -import
set top $::env(ELAB_TOP)
set flist $::env(ELAB_FLIST)

# Read and elaborate
yosys read_slang --std 1364-2005 --keep-hierarchy -I rtl/include -f $flist --top $top
yosys hierarchy -check -top $top
yosys proc

# Reject latches and bad nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat -top $top
