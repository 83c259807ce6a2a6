# Port budget of a block, shared by the layout constraints, the corner report and the
# unit timing

set clock_period 2170

# Insertion delay of a laid-out block's clock tree at each corner. The laid-out
# blocks reach their flops at about 110 to 180 ps at the fast corner and 150 to
# 220 ps at the slow corner; these round up.
set io_latency_slow 250
set io_latency_fast 150

# Split each path between two units at the output port. A unit's outputs leave its
# flops with little logic, so the driving unit keeps a fifth of the period and the
# receiving unit, whose inputs often feed a multiplier or decoder, keeps three quarters.
# The two budgets add up to 1.05 periods, which leaves 0.05 (108.5 ps) for the wire.
set input_delay_max [expr {0.25 * $clock_period}]
set output_delay_max [expr {0.80 * $clock_period}]

# Let an input change from the clock edge on, which is all that the driving unit's
# minimum output delay promises
set input_delay_min 0
set output_delay_min 0
