# Timing repair with an iteration cap

# Cap every timing repair of the stage at ISK_REPAIR_ITERATIONS. On the
# sequencer's top level the repair stops improving the job blocks' grant
# paths after a few hundred iterations and then runs for hours without
# progress.
if { [info commands isk_repair_timing_uncapped] == "" } {
  rename repair_timing_helper isk_repair_timing_uncapped
  proc repair_timing_helper { args } {
    isk_repair_timing_uncapped -max_iterations $::env(ISK_REPAIR_ITERATIONS) {*}$args
  }
}
