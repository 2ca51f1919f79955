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

# Port loads
# Every port of a unit meets a route to a neighbouring unit. Outputs drive
# 10 fF, about 50 um of the platform's signal wire (0.17 fF/um) plus the
# receiving buffer, and inputs come from a BUFx2 driving the same route. A
# port that drives nothing would hide the buffering its route needs.
set port_load 10
set_load $port_load $outputs
set_load $port_load $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Reset
# mo_top releases rst_ni through its two-flop reset synchronizer, so the pin
# has no clock relation there and only the synchronizer sees it. Every unit
# below mo_top gets its rst_ni from that synchronizer's output flop, which
# is placed on the same clock tree, so in a unit run rst_ni keeps the input
# budgets above and recovery and removal are timed at every asynchronous
# pin and through every reset-to-output arc.
if { [current_design] == "mo_top" } {
  set_false_path -from [get_ports rst_ni]
}
