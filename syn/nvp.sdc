# Timing constraints of nvp_top, one 64 MHz clock
current_design nvp_top

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]

# Port timing of the interface specification, section "Port timing"
set_clock_uncertainty -setup 0.3 [get_clocks clk]
set_clock_uncertainty -hold 0.1 [get_clocks clk]

set io_max [expr {0.25 * $clk_period}]
set io_min 0.2

# The port budgets count from the clock edge as it reaches our flops, because
# the logic around the unit sits on the same balanced tree. With ports timed
# from the ideal edge instead, a unit laid out alone had its whole insertion
# delay (3.2 ns on nvp_tcm) charged to its output paths and to the hold of its
# inputs. So the delays refer to the clock pin of one of our flops (the first
# by name). That pin sees the ideal edge before the clock tree is built and the
# propagated one after. An SRAM macro's clock pin is no reference, because
# detailed routing moved the first register file macro's clock by about
# 0.3 ns against the global route estimate, and every port budget with it.
set flop_clock_pins {}
set register_file_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set master [get_property [get_cells -of_objects $pin] ref_name]
  if {$master eq "RM_IHPSG13_2P_64x32_c2"} {
    lappend register_file_clock_pins $pin
  } elseif {![string match RM_IHPSG13_* $master]} {
    lappend flop_clock_pins [get_full_name $pin]
  }
}
set reference_pin [lindex [lsort $flop_clock_pins] 0]
set reference [list -clock clk -reference_pin [get_pins $reference_pin]]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max {*}$reference $data_inputs
set_input_delay -min $io_min {*}$reference $data_inputs
set_output_delay -max $io_max {*}$reference [all_outputs]
set_output_delay -min [expr {-$io_min}] {*}$reference [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs

# The two-port register file macros ask for 0.94 ns of hold on their write
# data at the slow corner. Detailed routing took about 0.4 ns of hold slack
# there that the global route estimate did not show, so the hold repair aims
# that much higher at those clock pins. This tightens the check and relaxes
# nothing.
if {[llength $register_file_clock_pins] > 0} {
  set_clock_uncertainty -hold 0.5 $register_file_clock_pins
}
set_load 0.01 [all_outputs]

# PRDATA and PSLVERR follow the APB inputs in the same cycle, the only such
# paths the specification allows. The input and output delays above already
# leave them the middle of the period, so they need no exception.

# At the top, rst_ni is asynchronous and reaches only the two-stage reset
# synchronizer. A unit laid out alone gets the synchronized reset instead, so
# there rst_ni is timed like any other input.
if {[llength [get_cells -quiet u_reset_sync]] > 0} {
  set_input_delay 0 -clock clk [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -max $io_max {*}$reference [get_ports rst_ni]
  set_input_delay -min $io_min {*}$reference [get_ports rst_ni]
}

# The synchronized reset reaches only the flops' asynchronous clears, through
# one net that is not buffered until placement, so before placement we time
# data pins only. Set NVP_TIME_RESET to 1 for layout, where the buffered reset
# tree is timed as well. No path goes through the reset into logic, which make
# elab checks, so nothing else needs cutting.
if {![info exists ::env(NVP_TIME_RESET)] || $::env(NVP_TIME_RESET) != 1} {
  set_false_path -to [all_registers -async_pins]
}
