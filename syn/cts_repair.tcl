# TIMING REPAIR AFTER CLOCK TREE SYNTHESIS
# The flow's own repair at this step stops once it has added buffers for 20% of the instances.
# A unit that captures hundreds of inputs straight into flops (prg_csr) needs more than that,
# because every such input needs up to about 110 ps of hold delay against the clock tree
# latency. The flow's repair is switched off and runs here with a larger budget instead.
log_cmd estimate_parasitics -placement
repair_timing_helper -max_buffer_percent 50

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after timing repair: $msg"
}
check_placement -verbose
