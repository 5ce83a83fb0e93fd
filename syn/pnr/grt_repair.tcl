# Second design repair after global route
# The timing repair of global route runs after its design repair, and its rebuffering and hold
# buffers can leave drivers over their slew and capacitance limits with nothing to mend them, so
# we repair again on the global-route parasitics and route the touched nets.
# The incremental route also moves nets around congestion after the repair, and in one layout
# that took nine drivers over their capacitance limit again, three of them still over it after
# the final extraction. We therefore repeat the repair on the new routes, three passes in all.

for {set pass 1} {$pass <= 3} {incr pass} {
  global_route -start_incremental
  repair_design -cap_margin $::env(CAP_MARGIN) -verbose
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
}

report_check_types -max_slew -max_capacitance -max_fanout -violators
