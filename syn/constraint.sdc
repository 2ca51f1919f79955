# Mellen-OLT timing constraints (ASAP7 libraries are in ps)

set clk_period 3200

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port reference
# The logic on the other side of every port hangs off the same balanced clock
# tree, so port delays count from the clock pin of one of our flops instead of
# from clk_i. Otherwise the insertion delay after CTS turns every input into a
# hold violation (about 130 ps at WC on a small unit).
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
set reference [lindex [lsort [lsearch -all -inline -glob $clock_pins */CLK]] 0]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]

# Port budgets
# Input max 640 ps: a fifth of the period for the driving flop's clock-to-Q and the route to us.
set_input_delay -max 640 -clock clk_i -reference_pin $reference $inputs
# Input min 20 ps: below the fast-corner clock-to-Q of an ASAP7 flop (about 34 ps), no wire counted.
set_input_delay -min 20 -clock clk_i -reference_pin $reference $inputs
# Output max 640 ps: a fifth of the period for the route and the capturing flop's setup time.
set_output_delay -max 640 -clock clk_i -reference_pin $reference $outputs
# Output min -20 ps: the capturing flop needs data held 20 ps, above its fast-corner hold time (about 9 ps).
set_output_delay -min -20 -clock clk_i -reference_pin $reference $outputs

# Reset
# rst_ni is asserted asynchronously and released through the two-flop reset
# synchronizer in mo_top, so no path from the port has a clock relation.
# Recovery and removal at the flops are timed from the synchronizer output
# when mo_top is the top.
set_false_path -from [get_ports rst_ni]
