#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the unit and top-level test lists
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/test}
jobs=${JOBS:-$(nproc)}
filter=${TEST_FILTER:-}
cd "$root"

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-assign unique --x-initial unique -Irtl)
unit_jobs=$(( jobs > 1 ? jobs / 2 : 1 ))
top_jobs=${TOP_JOBS:-$unit_jobs}
top_opt=${TOP_OPT:--O1}
# Compiler cache where installed. Mutant copies differ by one line, so most
# of their generated C++ is found in the cache.
if command -v ccache >/dev/null && [[ -z ${OBJCACHE:-} ]]; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-${TMPDIR:-/tmp}/th_ccache}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-3G}
fi

reduced=(-GNUM_TRACKERS=32 -GINTERNAL_TRACKERS=4 -GWB_ENTRIES=16
         -GSF_SETS=512 -GSLC_SETS=256)

# COVERAGE=1 adds line and branch points, and every run writes its data
coverage=${COVERAGE:-0}
[[ $coverage == 1 ]] && vflags+=(--coverage-line)

# ---------------------------------------------------------------------------
# Sub-commands used through xargs
# ---------------------------------------------------------------------------

case ${1:-} in
  --build-unit)
    # name, testbench folder, top module, then -G parameter overrides
    # A testbench folder may name its RTL in files.f, else the whole design.
    out=$build/unit/$2
    rtl_list=rtl/th_home.f
    [[ -f dv/unit/$3/files.f ]] && rtl_list=dv/unit/$3/files.f
    mkdir -p "$out"
    verilator "${vflags[@]}" -j 2 "${@:5}" -f "$rtl_list" dv/unit/"$3"/*.sv \
      --top-module "$4" -Mdir "$out" -o sim >"$out/build.log" 2>&1 ||
      echo "BUILD-FAIL unit $2 (see $out/build.log)"
    echo "$SECONDS s build unit $2" >>"$build/times.txt"
    exit 0 ;;
  --build-top)
    out=$build/top_$2
    params=()
    [[ $2 == reduced ]] && params=("${reduced[@]}")
    mkdir -p "$out"
    # Output groups are off, so that a mutant recompiles only the C++ files
    # that its line changes and takes the rest from the compiler cache.
    # Verilator would otherwise join the files into one group per build job.
    verilator "${vflags[@]}" "${params[@]}" --build-jobs "$top_jobs" --output-groups 0 \
      -MAKEFLAGS "OPT_FAST=$top_opt" \
      -f rtl/th_home.f -f dv/tb_top.f \
      --top-module tb_th_home -Mdir "$out" -o sim >"$out/build.log" 2>&1 ||
      echo "BUILD-FAIL top $2 (see $out/build.log)"
    echo "$SECONDS s build top $2" >>"$build/times.txt"
    exit 0 ;;
  --run)
    # A test passes when the simulator exits 0 and prints its PASS line.
    # An xfail=<tag> line is a listed known issue. It counts as XFAIL only
    # when the run exits 0 with its own SHORTFALL line and no error line, so
    # any other check that fires still fails the run.
    kind=$2 name=$3 bin=$4 seed=$5 expect=$6
    shift 6
    log=$build/logs/$kind-$name-$seed-$(basename "$(dirname "$bin")").log
    mkdir -p "$build/logs"
    cov_args=()
    if [[ $coverage == 1 ]]; then
      dat=$build/dat/$kind-$name-$seed-$(basename "$(dirname "$bin")").dat
      mkdir -p "$build/dat"
      cov_args=(+verilator+coverage+file+"$dat")
    fi
    rc=1
    if [[ -x $bin ]]; then
      timeout 1200 "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" "${cov_args[@]}" \
        "$@" >"$log" 2>&1
      rc=$?
    fi
    if [[ $rc -eq 0 ]] && grep -q "^PASS" "$log"; then
      status=PASS
    else
      status=FAIL
      # Only a passing run adds its points
      [[ $coverage == 1 ]] && rm -f "$dat"
    fi
    if [[ $expect == xfail=* ]]; then
      tag=${expect#xfail=}
      if [[ $status == PASS ]]; then
        status=XPASS
      elif [[ -n $tag && $rc -eq 0 ]] &&
           [[ $(grep -c "^SHORTFALL " "$log") -eq 1 ]] &&
           grep -q "^SHORTFALL $tag: " "$log" &&
           ! grep -qE '%Error|%Fatal|Assertion failed' "$log"; then
        status=XFAIL
      fi
    fi
    echo "$SECONDS s $status $kind $name seed=$seed $(basename "$(dirname "$bin")")" >>"$build/times.txt"
    echo "$status $kind $name seed=$seed $*"
    exit 0 ;;
esac

# ---------------------------------------------------------------------------
# Test lists
# ---------------------------------------------------------------------------

# Only the sub-commands may be started from inside a list run
if [[ -n ${TH_LIST_RUN:-} ]]; then
  echo "run_tests.sh: a list run started another list run" >&2
  exit 1
fi
export TH_LIST_RUN=1

mkdir -p "$build"
[[ $coverage == 1 ]] && rm -rf "$build/dat"
rm -f "$build/top_builds.txt.new"
runs=$build/run_list.txt
: >"$runs"

# A list line marks a known issue with xfail=<tag>, the tag of the one
# shortfall its test may report. A bare xfail names none, so it fails.
expect_of() {
  local first=${1%% *}
  case $first in
    xfail=*) echo "$first" ;;
    xfail) echo "xfail=" ;;
    *) echo pass ;;
  esac
}

rest_of() {
  local first=${1%% *}
  if [[ $first == xfail || $first == xfail=* ]]; then
    [[ $1 == *' '* ]] && echo "${1#* }"
  else
    echo "$1"
  fi
}

# unit_tests.txt: name folder top seeds [xfail=<tag>] [-Gparameter=value ...],
# with several seeds separated by commas
grep -v '^\s*\(#\|$\)' dv/tests/cases/unit_tests.txt |
  while read -r name dir top seeds rest; do
    [[ -n $filter && $name != *$filter* ]] && continue
    expect=$(expect_of "$rest")
    rest=$(rest_of "$rest")
    echo "$name $dir $top $rest" | sed 's/ *$//' >>"$build/unit_builds.txt.new"
    for seed in ${seeds//,/ }; do
      echo "unit $name $build/unit/$name/sim $seed $expect" >>"$runs"
    done
  done
sort -u "$build/unit_builds.txt.new" >"$build/unit_builds.txt" 2>/dev/null
rm -f "$build/unit_builds.txt.new"

if [[ -f dv/tests/cases/top_tests.txt && ( -z $filter || $filter == top* ) ]]; then
  grep -v '^\s*\(#\|$\)' dv/tests/cases/top_tests.txt |
    while read -r name seed variant rest; do
      [[ $filter == top:* && $name != *${filter#top:}* ]] && continue
      expect=$(expect_of "$rest")
      rest=$(rest_of "$rest")
      echo "$variant" >>"$build/top_builds.txt.new"
      for one_seed in ${seed//,/ }; do
        echo "top $name $build/top_$variant/sim $one_seed $expect +TEST=$name $rest" |
          sed 's/ *$//' >>"$runs"
      done
    done
fi

# ---------------------------------------------------------------------------
# Build and run
# ---------------------------------------------------------------------------

# The slice builds take longest, so they start first, and the unit tests
# build and run beside them on half of the jobs. One compile job of the
# slice testbench stays under 1 GB, so on eight cores the two slice builds
# and the unit builds beside them stay well under 20 GB. The random tests
# run longest and start first.
{ grep '^top .*+REQUESTS=' "$runs"; grep '^top ' "$runs" | grep -v '+REQUESTS='; } >"$build/top_runs.txt"
grep '^unit ' "$runs" >"$build/unit_runs.txt"
: >"$build/times.txt"

{ [[ -s $build/top_builds.txt.new ]] && sort -u "$build/top_builds.txt.new" | sed 's/^/--build-top /'; } |
  xargs -r -P 2 -L 1 "$0" >"$build/top_build_results.txt" &
top_builds=$!

{
  { [[ -s $build/unit_builds.txt ]] && sed 's/^/--build-unit /' "$build/unit_builds.txt"; } |
    xargs -r -P "$unit_jobs" -L 1 "$0" | tee "$build/unit_build_results.txt"
  sed 's/^/--run /' "$build/unit_runs.txt" | xargs -r -P "$unit_jobs" -L 1 "$0"
} >"$build/unit_results.txt"

wait "$top_builds"
sed 's/^/--run /' "$build/top_runs.txt" | xargs -r -P "$jobs" -L 1 "$0" >"$build/top_results.txt"

cat "$build/unit_build_results.txt" "$build/top_build_results.txt" >"$build/build_results.txt"
cat "$build/build_results.txt"
grep -hv '^BUILD-FAIL' "$build/unit_results.txt" "$build/top_results.txt" | sort | tee "$build/results.txt"

passed=$(grep -c "^PASS" "$build/results.txt")
failed=$(grep -c "^FAIL" "$build/results.txt")
xfailed=$(grep -c "^XFAIL" "$build/results.txt")
xpassed=$(grep -c "^XPASS" "$build/results.txt")
echo "known issues: $xfailed failing as listed, $xpassed listed but passing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && ! -s $build/build_results.txt ]]
