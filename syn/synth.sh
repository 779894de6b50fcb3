#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize one build and estimate its timing
# =============================================================================

set -euo pipefail

if [[ $# -ne 3 ]]; then
  echo "usage: $0 TOP FILE_LIST OUT_DIR" >&2
  exit 2
fi

syn_dir=$(cd "$(dirname "$0")" && pwd)
export SYN_TOP=$1
export SYN_FILE_LIST=$2
export SYN_OUT_DIR=$3
export TMPDIR=/tmp

: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

mkdir -p "$SYN_OUT_DIR"

# Synthesis
yosys -q -l "$SYN_OUT_DIR/yosys.log" -c "$syn_dir/synth.tcl"

# Timing estimate
sta -no_init -no_splash -exit "$syn_dir/timing.tcl" >"$SYN_OUT_DIR/timing.txt"

# Summary
python3 "$syn_dir/summary.py" "$SYN_OUT_DIR" "$SYN_TOP" | tee "$SYN_OUT_DIR/summary.txt"
