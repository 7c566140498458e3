# A unit laid out on its own sees the whole clock insertion delay on every input path, so a unit
# with wide input buses needs more hold buffers than the resizer allows by default (20 % of the
# instances). The cap is raised here because the flow offers no setting for it.
if { [info commands orfs_repair_timing_helper] eq "" } {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper { args } {
    orfs_repair_timing_helper -max_buffer_percent $::env(BGM_MAX_BUFFER_PERCENT) {*}$args
  }
}
