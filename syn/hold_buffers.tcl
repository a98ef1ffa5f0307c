# Hold buffer budget for clock tree synthesis

# Raise the share of hold buffers that timing repair may add, because every input port of a
# unit laid out alone reaches its registers with only the minimum input delay ahead of the
# clock tree, which in the tile comes from registers on the same tree.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper { args } {
  repair_timing_helper_stock {*}$args -max_buffer_percent $::env(LMG_HOLD_BUFFER_PERCENT)
}
