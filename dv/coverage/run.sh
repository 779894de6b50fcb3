#!/usr/bin/env bash
# =============================================================================
# run.sh : line and branch coverage of the unit and top-level tests
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/coverage
build=${BUILD_DIR:-$root/build/test}
target=90
cd "$root"

# -----------------------------------------------------------------------------
# Tests with coverage points
# -----------------------------------------------------------------------------

# --report merges and reports the data of the last coverage run again
tests_ok=0
if [[ ${1:-} != --report ]]; then
  BUILD_DIR=$build COVERAGE=1 dv/run_tests.sh
  tests_ok=$?
fi

shopt -s nullglob
dats=("$build"/dat/*.dat)
if [[ ${#dats[@]} -eq 0 ]]; then
  echo "coverage: no passing run, nothing to merge"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${dats[@]}" || exit 1
for type in line branch; do
  verilator_coverage --filter-type "$type" --write-info "$build/$type.info" "$build/merged.dat" ||
    exit 1
done
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  >"$build/annotate.log" 2>&1

# -----------------------------------------------------------------------------
# Report per unit
# -----------------------------------------------------------------------------

# Excluded lines are named by file and line, each file with its reason
perl "$here/exclude.pl" "$here/exclusions.txt" >"$build/excluded.txt" || exit 1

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
    }' notes="$build/report_notes.txt" "$build/line.info" "$build/branch.info"
}

report >"$build/report_rows.txt"
[[ -s $build/report_rows.txt ]] || { echo "coverage: no RTL point in the data"; exit 1; }

# A unit below target passes only when known_misses.txt lists it with its
# reason. A listed unit that meets the target is reported, like a listed test
# that passes.
verdicts=$(awk '
  NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) { listed[$1] = 1; if (NF < 2) bad = 1 } next }
  { unit = $1; seen[unit] = 1
    if ($NF == "missed" && !(unit in listed)) print "FAIL unlisted miss: " unit
    if ($NF == "met" && (unit in listed)) print "note: listed but met: " unit }
  END { for (u in listed) if (!(u in seen)) print "FAIL listed unit not found: " u
        if (bad) print "FAIL known_misses.txt: entry without a reason" }' \
  "$here/known_misses.txt" "$build/report_rows.txt")
{
  printf "%-12s %18s %8s %18s %8s  %s\n" Unit Lines % Branches % "Target 90%"
  sort "$build/report_rows.txt"
  cat "$build/report_notes.txt"
  [[ -n $verdicts ]] && echo "$verdicts"
} | tee "$build/report.txt"
! grep -q '^FAIL' <<<"$verdicts" && [[ $tests_ok -eq 0 ]]
