#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to an RTL copy and run its test
# =============================================================================
set -uo pipefail

usage() {
  echo "usage: run.sh [--ci] [--record] [ID ...]" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
table=${MUTANT_TABLE:-$here/mutants.tsv}
build=${BUILD_DIR:-$root/build/mutants}
jobs=${JOBS:-4}

# ---------------------------------------------------------------------------
# Sub-commands used through xargs
# ---------------------------------------------------------------------------

# Builds go through run_tests.sh itself, started from a tree whose rtl/ is the
# copy and whose dv/ is the copied testbench, so flags and file lists match.
build_tree() {
  local tree=$1 test=$2 line
  rm -rf "$tree/out"
  if line=$(unit_line "$test"); then
    read -r name dir top _ rest <<<"$line"
    rest=${rest#xfail}
    # shellcheck disable=SC2086
    BUILD_DIR=$tree/out "$tree/dv/run_tests.sh" --build-unit "$name" "$dir" "$top" $rest
    [[ -x $tree/out/unit/$name/sim ]]
  else
    line=$(top_line "$test")
    read -r _ _ variant _ <<<"$line"
    BUILD_DIR=$tree/out "$tree/dv/run_tests.sh" --build-top "$variant"
    [[ -x $tree/out/top_$variant/sim ]]
  fi
}

# Prints pass, fail or timeout. A test passes when the simulator exits 0 and
# prints a line starting with PASS on every listed seed, as in run_tests.sh.
run_tree() {
  local tree=$1 test=$2 limit=$3 line bin seeds seed rc result=pass
  local args=()
  if line=$(unit_line "$test"); then
    read -r name _ _ seeds _ <<<"$line"
    bin=$tree/out/unit/$name/sim
  else
    line=$(top_line "$test")
    read -r name seeds variant rest <<<"$line"
    rest=${rest#xfail}
    # shellcheck disable=SC2206
    args=(+TEST="$name" $rest)
    bin=$tree/out/top_$variant/sim
  fi
  for seed in ${seeds//,/ }; do
    timeout "$limit" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" "${args[@]}" \
      >"$tree/sim-$seed.log" 2>&1
    rc=$?
    if [[ $rc -eq 124 || $rc -eq 137 ]]; then
      result=timeout
    elif [[ $rc -ne 0 ]] || ! grep -q "^PASS" "$tree/sim-$seed.log"; then
      echo fail
      return
    fi
  done
  echo "$result"
}

# A test is named by its first column, or by its top module for the first
# line that has it. A testbench not yet in the list runs on seed 1.
unit_line() {
  local bench
  awk -v test="$1" '!/^[[:space:]]*(#|$)/ && ($1 == test || $3 == test) { print; found = 1; exit }
                    END { exit !found }' "$build/snapshot/dv/tests/cases/unit_tests.txt" 2>/dev/null &&
    return 0
  bench=$(compgen -G "$build/snapshot/dv/unit/*/$1.sv" | head -n 1)
  [[ -n $bench ]] || return 1
  echo "$1 $(basename "$(dirname "$bench")") $1 1"
}

# The first line of a top-level test that is listed more than once is used
top_line() {
  awk -v test="$1" '!/^[[:space:]]*(#|$)/ && $1 == test { print; found = 1; exit }
                    END { exit !found }' "$build/snapshot/dv/tests/cases/top_tests.txt" 2>/dev/null
}

new_tree() {
  local tree=$1
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r "$build/snapshot/rtl" "$tree/rtl"
  ln -s "$build/snapshot/dv" "$tree/dv"
}

# Exact match on the recorded line, else on one unique line of the file
apply() {
  local file=$1 line=$2 old=$3 new=$4 at
  at=$(OLD=$old awk -v want="$line" '$0 == ENVIRON["OLD"] { n++; where = FNR; if (FNR == want) exact = 1 }
         END { if (exact) print want; else if (n == 1) print where }' "$file")
  [[ -n $at ]] || return 1
  OLD=$old NEW=$new awk -v at="$at" 'FNR == at { print ENVIRON["NEW"]; next } { print }' \
    "$file" >"$file.new" && mv "$file.new" "$file"
  echo "$at"
}

case ${1:-} in
  --baseline)
    test=$2
    tree=$build/base/$test
    new_tree "$tree"
    if ! build_tree "$tree" "$test" >"$tree/build.out" 2>&1; then
      printf '%s\tno-build\t0\n' "$test"
      exit 0
    fi
    start=$(date +%s)
    result=$(run_tree "$tree" "$test" 1200)
    rm -rf "$tree/out"
    printf '%s\t%s\t%s\n' "$test" "$result" $(($(date +%s) - start))
    exit 0 ;;
  # Top-level tests of one variant share one unmutated build
  --baseline-top)
    variant=$2
    shift 2
    tree=$build/base/top_$variant
    new_tree "$tree"
    if ! BUILD_DIR=$tree/out "$tree/dv/run_tests.sh" --build-top "$variant" >"$tree/build.out" 2>&1 ||
       [[ ! -x $tree/out/top_$variant/sim ]]; then
      printf '%s\tno-build\t0\n' "$@"
      exit 0
    fi
    for test in "$@"; do
      start=$(date +%s)
      result=$(run_tree "$tree" "$test" 1200)
      printf '%s\t%s\t%s\n' "$test" "$result" $(($(date +%s) - start))
    done
    rm -rf "$tree/out"
    exit 0 ;;
  --mutant)
    id=$2
    IFS=$'\t' read -r _ unit file line old new class test _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
    tree=$build/$id
    new_tree "$tree"
    if ! at=$(apply "$tree/$file" "$line" "$old" "$new"); then
      printf '%s\tline-gone\t%s:%s\n' "$id" "$file" "$line"
      exit 0
    fi
    where="$file:$at"
    if ! build_tree "$tree" "$test" >"$tree/build.out" 2>&1; then
      rm -rf "$tree/out"
      printf '%s\tno-build\t%s\n' "$id" "$where"
      exit 0
    fi
    limit=$(awk -F'\t' -v test="$test" '$1 == test { print $3 }' "$build/baseline.tsv")
    limit=$(( limit * 10 > 60 ? limit * 10 : 60 ))
    case $(run_tree "$tree" "$test" "$limit") in
      pass)    result=survived ;;
      fail)    result=killed ;;
      timeout) result=timeout ;;
    esac
    # The logs stay; the build is large and no longer needed
    rm -rf "$tree/out"
    printf '%s\t%s\t%s\n' "$id" "$result" "$where"
    exit 0 ;;
