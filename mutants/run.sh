#!/usr/bin/env bash
# Mutation run
#
#   mutants/run.sh [-j jobs] [id ...]
#   mutants/run.sh --apply id folder
#
# MUTANT_TABLE is the table (mutants/table.tsv unless set), MUTANT_BUILD the build folder,
# MUTANT_TIMEOUT the wall-clock limit of one mutant in seconds and MUTANT_CI_UNITS the units
# whose share of the table is in CI. A test that runs dv/dv.mk is a top-level test in the
# simulator, which needs TEAM_SIM and DV_TEAM_STATE from the environment (mutants.mk passes
# both).

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/mutants/table.tsv}
build=${MUTANT_BUILD:-$(dirname "$root")/build/mutants}
timeout=${MUTANT_TIMEOUT:-2400}
ci_units=${MUTANT_CI_UNITS:-front memory slots lane verifier tracker}
jobs=$(nproc)

# Field of one row, by column name
field() {
  awk -F'\t' -v id="$1" -v name="$2" \
    'NR == 1 { for (i = 1; i <= NF; i++) col[$i] = i; next } $1 == id { print $col[name] }' "$table"
}

# Apply one row to a copy of a file, by text
apply_one() {
  local id=$1 path=$2

  # Find the old line by its text, nearest the drawn line if it occurs twice
  OLD=$(field "$id" old) NEW=$(field "$id" new) LINE=$(field "$id" line) perl -e '
      my ($path) = @ARGV;
      open my $in, "<", $path or die "$path: $!";
      chomp(my @lines = <$in>);
      close $in;
      my $best = 0;
      for my $number (1 .. @lines) {
        next unless $lines[$number - 1] eq $ENV{OLD};
        $best = $number if !$best || abs($number - $ENV{LINE}) < abs($best - $ENV{LINE});
      }
      exit 3 unless $best;
      $lines[$best - 1] = $ENV{NEW};
      open my $out, ">", $path or die "$path: $!";
      print $out "$_\n" for @lines;' "$path"
}

# A top-level run counts as built once every test log shows the testbench's start line and
# the testbench knows the test, since a misspelt name fails like a kill
top_started() {
  local log logs=0
  for log in "$1"/build/test/top/*/*/*.log; do
    [[ -e $log ]] || continue
    logs=$((logs + 1))
    grep -Eq '^[a-z0-9_]+: seed [0-9]+$' "$log" || return 1
    ! grep -q 'no test named' "$log" || return 1
  done
  [[ $logs -gt 0 ]]
}

# Apply one fault to a copy and run its test
run_one() {
  local id=$1 dir=$build/$1 file test started rc result
  file=$(field "$id" file)
  test=$(field "$id" test)
  rm -rf "$dir"
  mkdir -p "$dir/build"
  cp -r "$root/rtl" "$root/dv" "$dir/"

  if ! apply_one "$id" "$dir/$file"; then
    echo "gone" > "$dir/result"
    echo "run: $id gone, old text not found in $file"
    return
  fi

  started=$SECONDS
  set +e
  # Compile the models without optimization, since every mutant is built once and runs for
  # seconds, and the optimized C++ build takes several times longer
  (cd "$dir" && env -u MFLAGS -u MAKELEVEL -u ROOT BUILD="$dir/build" \
    MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    timeout "$timeout" bash -c "$test") > "$dir/log.txt" 2>&1
  rc=$?
  set -e

  # A build error or a timeout is never a kill
  if [[ $rc == 124 ]]; then
    result="timed out"
  elif [[ $test == *dv/dv.mk* ]] && ! top_started "$dir"; then
    result="not built"
  elif ! grep -Eq '^[0-9]+ passed, [0-9]+ failed$|^PASS$|^ *FAIL\b|Verilog \$(finish|stop|fatal)|Assertion failed|^\[[0-9]+\] %(Error|Fatal)' "$dir/log.txt"; then
    result="not built"
  elif [[ $rc == 0 ]] && grep -Eq '^[0-9]+ passed, 0 failed$|^PASS$' "$dir/log.txt" &&
    ! grep -Eq '[1-9][0-9]* failed$|^ *FAIL\b|Assertion failed|%Error|%Fatal' "$dir/log.txt"; then
    result="survived"
  else
    result="killed"
  fi
  echo "$result" > "$dir/result"
  echo "run: $id $result ($file, $((SECONDS - started)) s)"
}

