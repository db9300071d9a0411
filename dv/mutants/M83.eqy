# Mutant M83 equivalence, run by dv/mutants/run.py from the repository root
[gold]
read_verilog -Irtl/include rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[gate]
read_verilog -Ibuild/mutants/M83/rtl/include build/mutants/M83/rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[partition *]
merge *

[strategy sat]
use sat
depth 1
