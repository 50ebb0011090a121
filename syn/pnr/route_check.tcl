# Routing state after detailed routing

# Write whether every net is routed; the unrouted nets go to the step's log
set route_report [open $::env(REPORTS_DIR)/5_route_nets.rpt w]
puts $route_report "design routed: [design_is_routed -verbose]"
close $route_report
