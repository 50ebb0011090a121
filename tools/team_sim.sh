#!/usr/bin/env bash
# Run a testbench in the team simulator
#
# Arguments: top module, seed, then sources, options and plusargs
set -euo pipefail
top="$1"
seed="$2"
shift 2
exec poppy sim "$@" --top "$top" --seed "$seed" --cache cache
