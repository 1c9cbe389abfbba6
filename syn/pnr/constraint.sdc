# Unit timing, 450 MHz

current_design $::env(DESIGN_NAME)

set clk_period 2222

# Port delays as a share of the period. The minimum input delay covers the
# clock insertion delay of the driving unit, which shares this clock tree;
# without it every input-to-register path shows a hold violation of about the
# tree's latency once clocks are propagated. ISK_INPUT_SHARE replaces the
# maximum input share, so that a unit can be timed with later inputs.
set input_share 0.20
if { [info exists ::env(ISK_INPUT_SHARE)] } {
  set input_share $::env(ISK_INPUT_SHARE)
}
set input_max [expr {$input_share * $clk_period}]
set input_min [expr {0.10 * $clk_period}]
set output_max [expr {0.20 * $clk_period}]
set output_min [expr {0.02 * $clk_period}]

# Port drive and load (fF)
set drive_cell BUFx2_ASAP7_75t_R
set drive_pin Y
set port_load 2.0

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell $drive_cell -pin $drive_pin [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# Sequencer job block. Its request and its micro-op leave the block and are
# arbitrated and selected in the sequencer before the grant and port
# registers, so these outputs leave the wires and the arbiter half of the
# period. The grant and the port hints come
# straight from sequencer registers and feed the job's pick, which takes most
# of the other half. The minimum input delay is only a
# register's clock-to-output time, because the sequencer clocks the block's
# pin together with its own registers, so the block pads its own inputs for
# the latency of its internal clock tree instead of the top level padding
# every input.
if { $::env(DESIGN_NAME) == "isk_seq_job" } {
  set_output_delay -max [expr {0.50 * $clk_period}] -clock clk \
    [get_ports {request_mul request_alu request_aux issue_*}]
  set_input_delay -max $input_min -clock clk \
    [get_ports {grant mul_free alu_free aux_free aux_ready[*]}]
  set_input_delay -min [expr {0.02 * $clk_period}] -clock clk $data_inputs
}

# DMA parts. Their inputs come from the DMA's registers and ports on the
# part's own clock, so the minimum is a register's clock-to-output time, and
# each part pads its inputs for its internal tree.
if { $::env(DESIGN_NAME) in {isk_dma_rd isk_dma_wr isk_dma_decode isk_dma_lrd isk_dma_lwr} } {
  set_input_delay -min [expr {0.02 * $clk_period}] -clock clk $data_inputs
}

# Sequencer with hardened blocks. Its inputs come from units on the same
# clock tree, so their delays are taken from the clock at one of the
# sequencer's own registers. Once the clock is propagated they then include
# the tree's latency, as the driving units' launch does, and the minimum is a
# register's clock-to-output time.
if { $::env(DESIGN_NAME) == "isk_seq" && [info exists ::env(BLOCKS)] } {
  set reference_pins [all_registers -clock_pins]
  if { [llength $reference_pins] > 0 } {
    set reference_pin [lindex $reference_pins 0]
    set_input_delay -max $input_max -clock clk -reference_pin $reference_pin $data_inputs
    set_input_delay -min [expr {0.02 * $clk_period}] -clock clk -reference_pin $reference_pin \
      $data_inputs
  }
}

set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]

# Leave the reset untimed until the clock tree is built. It has no buffer tree
# before placement, and reset_timing.tcl removes this exception after CTS.
set_false_path -from [get_ports rst_n]
