# Hold repair past the buffer limit

# Repair hold again after the tree with room for more buffers, then legalize.
# A unit laid out alone sees its wide data inputs arrive 40 ps after the
# ideal edge while its own flops are clocked through the tree, so nearly
# every input bit needs hold buffers. The default cap of 20% of the cells
# stops that repair short on lk_rxdemux.
if {[worst_slack -min] < 0} {
  repair_timing -hold -max_buffer_percent 100
  detailed_placement
}
