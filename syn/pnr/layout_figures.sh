#!/bin/sh
# Figures of the reduced build's layout

reports=$1
status=0

# Report a figure that could not be read
lost() {
  echo "layout: $1 missing"
  status=1
}

# Report a release criterion that is not met
miss() {
  echo "layout: FAIL, $1"
  status=1
}

# Print the worst setup and hold slack of each corner after one step, and fail on
# negative slack after the final step
corner_slack() {
  step=$1
  report=$reports/corner_slack_$step.rpt
  if [ ! -f "$report" ]; then
    lost "$(basename "$report")"
    return
  fi
  for corner in WC BC; do
    for check in setup hold; do
      line=$(awk -v title="corner $corner: worst $check endpoint" '
        $0 == title { inside = 1; next }
        /^corner / { inside = 0 }
        inside && NF >= 4 && $NF ~ /^\(/ && $(NF - 1) ~ /^-?[0-9.]+$/ { print $1, $(NF - 1); exit }
      ' "$report")
      if [ -z "$line" ]; then
        lost "$check slack at $corner in $(basename "$report")"
        continue
      fi
      slack=${line##* }
      echo "layout: $step, $corner $check slack $slack ps at ${line% *} ($(basename "$report"))"
      if [ "$step" = final_report ] && awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
        miss "negative $check slack at $corner, $slack ps"
      fi
    done
  done
}

# Slack after clock tree synthesis, global routing and detailed routing
corner_slack cts
corner_slack global_route
corner_slack final_report

# Check that every net is routed
report=$reports/5_route_nets.rpt
if [ ! -f "$report" ]; then
  lost 5_route_nets.rpt
elif grep -qx 'design routed: 1' "$report"; then
  echo "layout: every net routed (5_route_nets.rpt)"
elif grep -qx 'design routed: 0' "$report"; then
  miss "unrouted nets, listed in the detailed route log"
else
  lost "routing state in 5_route_nets.rpt"
fi

# Count the violations of the detailed router
report=$reports/5_route_drc.rpt
if [ -f "$report" ]; then
  violations=$(grep -c '^violation type' "$report")
  echo "layout: $violations router DRC violations (5_route_drc.rpt)"
  if [ "$violations" -ne 0 ]; then
    miss "$violations router DRC violations"
  fi
else
  lost 5_route_drc.rpt
fi

[ $status = 0 ] && echo "layout: every release criterion met"
exit $status
