# Hold repair without the buffer cap

# Wrap the flow's repair so that hold repair may insert buffers up to the
# whole instance count. The inputs that face a block outside the mesh are
# credited no clock tree, so each needs about 300 ps of delay at WC, and the
# tile NI needs more buffers than the resizer's default cap of 20%.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper {args} {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
