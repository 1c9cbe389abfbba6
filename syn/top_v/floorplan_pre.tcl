# Whole-build floorplan hook

# Skip the dead-logic pass
# On the joined build it ran for more than 20 minutes without finishing,
# spending its time in net driver lookups.
# Yosys has already removed unloaded logic within each netlist, so at most the
# logic behind a lane output that isk_mmul leaves unread stays in, which changes
# no timed path.
proc eliminate_dead_logic { args } {
  puts "eliminate_dead_logic skipped for the joined build"
}
