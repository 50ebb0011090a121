#!/bin/sh
# Figures of the reduced build's layout

reports=$1
missing=0

# Report a figure that could not be read
lost() {
  echo "layout: $1 missing"
  missing=1
}

# Print the worst setup and hold slack of each corner after one step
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
      else
        echo "layout: $step, $corner $check slack ${line##* } ps at ${line% *} ($(basename "$report"))"
      fi
    done
  done
}

# Slack after clock tree synthesis, global routing and detailed routing
corner_slack cts
corner_slack global_route
corner_slack final_report

# Count the violations of the detailed router
report=$reports/5_route_drc.rpt
if [ -f "$report" ]; then
  echo "layout: $(grep -c '^violation type' "$report") router DRC violations (5_route_drc.rpt)"
else
  lost 5_route_drc.rpt
fi

exit $missing
