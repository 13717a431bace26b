# Write data path

# Spread the core so that its 5,440 ports fit on the die edge. The unit
# reads a whole line from each of the eight ports, and at 40% the edge
# holds only 2,632 pin positions.
export CORE_UTILIZATION = 8