# Copy the RTL to a folder with one row applied, for an equivalence proof
if [[ ${1:-} == --apply ]]; then
  rm -rf "$3/rtl"
  mkdir -p "$3"
  cp -r "$root/rtl" "$3/"
  if ! apply_one "$2" "$3/$(field "$2" file)"; then
    echo "run: $2 gone, old text not found in $(field "$2" file)" >&2
    exit 3
  fi
  echo "run: $2 applied in $3/$(field "$2" file)"
  exit 0
fi
if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi
if [[ ${1:-} == -j ]]; then
  jobs=$2
  shift 2
fi

# Pick the rows
mkdir -p "$build"
if [[ $# -gt 0 ]]; then
  ids=("$@")
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
fi

# Set aside rows whose unit has no test yet
runnable=()
waiting=0
for id in "${ids[@]}"; do
  if [[ -z $(field "$id" file) ]]; then
    echo "run: $id is not in the table" >&2
    exit 2
  fi
  if [[ $(field "$id" test) == make* ]]; then
    runnable+=("$id")
  else
    echo "run: $id waiting ($(field "$id" file), $(field "$id" test))"
    waiting=$((waiting + 1))
  fi
done

# Start the slowest runs first: Verilator builds, then top-level tests, then unit tests in
# the simulator
mapfile -t runnable < <(for id in "${runnable[@]}"; do
  test=$(field "$id" test)
  case $test in
    *dv.mk*) kind=2 ;;
    *-sim|*sim-team|*" team") kind=3 ;;
    *) kind=1 ;;
  esac
  # Name a unit that is not in the list, so that the id stays the third field
  unit=$(echo "$test" | grep -Eo 'track|ctx|verify|approx|lane|dispatch|rsm|store|dv\.mk' | head -1 || true)
  echo "$kind ${unit:-other} $id"
done | awk '{ print $1, index("track ctx verify approx lane dispatch rsm store dv.mk", $2), $3 }' |
  sort -n -k1,1 -k2,2 | cut -d' ' -f3)

# Run the mutants side by side
echo "run: ${#runnable[@]} mutants on $jobs jobs in $build"
if [[ ${#runnable[@]} -gt 0 ]]; then
  printf '%s\n' "${runnable[@]}" | xargs -P "$jobs" -I{} "$0" --one {}
fi

# Count the results
declare -A count=()
failing=0
: > "$build/results.tsv"
for id in "${runnable[@]}"; do
  result=$(cat "$build/$id/result")
  count[$result]=$((${count[$result]:-0} + 1))
  printf '%s\t%s\n' "$id" "$result" >> "$build/results.tsv"
  # A run that timed out or did not build has not shown the row killed or survived
  if [[ $result == "timed out" || $result == "not built" ]]; then
    echo "run: $id $result, which is no verdict"
    failing=1
  fi
  if [[ $result == survived ]]; then
    status=$(field "$id" status)
    if [[ $status == equivalent* || $status == "proved equivalent"* || $status == waived* ]]; then
      echo "run: $id survived, accepted as ${status%%:*}"
    elif [[ " $ci_units " == *" $(field "$id" unit) "* ]]; then
      echo "run: $id survived in a unit that is in CI"
      failing=1
    fi
  fi
done
echo "run: ${count[killed]:-0} killed, ${count[survived]:-0} survived"
echo "run: ${count[not built]:-0} not built, ${count[timed out]:-0} timed out," \
  "${count[gone]:-0} gone, $waiting waiting"
exit $failing
