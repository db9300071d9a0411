# Mutant M81 equivalence, run by dv/mutants/run.py from the repository root
[gold]
read_verilog -Irtl/include rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[gate]
read_verilog -Ibuild/mutants/M81/rtl/include build/mutants/M81/rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[partition *]
merge *

[strategy sat]
use sat
depth 1
