#!/usr/bin/env bash
# =============================================================================
# run.sh : line and branch coverage of the unit and top-level tests
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
build=${BUILD_DIR:-$root/build/coverage}
jobs=${JOBS:-2}
unit_filter=${COV_UNITS-}
top_filter=${COV_TOP-}
target=90
cd "$root"

# Same flags as dv/run_tests.sh, with line and branch points added
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-assign unique --x-initial unique -Irtl -j 2 --coverage-line)
reduced=(-GNUM_TRACKERS=32 -GINTERNAL_TRACKERS=4 -GWB_ENTRIES=16
         -GSF_SETS=512 -GSLC_SETS=256)

# -----------------------------------------------------------------------------
# Sub-commands used through xargs
# -----------------------------------------------------------------------------

# A build newer than every RTL and testbench file is kept
fresh() {
  [[ -x $1/sim && -z $(find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) \
                         -newer "$1/sim" -print -quit) ]]
}

case ${1:-} in
  --build-unit)
    out=$build/unit/$2
    fresh "$out" && exit 0
    rtl_list=rtl/th_home.f
    [[ -f dv/unit/$3/files.f ]] && rtl_list=dv/unit/$3/files.f
    mkdir -p "$out"
    verilator "${vflags[@]}" "${@:5}" -f "$rtl_list" dv/unit/"$3"/*.sv \
      --top-module "$4" -Mdir "$out" -o sim >"$out/build.log" 2>&1 ||
      echo "BUILD-FAIL unit $2 (see $out/build.log)"
    exit 0 ;;
  --build-top)
    out=$build/top_$2
    fresh "$out" && exit 0
    params=()
    [[ $2 == reduced ]] && params=("${reduced[@]}")
    mkdir -p "$out"
    verilator "${vflags[@]}" "${params[@]}" -MAKEFLAGS "OPT_FAST=${TOP_OPT:--O0}" \
      -f rtl/th_home.f -f dv/tb_top.f \
      --top-module tb_th_home -Mdir "$out" -o sim >"$out/build.log" 2>&1 ||
      echo "BUILD-FAIL top $2 (see $out/build.log)"
    exit 0 ;;
  --run)
    # Only a passing run adds its points
    kind=$2 name=$3 bin=$4 seed=$5 expect=$6
    shift 6
    dat=$build/dat/$kind-$name-$seed.dat
    log=$build/logs/$kind-$name-$seed.log
    if [[ -x $bin ]] && timeout 1800 "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" \
         +verilator+coverage+file+"$dat" "$@" >"$log" 2>&1 && grep -q "^PASS" "$log" &&
       [[ -s $dat ]]; then
      status=PASS
    else
      status=FAIL
      rm -f "$dat"
    fi
    [[ $expect == xfail ]] && status=X$status
    echo "$status $kind $name seed=$seed"
    exit 0 ;;
esac

# -----------------------------------------------------------------------------
# Test selection
# -----------------------------------------------------------------------------

runs=$build/run_list.txt
builds=$build/build_list.txt

# COV_UNITS and COV_TOP name the tests to run, all when empty, none for "none"
wanted() {
  local name=$1 part
  shift
  [[ $# -eq 0 ]] && return 0
  for part in "$@"; do [[ $name == "$part" ]] && return 0; done
  return 1
}

select_tests() {
  : >"$runs"
  : >"$builds"
  if [[ $unit_filter != none ]]; then
    grep -v '^\s*\(#\|$\)' dv/tests/cases/unit_tests.txt |
      while read -r name dir top seeds rest; do
        # shellcheck disable=SC2086
        wanted "$name" $unit_filter || continue
        expect=pass
        if [[ $rest == xfail* ]]; then expect=xfail; rest=${rest#xfail}; fi
        echo "--build-unit $name $dir $top $rest" | sed 's/ *$//' >>"$builds"
        for seed in ${seeds//,/ }; do
          echo "--run unit $name $build/unit/$name/sim $seed $expect" | sed 's/ *$//' >>"$runs"
        done
      done
  fi
  if [[ $top_filter != none ]]; then
    grep -v '^\s*\(#\|$\)' dv/tests/cases/top_tests.txt |
      while read -r name seed variant rest; do
        # shellcheck disable=SC2086
        wanted "$name" $top_filter || continue
        expect=pass
        if [[ $rest == xfail* ]]; then expect=xfail; rest=${rest#xfail}; fi
        echo "--build-top $variant" | sed 's/ *$//' >>"$builds"
        for one_seed in ${seed//,/ }; do
          echo "--run top $name $build/top_$variant/sim $one_seed $expect +TEST=$name $rest" |
            sed 's/ *$//' >>"$runs"
        done
      done
  fi
  sort -u -o "$builds" "$builds"
}

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

# --report merges and reports the data of the last run again
if [[ ${1:-} != --report ]]; then
  rm -rf "$build/dat" "$build/logs"
  mkdir -p "$build/dat" "$build/logs"
  select_tests
  xargs -P "$jobs" -L 1 "$0" <"$builds" | tee "$build/build_results.txt"
  xargs -P "$jobs" -L 1 "$0" <"$runs" | sort | tee "$build/results.txt"
fi

shopt -s nullglob
dats=("$build"/dat/*.dat)
if [[ ${#dats[@]} -eq 0 ]]; then
  echo "coverage: no passing run, nothing to merge"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${dats[@]}"
for type in line branch; do
  verilator_coverage --filter-type "$type" --write-info "$build/$type.info" "$build/merged.dat"
done
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  >"$build/annotate.log" 2>&1

# -----------------------------------------------------------------------------
# Report per unit
# -----------------------------------------------------------------------------

# Excluded lines are named by file and line, each file with its reason
perl "$here/exclude.pl" "$here/exclusions.txt" >"$build/excluded.txt"

report() {
  awk -v target="$target" -v excluded="$build/excluded.txt" '
    BEGIN { while ((getline line < excluded) > 0) { split(line, f, "\t"); skip[f[1] ":" f[2]] = 1 } }
    FNR == 1 { type = (FILENAME ~ /branch\.info$/) ? "branch" : "line" }
    /^SF:/ { file = substr($0, 4); sub(".*/rtl/", "rtl/", file); next }
    # A line point is a DA record of line.info. A branch point is a BRDA
    # record of branch.info, which has one per instance, so a branch counts
    # once per source line and kind, and is hit when any instance took it.
    (type == "line" && /^DA:/) || (type == "branch" && /^BRDA:/) {
      if (file !~ /^rtl\//) next
      split(substr($0, index($0, ":") + 1), f, ",")
      count = f[length(f)]
      key = file ":" f[1]
      if (key in skip) { dropped[type]++; next }
      base = file; sub(/^rtl\//, "", base); sub(/\.sv$/, "", base)
      unit = base
      if (base ~ /^th_ingress/) unit = "th_ingress"
      else if (base ~ /^th_trk_/ || base == "th_tracker") unit = "th_tracker"
      else if (base ~ /^th_slc/) unit = "th_slc"
      else if (base ~ /^th_atomic/) unit = "th_atomic"
      else if (base ~ /^th_secded_|^th_fifo$|^th_ram_|_arb$|^th_link_/) unit = "library"
      else if (base ~ /^th_home|_route$|^th_rsp_tx$/) unit = "th_home"
      units[unit] = 1
      point = type SUBSEP key SUBSEP f[3]
      owner[point] = unit
      if (!(point in taken)) taken[point] = 0
      if (count > 0) taken[point] = 1
      next
    }
    function pct(u, t) { return total[u, t] ? 100 * hit[u, t] / total[u, t] : 0 }
    END {
      for (point in taken) {
        split(point, part, SUBSEP)
        total[owner[point], part[1]]++
        hit[owner[point], part[1]] += taken[point]
      }
      for (u in units) {
        verdict = (pct(u, "line") >= target && pct(u, "branch") >= target) ? "met" : "missed"
        if (verdict == "missed") missed++
        printf "%-12s %8d / %-7d %7.1f%% %8d / %-7d %7.1f%%  %s\n", u,
          hit[u, "line"], total[u, "line"], pct(u, "line"),
          hit[u, "branch"], total[u, "branch"], pct(u, "branch"), verdict
      }
      printf "excluded points: %d line, %d branch (see %s)\n", dropped["line"], dropped["branch"], excluded >notes
      exit missed > 0
    }' notes="$build/report_notes.txt" "$build/line.info" "$build/branch.info"
}

report >"$build/report_rows.txt"
met=$?
{
  printf "%-12s %18s %8s %18s %8s  %s\n" Unit Lines % Branches % "Target 90%"
  sort "$build/report_rows.txt"
  cat "$build/report_notes.txt"
} | tee "$build/report.txt"
failed=$(grep -c "^FAIL" "$build/results.txt")
echo "runs: $(grep -c "^PASS" "$build/results.txt") passed, $failed failed," \
  "$(grep -c "^XFAIL" "$build/results.txt") listed as failing (their points are not counted)"
[[ $met -eq 0 && $failed -eq 0 && ! -s $build/build_results.txt ]]
