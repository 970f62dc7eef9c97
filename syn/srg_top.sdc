# 96 MHz core clock
create_clock -name clk_i -period 10.417 [get_ports clk_i]

# CLOCK AT THE BUS
# The bus fabric and the entropy source sit on the same clock tree as the engine, so their
# registers see clk_i with the insertion delay of ours. Every port delay is therefore given
# against clk_i at a clock pin of our own tree (-reference_pin). That pin has the registers' ideal
# edge before clock tree synthesis and the propagated tree's arrival at each corner after it, so
# setup and hold at the ports compare registers on both sides of the bus at both corners. No
# clock carries a source latency, because clock tree synthesis lengthens the tree toward one.
#
# Each check takes the end of the tree that is worse for it: a late launch and an early capture
# for setup, an early launch and a late capture for hold. The key store macro's clock pin below
# stands for the early end and the zeroization mark register for the late end. The pins follow
# the tree as it moves, but another sink can become an end, so the layout summary gives both pins'
# arrival beside the tree's ends at each corner. A pin that is renamed must be renamed here too,
# because the router stops on a reference pin that names nothing.
set early_sink [get_pins {u_keystore.u_ram.g_macros.g_row[1].g_column[0].g_2048x64.u_macro/A_CLK}]
set late_sink [get_pins {u_keystore.u_records.zero_pending_q[459]*/CLK}]

# Synthesis reads a reference pin as the clock itself and, while it estimates a tree, times such
# port delays from the clock's source. Any network latency on clk_i makes it time them from the
# registers' edge instead. The value cancels at the ports and the propagated tree replaces it.
set_clock_latency 0 [get_clocks clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# BUS BUDGETS
# Every port is registered on the far side. The fabric launches inputs 3.0 ns after its clock
# edge and captures outputs 3.0 ns before it, and leaves at least 0.2 ns of hold to either side.
set input_budget 3.0
set output_budget 3.0
set bus_hold 0.2

# PORT DELAYS
# The -min delays name another pin than the -max ones, so they are added beside them.
set_input_delay -max $input_budget -clock clk_i -reference_pin $late_sink $data_inputs
set_input_delay -min $bus_hold -clock clk_i -reference_pin $early_sink -add_delay $data_inputs
set_output_delay -max $output_budget -clock clk_i -reference_pin $early_sink [all_outputs]
set_output_delay -min [expr {-$bus_hold}] -clock clk_i -reference_pin $late_sink -add_delay \
  [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.02 [all_outputs]
