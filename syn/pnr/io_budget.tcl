# Port budget of a block, shared by the constraints and the corner report

set clock_period 2170

# Insertion delay of a laid-out block's clock tree at each corner. The laid-out
# blocks reach their flops at about 110 to 180 ps at the fast corner and 150 to
# 220 ps at the slow corner; these round up.
set io_latency_slow 250
set io_latency_fast 150

# A fifth of the period for the neighbouring block on every port
set input_delay_max [expr {0.20 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min 0
