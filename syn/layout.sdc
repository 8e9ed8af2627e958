# =============================================================================
# layout.sdc
# Timing constraints for the layout of one unit
# =============================================================================

# Units are picoseconds on ASAP7
set clock_period 2083
set input_max    [expr {0.10 * $clock_period}]
set input_min    50
set output_max   [expr {0.10 * $clock_period}]
set output_min   50

create_clock -name clk -period $clock_period [get_ports clk_i]

# The port delays are taken from clk_port, the clock at the registers of the
# neighbouring units. In the block those registers hang on the same clock
# tree as the unit's own, so a port delay counted from the ideal edge would
# give every input path the tree's insertion delay for setup and take it away
# for hold. Before CTS both clocks are ideal and arrive together. After CTS
# syn/port_clock.tcl refers the port delays to the clock pin of the unit's
# register whose latency is closest to the mean, at each corner.
create_clock -name clk_port -period $clock_period

# Hold takes no jitter margin, because launch and capture use the same edge,
# and the skew of the built clock tree is propagated.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold  0  [get_clocks {clk clk_port}]

# =============================================================================
# Port delays
# =============================================================================

# Each port of a unit faces a register of a neighbouring unit. A tenth of the
# period covers that register's clock-to-output or setup and the wire between
# the two units, so the unit keeps the rest of the cycle for its own logic.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock clk_port $data_inputs
set_input_delay  -min $input_min  -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================

# rst_ni is cut out of timing in synthesis and placement. Synthesis leaves
# asynchronous reset nets to layout, and the resizer buffers the reset net
# only after global placement, so its delay before then means nothing. The
# exception is taken back after CTS (syn/port_clock.tcl), so that recovery
# and removal at every register are timed from there to the final report.
set_false_path -from [get_ports rst_ni]
