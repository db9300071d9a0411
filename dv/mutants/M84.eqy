# Mutant M84 equivalence, run by dv/mutants/run.py from the repository root.
# The ST class register is left unmatched, because its reset value differs. The
# class busy outputs share a partition with st_valid, whose reset masks them.
[gold]
read_verilog -Irtl/include rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[gate]
read_verilog -Ibuild/mutants/M84/rtl/include build/mutants/M84/rtl/router/ynk_output_unit.v
prep -top ynk_output_unit

[match *]
gold-nomatch st_cls

[collect *]
group st_valid cls_busy

[partition *]
merge *

[strategy sat]
use sat
depth 1
