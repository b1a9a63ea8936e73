# Detailed placement of the clock tree step with the 100 um displacement
# limit of DETAIL_PLACEMENT_ARGS, which this step does not read. A leaf
# buffer for the record RAMs' clock pins of the large context unit lands in
# channels closed by macro halos, further from a free site than the default
# reach of 500 sites.
rename detailed_placement sj_stock_detailed_placement
proc detailed_placement { args } {
  sj_stock_detailed_placement -max_displacement {100 100} {*}$args
}
