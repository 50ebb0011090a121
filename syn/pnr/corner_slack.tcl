# Worst slack at each corner

foreach corner $::env(CORNERS) {
  puts "corner $corner: worst setup endpoint"
  report_checks -path_delay max -corner $corner -format end
  puts "corner $corner: worst hold endpoint"
  report_checks -path_delay min -corner $corner -format end
}
