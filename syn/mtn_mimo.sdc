# =============================================================================
# mtn_mimo.sdc
# Timing constraints, one 480 MHz clock
# =============================================================================

# Units are picoseconds on ASAP7
set clock_period 2083
set input_max    [expr {0.60 * $clock_period}]
set input_min    50
set output_max   [expr {0.60 * $clock_period}]
set output_min   50

# A unit synthesized alone sees registers of its neighbours at its ports, as
# a register wrapper would. Its port delays are therefore one register's
# clock-to-output and setup, so that its port paths are timed as the
# register paths they are in the block and cannot loosen the clock.
if {[llength [get_ports -quiet psel_i]] == 0 || [llength [get_ports -quiet rd0_arvalid_o]] == 0} {
  set input_max  [expr {0.05 * $clock_period}]
  set output_max [expr {0.05 * $clock_period}]
}

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_ni is cut out of timing here. Synthesis leaves asynchronous reset nets
# unbuffered for layout, so the recovery of one net to every register would
# mean nothing and could relax the clock. The unit layouts time its recovery
# and removal after CTS.
set_false_path -from [get_ports rst_ni]
