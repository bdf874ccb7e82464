# ==============================================================================
# els_top.sdc : timing constraints of the block
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock
# ------------------------------------------------------------------------------
# 360 MHz core clock at the ASAP7 slow corner, in picoseconds
set clock_period          2780

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Ports are timed against the registers of the core and the memory side, which
# hang on the same core clock tree. Their clock is a virtual one, which the
# router gives the arrival of clk_i at the registers of this block as its
# latency, so that a port budget counts from the neighbour's clock pin and not
# from the root of the tree.
create_clock -name clk_port -period $clock_period

# ------------------------------------------------------------------------------
# Port budgets
# ------------------------------------------------------------------------------
# Inputs from the core (dispatch, issue, store data, commit, kill, CSR bus) and
# the memory side's wake, line loss, drain and non-speculative ports leave a
# flop of the sender. The sender may spend a quarter of the cycle on
# clock-to-output, one level of selection and the wire, so the block keeps the
# other three quarters.
set input_delay_max       700

# The memory side answers a load request or a store translation in the cycle
# it receives it, after its TLB and cache lookup. The block only registers the
# answer, so it keeps the last quarter of the cycle for it.
set response_delay_max    2080

# Outputs leave a flop, or one gate behind the synchronized reset. The core
# and the memory side act on them in the cycle they arrive, so the receiver
# keeps half of the cycle.
set output_delay_max      1390

# The load request and the translation request start the memory side's lookup
# of that same cycle, so the block keeps the first quarter of the cycle.
set request_delay_max     2080

# Hold at the fast corner. The fastest sending flop and the shortest wire give
# no less than 40 ps, and a receiving flop needs 20 ps of hold.
set input_delay_min       40
set output_delay_min      -20

set input_driver          BUFx2_ASAP7_75t_R
set output_load           2.0

# A unit laid out alone has none of the memory side's ports, so those two
# groups may be empty.
set response_inputs [get_ports -quiet {memory_els_load_response_i* memory_els_translation_response_i*}]
set request_outputs [get_ports -quiet {els_memory_load_request_o* els_memory_translation_request_o*}]
set data_inputs     [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set data_outputs    [all_outputs]

if {[llength $response_inputs] > 0} {
  set data_inputs [delete_from_list $data_inputs $response_inputs]
  set_input_delay  -clock clk_port -max $response_delay_max $response_inputs
  set_input_delay  -clock clk_port -min $input_delay_min    $response_inputs
  set_driving_cell -lib_cell $input_driver -pin Y $response_inputs
}
if {[llength $request_outputs] > 0} {
  set data_outputs [delete_from_list $data_outputs $request_outputs]
  set_output_delay -clock clk_port -max $request_delay_max  $request_outputs
  set_output_delay -clock clk_port -min $output_delay_min   $request_outputs
}

set_input_delay  -clock clk_port -max $input_delay_max    $data_inputs
set_input_delay  -clock clk_port -min $input_delay_min    $data_inputs
set_output_delay -clock clk_port -max $output_delay_max   $data_outputs
set_output_delay -clock clk_port -min $output_delay_min   $data_outputs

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
# therefore cut here and data pins alone are timed. A layout run must take this
# exception back once placement has built the reset tree.
set_false_path -to [all_registers -async_pins]
