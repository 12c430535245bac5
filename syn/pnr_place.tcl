# Detailed placement with a search of 100 um each way. The radius memory's
# 32x46 macros are placed as a tight block, and a cell that lands inside it
# (tie cells of the macro pins, clock buffers of the flops around it) finds no
# free row within the default search of 500 sites and 100 rows.
if {[info commands mq_detailed_placement] == ""} {
  rename detailed_placement mq_detailed_placement
  proc detailed_placement {args} {
    if {[lsearch -exact $args -max_displacement] < 0} {
      set args [concat [list -max_displacement {100 100}] $args]
    }
    mq_detailed_placement {*}$args
  }
}
