#!/usr/bin/env bash
# Equivalence checking of one mutant row
#
#   mutants/equiv.sh ROW.equiv WORK
#
# WORK holds gold/rtl (the original) and gate/rtl (the row applied). The row's file names the
# top, the modules to compare at their pins alone, and the builds. RTL_EQUIV is the checking
# command (tools/tools.mk passes it).
set -euo pipefail

row=$1
work=$(realpath "$2")

# Read the row's settings
setting() {
  awk -v key="$1" '$1 == key { $1 = ""; sub(/^ /, ""); print }' "$row"
}
top=$(setting top)
boxes=$(setting boxes)
builds=$(setting builds)
if [[ -z $top || -z $builds ]]; then
  echo "equiv: $row names no top or no build"
  exit 2
fi

# Refuse a box whose module the row changes, since its inside would go unchecked
differences=$(diff -rq "$work/gold/rtl" "$work/gate/rtl" || true)
changed=$(awk '$1 == "Files" && $5 == "differ" { print $4 }' <<< "$differences")
if [[ -z $changed || $(grep -c . <<< "$differences") != $(grep -c . <<< "$changed") ]]; then
  echo "equiv: the row must change existing files alone"
  echo "$differences"
  exit 2
fi
for file in $changed; do
  for module in $(sed -n 's/^ *module \+\([A-Za-z0-9_]\+\).*/\1/p' "$file"); do
    if [[ " $boxes " == *" $module "* ]]; then
      echo "equiv: $module is changed and is a black box of the row"
      exit 2
    fi
  done
  echo "equiv: changed $file"
done

# Check each build, full and reduced
for build in $builds; do
  case $build in
    full) defines=() ;;
    reduced) defines=(PPK_REDUCED) ;;
    *) echo "equiv: unknown build $build"; exit 2 ;;
  esac
  echo "equiv: $build build, top $top"
  start=$SECONDS
  $RTL_EQUIV "$work/gold" "$work/gate" "$work/$build" "$top" "$boxes" "${defines[@]}"
  echo "equiv: $build build equivalent in $((SECONDS - start)) s"
done
echo "equiv: proved"
