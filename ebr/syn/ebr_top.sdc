# ==============================================================================
# ebr_top.sdc : timing constraints of the block
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------
# 360 MHz core clock at the ASAP7 slow corner, in picoseconds
set clock_period          2780

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ports are timed against the registers of the neighbouring units, which hang
# on the same core clock tree. Their clock is a virtual one, which the router
# gives the arrival of clk_i at the registers of this block as its latency, so
# that a port budget counts from the neighbour's clock pin and not from the
# root of the tree.
create_clock -name clk_port -period $clock_period

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------
# Every input is launched from a flop of a neighbouring unit (rename, ROB,
# execute, load-store, TLB, fetch or the CSR bus). The sender may spend a
# quarter of the cycle on clock-to-output, one level of selection and the
# wire across the core, so the block keeps the other three quarters.
set input_delay_max       700

# Every output leaves a flop of the block, or one gate behind the synchronized
# reset. Rename applies a restore and fetch takes a redirect in the cycle they
# arrive, so the receiver keeps half of the cycle.
set output_delay_max      1390

# Hold at the fast corner. The fastest sending flop and the shortest wire give
# no less than 40 ps, and a receiving flop needs 20 ps of hold.
set input_delay_min       40
set output_delay_min      -20

set input_driver          BUFx2_ASAP7_75t_R
set output_load           2.0

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock clk_port -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_port -min $input_delay_min  $data_inputs
set_output_delay -clock clk_port -max $output_delay_max [all_outputs]
set_output_delay -clock clk_port -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell $input_driver -pin Y $data_inputs
set_load $output_load [all_outputs]

# ------------------------------------------------------------------------------
# Reset
# ------------------------------------------------------------------------------
# rst_ni is asynchronous and reaches only the clear pins of the reset
# synchronizer, so its path is cut. It still gets port delays like the data
# inputs, so that every port carries a minimum and a maximum delay.
set_input_delay  -clock clk_port -max $input_delay_max [get_ports rst_ni]
set_input_delay  -clock clk_port -min $input_delay_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# The synchronized reset drives the clear pin of every flop, and that net has
# no buffer tree until placement. Recovery and removal checks on clear pins are
# therefore cut here and data pins alone are timed. reset_timing.tcl removes
# this exception before clock tree synthesis, once placement has built the
# reset tree.
set_false_path -to [all_registers -async_pins]
