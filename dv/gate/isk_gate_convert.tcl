# Cell netlist to plain Verilog

yosys -import

set unit $::env(GATE_UNIT)

# Give every cell its liberty function
# The clock gates have no function on their internal state and are skipped, so a
# netlist that used one would fail the hierarchy check below.
foreach lib $::env(GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}

# Read the netlist and flatten its cells into the unit
read_verilog $::env(GATE_NETLIST)
hierarchy -check -top $unit
flatten -noscopeinfo
hierarchy -top $unit

# Stop on any cell left unmapped
select -assert-none t:* t:\$* %d
opt_clean
stat

# Write the port list and the netlist
tee -q -o $::env(GATE_PORTS) portlist $unit
write_verilog -noattr $::env(GATE_OUT)