esac

# ---------------------------------------------------------------------------
# Selection
# ---------------------------------------------------------------------------

record=0
ci=0
ids=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --ci) ci=1 ;;
    --record) record=1 ;;
    -*) usage ;;
    *) ids+=("$1") ;;
  esac
  shift
done
if [[ $ci -eq 1 ]]; then
  mapfile -t -O "${#ids[@]}" ids < <(grep -v '^\s*\(#\|$\)' "$here/ci_set.txt")
  if [[ ${#ids[@]} -eq 0 ]]; then
    echo "0 passed, 0 failed"
    exit 0
  fi
fi

rows=$build/rows.tsv
mkdir -p "$build"
awk -F'\t' '!/^#/ && $1 != "id"' "$table" >"$build/table.tsv"
if [[ ${#ids[@]} -gt 0 ]]; then
  # Rows run in the order given
  printf '%s\n' "${ids[@]}" | awk -F'\t' 'NR == FNR { row[$1] = $0; next } $1 in row { print row[$1] }' \
    "$build/table.tsv" - >"$rows"
  missing=$(printf '%s\n' "${ids[@]}" | awk 'NR == FNR { have[$1] = 1; next } !($1 in have)' \
    "$rows" -)
  if [[ -n $missing ]]; then
    echo "run.sh: no such mutant: $missing" >&2
    exit 1
  fi
else
  cp "$build/table.tsv" "$rows"
fi

# Dropped rows never run. Waived and equivalent rows run only when named.
skip='^dropped'
[[ $ci -eq 1 || ${#ids[@]} -eq 0 ]] && skip='^(dropped|waived|equivalent)'
awk -F'\t' -v skip="$skip" '$9 ~ skip { printf "%-11s %-5s %s\n", "skipped", $1, $9 }' "$rows"
awk -F'\t' -v skip="$skip" '$9 !~ skip' "$rows" >"$rows.live"
mv "$rows.live" "$rows"

# ---------------------------------------------------------------------------
# Unmutated tests first
# ---------------------------------------------------------------------------

export BUILD_DIR=$build MUTANT_TABLE=$table

# KEEP_BASELINE=1 reuses the snapshot and unmutated results of the last run
# in this build folder, for rows whose tests it covered.
if [[ ${KEEP_BASELINE:-0} -eq 1 && -s $build/baseline.tsv && -d $build/snapshot ]]; then
  echo "run.sh: reusing the unmutated results in $build"
else
  # RTL and testbenches are copied once, so every tree sees the same ones
  rm -rf "$build/snapshot" "$build/base"
  mkdir -p "$build/snapshot"
  cp -r "$root/rtl" "$root/dv" "$build/snapshot/"

  cut -f8 "$rows" | sort -u >"$build/tests.txt"
  : >"$build/baseline.tsv"
  : >"$build/top_tests.txt"
  while read -r test; do
    if unit_line "$test" >/dev/null; then
      echo "--baseline $test"
    elif line=$(top_line "$test"); then
      read -r _ _ variant _ <<<"$line"
      printf '%s %s\n' "$variant" "$test" >>"$build/top_tests.txt"
    else
      printf '%s\tnot-listed\t0\n' "$test" >>"$build/baseline.tsv"
    fi
  done <"$build/tests.txt" >"$build/baseline_jobs.txt"
  awk '{ tests[$1] = tests[$1] " " $2 } END { for (v in tests) print "--baseline-top " v tests[v] }' \
    "$build/top_tests.txt" >>"$build/baseline_jobs.txt"
  # Top-level builds are the long ones, so they start first
  LC_ALL=C sort -r "$build/baseline_jobs.txt" | xargs -P "$jobs" -L 1 "$0" >>"$build/baseline.tsv"

fi

while IFS=$'\t' read -r test result seconds; do
  echo "baseline $test: $result (${seconds}s)"
done <"$build/baseline.tsv"

# ---------------------------------------------------------------------------
# Mutants
# ---------------------------------------------------------------------------

# A mutant whose test does not pass unmutated proves nothing and is not run
awk -F'\t' 'NR == FNR { if ($2 == "pass") ok[$1] = 1; next } ($8 in ok) { print $1 }' \
  "$build/baseline.tsv" "$rows" |
  xargs -P "$jobs" -I{} "$0" --mutant {} >"$build/results.tsv"
awk -F'\t' 'NR == FNR { if ($2 != "pass") bad[$1] = $2; next }
            ($8 in bad) { print $1 "\tno-baseline\tbaseline " bad[$8] }' \
  "$build/baseline.tsv" "$rows" >>"$build/results.tsv"
sort -o "$build/results.tsv" "$build/results.tsv"

# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------

ci_ids=$(grep -v '^\s*\(#\|$\)' "$here/ci_set.txt" 2>/dev/null | tr '\n' ' ')
failed_ci=0
while IFS=$'\t' read -r id result where; do
  test=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$rows")
  ci=
  if [[ " $ci_ids " == *" $id "* ]]; then
    ci=" [ci]"
    [[ $result != killed ]] && failed_ci=$((failed_ci + 1))
  fi
  printf '%-11s %-5s %-34s %s%s\n' "$result" "$id" "$where" "$test" "$ci"
done <"$build/results.tsv"

if [[ $record -eq 1 ]]; then
  awk -F'\t' -v OFS='\t' '
    NR == FNR {
      if ($2 == "killed" || $2 == "survived") status[$1] = $2
      if ($2 == "no-build") status[$1] = "dropped: no build"
      if ($2 == "line-gone") status[$1] = "dropped: line gone"
      next
    }
    # A status that already carries a note keeps it
    !/^#/ && ($1 in status) && $9 !~ /^(waived|equivalent)/ && index($9, status[$1] ":") != 1 {
      $9 = status[$1]
    }
    { print }' "$build/results.tsv" "$table" >"$build/table.new" &&
    cat "$build/table.new" >"$table"
fi

count() { awk -F'\t' -v want="$1" '$2 == want { n++ } END { print n + 0 }' "$build/results.tsv"; }
baseline_bad=$(awk -F'\t' '$2 != "pass" { n++ } END { print n + 0 }' "$build/baseline.tsv")
echo "no build $(count no-build), line gone $(count line-gone), timeout $(count timeout)," \
  "not run $(count no-baseline), failing baselines $baseline_bad"
echo "$(count killed) passed, $(count survived) failed"
[[ $failed_ci -eq 0 && $baseline_bad -eq 0 ]]
