# Port budget of a block, shared by the layout constraints, the corner report and the
# unit timing

set clock_period 2170

# Insertion delay of a laid-out block's clock tree at each corner. The laid-out
# blocks reach their flops at about 110 to 180 ps at the fast corner and 150 to
# 220 ps at the slow corner; these round up.
set io_latency_slow 250
set io_latency_fast 150

# Charge every port with 0.55 of the period outside the block. A path across a unit
# boundary then takes 0.45 of the period in each unit and leaves 0.1 (217 ps) for the
# wire between them.
set input_delay_max [expr {0.55 * $clock_period}]
set output_delay_max [expr {0.55 * $clock_period}]

# Let an input change from the clock edge on, which is all that the driving unit's
# minimum output delay promises
set input_delay_min 0
set output_delay_min 0
