#!/usr/bin/env bash
# =============================================================================
# run.sh : SymbiYosys proofs and their Verilator mirrors
# =============================================================================
#
# Usage: dv/formal/run.sh [build-dir] [name-filter]

set -u
export TMPDIR=/tmp

FORMAL_DIR=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$FORMAL_DIR/../.." && pwd)
BUILD_DIR=$(mkdir -p "${1:-$ROOT/build/formal}" && cd "${1:-$ROOT/build/formal}" && pwd)
FILTER=${2:-}
MIRROR_SEED=${MIRROR_SEED:-1}
MIRROR_CYCLES=${MIRROR_CYCLES:-200000}
PROOF_TIME_LIMIT=${PROOF_TIME_LIMIT:-900}
failed=0
proofs=0

# A missing tool fails the run rather than skipping proofs
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla verilator timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "run.sh: missing tool $tool" >&2
    exit 1
  fi
done

# Method column: an unbounded proof, or a bounded check with its depth
method_of() {
  local sby=$1 task=$2 mode depth engine
  mode=$(sed -n "s/^\($task: *\)\?mode *//p" "$sby" | head -1)
  depth=$(sed -n "s/^\($task: *\)\?depth *//p" "$sby" | head -1)
  engine=$(sed -n '/^\[engines\]/,/^\[/p' "$sby" | sed -n "s/^\($task: *\)\?\(abc\|smtbmc\)/\2/p" |
    head -1 | awk '{print $1 "-" $2}')
  case $mode in
    prove) if [ -n "$depth" ]; then echo "prove k=$depth"; else echo "prove $engine"; fi ;;
    cover) echo "cover depth ${depth:-20}" ;;
    *) echo "bmc depth ${depth:-20}" ;;
  esac
}

# Mirrors: every harness in one Verilator build, run once per harness, each
# property as concurrent SVA under random stimulus
sim_dir=$BUILD_DIR/mirror
rtl_files=$(sed -n 's#^\.\./\.\./\.\./##p' "$FORMAL_DIR"/*/*.sby | awk '!seen[$0]++' | sed "s#^#$ROOT/#")
harness_files=$(ls "$FORMAL_DIR"/*/th_fv_*.sv)
mirror_built=0
if verilator --binary --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
    --x-initial unique --x-assign unique --top-module th_fv_tb --Mdir "$sim_dir" -o sim \
    $rtl_files $harness_files "$FORMAL_DIR/th_fv_tb.sv" >"$BUILD_DIR/mirror_build.log" 2>&1; then
  mirror_built=1
fi

printf '%-14s %-22s %-8s %7s   %-8s %s\n' Proof Method Result Time Mirror Detail
while read -r name folder task expect; do
  case $name in '#'* | '') continue ;; esac
  if [ -n "$FILTER" ] && [[ $name != *$FILTER* ]]; then continue; fi
  sby_file=$(ls "$FORMAL_DIR/$folder"/*.sby)
  [ "$task" = - ] && task=""

  # Proof
  start=$(date +%s)
  rm -rf "$BUILD_DIR/$name"
  (cd "$FORMAL_DIR/$folder" && timeout "$PROOF_TIME_LIMIT" \
    sby -f -d "$BUILD_DIR/$name" "$(basename "$sby_file")" $task >"$BUILD_DIR/$name.sby.log" 2>&1)
  seconds=$(($(date +%s) - start))
  result=$(awk '{print $1}' "$BUILD_DIR/$name/status" 2>/dev/null)
  result=${result:-ERROR}
  proofs=$((proofs + 1))
  detail=$(grep -o 'failed assertion [^ ]* .*' "$BUILD_DIR/$name.sby.log" | head -1)

  # A cover task shows how deep its proof must go, and has no mirror of its own
  mirror=FAIL
  if [ "$task" = cover ]; then
    mirror=-
  elif [ $mirror_built = 1 ] &&
    "$sim_dir/sim" +verilator+seed+"$MIRROR_SEED" +verilator+rand+reset+2 +HARNESS="$name" \
      +CYCLES="$MIRROR_CYCLES" >"$BUILD_DIR/$name.mirror.log" 2>&1 &&
    grep -q "^PASS $name" "$BUILD_DIR/$name.mirror.log"; then
    mirror=PASS
  else
    detail="$detail$(grep -m1 -o 'Assertion failed in [^:]*' "$BUILD_DIR/$name.mirror.log")"
  fi

  printf '%-14s %-22s %-8s %6ss   %-8s %s\n' "$name" "$(method_of "$sby_file" "${task:-none}")" "$result" \
    "$seconds" "$mirror" "$detail"
  # A row marked xfail is a listed known issue and does not fail the run.
  # mirror-xfail lists the mirror alone, so the proof must still pass.
  mirror_bad=0
  { [ "$mirror" != PASS ] && [ "$mirror" != - ]; } && mirror_bad=1
  if [ "${expect:-}" = mirror-xfail ]; then
    if [ "$result" != PASS ]; then
      failed=1
    elif [ $mirror_bad = 1 ]; then
      echo "               XFAIL $name mirror is a listed known issue"
    else
      echo "               XPASS $name mirror is listed as failing but passed"
    fi
  elif [ "$result" != PASS ] || [ $mirror_bad = 1 ]; then
    if [ "${expect:-}" = xfail ]; then
      echo "               XFAIL $name is a listed known issue"
    else
      failed=1
    fi
  elif [ "${expect:-}" = xfail ]; then
    echo "               XPASS $name is listed as failing but passed"
  fi
done <"$FORMAL_DIR/proofs.txt"

# An undecided proof (UNKNOWN, TIMEOUT or ERROR) counts as a failure above
if [ $proofs = 0 ]; then
  echo "run.sh: no proof selected" >&2
  failed=1
fi
exit $failed
