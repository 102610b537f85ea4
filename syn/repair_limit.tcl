# The timing repair stops the flow once its buffers pass 20 % of the instances (RSZ-0060). The
# port hold allowance costs one or two buffers for each port bit that meets a register through
# little logic, about a fifth of a small unit, so the limit is raised to half.
if {[info procs repair_timing_flow] eq ""} {
  rename repair_timing_helper repair_timing_flow
  proc repair_timing_helper {args} {
    repair_timing_flow {*}$args -max_buffer_percent 50
  }
}
