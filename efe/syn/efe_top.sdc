# ==============================================================================
# efe_top.sdc : timing constraints of the block
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------
# 360 MHz core clock at the ASAP7 slow corner, in picoseconds
set clock_period          2780

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ports are timed against the registers of the core and the memory side on
# the same clock tree, through a virtual clock that a layout run aligns with
# the arrival of clk_i at this block's registers.
create_clock -name clk_port -period $clock_period

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------
# Redirect, flush, commit, rename ready, the memory side's ready and the CSR
# bus leave a flop of the sender, which may spend a quarter of the cycle on
# clock-to-output and wire. Redirect and flush steer the prediction and the
# micro-op cache lookup in their own cycle, so the rest is the block's.
set input_delay_max       700

# The memory side answers a hit late in the request's cycle. The block only
# registers the answer, so it keeps the last quarter of the cycle.
set answer_delay_max      2080

# Outputs leave a flop and the receiver acts on them in their cycle, so it
# keeps half of the cycle.
set output_delay_max      1390

# A fetch request starts the memory side's lookup of the same cycle, so the
# block keeps the first quarter of the cycle for clock-to-output and wire.
set request_delay_max     2080

# Hold at the fast corner. The fastest sending flop and the shortest wire give
# no less than 40 ps, and a receiving flop needs 20 ps of hold.
set input_delay_min       40
set output_delay_min      -20

set input_driver          BUFx2_ASAP7_75t_R
set output_load           2.0

set answer_inputs   [get_ports -quiet {memory_efe_answer_i*}]
set request_outputs [get_ports -quiet {efe_memory_request_o*}]
set data_inputs     [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set data_outputs    [all_outputs]

if {[llength $answer_inputs] > 0} {
  set data_inputs [delete_from_list $data_inputs $answer_inputs]
  set_input_delay  -clock clk_port -max $answer_delay_max $answer_inputs
  set_input_delay  -clock clk_port -min $input_delay_min  $answer_inputs
  set_driving_cell -lib_cell $input_driver -pin Y $answer_inputs
}
if {[llength $request_outputs] > 0} {
  set data_outputs [delete_from_list $data_outputs $request_outputs]
  set_output_delay -clock clk_port -max $request_delay_max $request_outputs
  set_output_delay -clock clk_port -min $output_delay_min  $request_outputs
}

set_input_delay  -clock clk_port -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_port -min $input_delay_min  $data_inputs
set_output_delay -clock clk_port -max $output_delay_max $data_outputs
set_output_delay -clock clk_port -min $output_delay_min $data_outputs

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

# The synchronized reset drives the clear pin of every control flop and has no
# buffer tree before placement, so recovery and removal checks on clear pins
# are cut here and data pins alone are timed. A layout run must take this
# exception back once placement has built the reset tree.
set_false_path -to [all_registers -async_pins]
