#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to an RTL copy and run its test
# =============================================================================
set -uo pipefail

usage() {
  echo "usage: run.sh [--check | --repoint | --rows] [ID ...]" >&2
  echo "       run.sh --score TEST_BUILD_DIR" >&2
  exit 2
}

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
table=${MUTANT_TABLE:-$here/mutants.tsv}
build=${BUILD_DIR:-$root/build/mutants}
jobs=${JOBS:-3}
max_waived=2

# A mutant's slice build runs one test, so it is compiled at -O0, which takes
# about half the compile time of -O1 for a test that runs a few times slower.
export TOP_OPT=${TOP_OPT:--O0}

# Slice builds need about 10 GB, unit builds about 2 GB and the proofs of
# the equivalent rows under 0.3 GB. memjob queues a job until its share of
# the machine is free. Where it is not installed the job runs at once;
# type -P looks on PATH only, as command -v would find this function itself.
memjob() {
  if type -P memjob >/dev/null && [[ -z ${NO_MEMJOB:-} ]]; then
    command memjob "$@"
  else
    shift
    "$@"
  fi
}

# ---------------------------------------------------------------------------
# Finding a row's line
# ---------------------------------------------------------------------------

# Prints the line number of the row's old text in one file. Whitespace is not
# compared. With an anchor, the first match after the one line holding the
# anchor is taken. Without one, the text must occur once in the file, so a
# row whose text is repeated needs an anchor.
find_in() {
  local file=$1 old=$2 anchor=$3
  [[ -f $file ]] || return 1
  OLD=$old ANCHOR=$anchor awk '
    function norm(s) { gsub(/[ \t]+/, " ", s); sub(/^ /, "", s); sub(/ $/, "", s); return s }
    BEGIN { old = norm(ENVIRON["OLD"]); anchor = norm(ENVIRON["ANCHOR"]) }
    { text = norm($0) }
    anchor != "" && text == anchor { anchors++; after = FNR; next }
    text == old {
      n++; where = FNR
      if (after && !first) first = FNR
    }
    END {
      if (anchor != "") { if (anchors == 1 && first) print first; exit }
      if (n == 1) print where
    }' "$file" | grep .
}

# Prints "file line" for a row under an RTL tree. A line that left its file
# is looked for in every other RTL file and taken only where one file has it.
locate() {
  local tree=$1 file=$2 old=$3 anchor=$4 at other found=
  if at=$(find_in "$tree/$file" "$old" "$anchor"); then
    echo "$file $at"
    return 0
  fi
  for other in "$tree"/rtl/*.sv; do
    [[ $other == "$tree/$file" ]] && continue
    if at=$(find_in "$other" "$old" "$anchor"); then
      [[ -n $found ]] && return 1
      found="rtl/$(basename "$other") $at"
    fi
  done
  [[ -n $found ]] && echo "$found"
}

row_of() {
  awk -F'\t' -v id="$1" '!/^#/ && $1 == id' "$table"
}

# ---------------------------------------------------------------------------
# Builds and runs
# ---------------------------------------------------------------------------

# The xfail=<tag> mark of a list line, when present, is not an argument
without_xfail() {
  local first=${1%% *}
  if [[ $first == xfail || $first == xfail=* ]]; then
    [[ $1 == *' '* ]] && echo "${1#* }"
  else
    echo "$1"
  fi
}

# Builds go through run_tests.sh itself, started from a tree whose rtl/ is the
# copy and whose dv/ is the copied testbench, so flags and file lists match.
build_tree() {
  local tree=$1 test=$2 line
  rm -rf "$tree/out"
  if line=$(unit_line "$test"); then
    read -r name dir top _ rest <<<"$line"
    rest=$(without_xfail "$rest")
    # shellcheck disable=SC2086
    BUILD_DIR=$tree/out memjob 2 "$tree/dv/run_tests.sh" --build-unit "$name" "$dir" "$top" $rest
    [[ -x $tree/out/unit/$name/sim ]]
  else
    line=$(top_line "$test")
    read -r _ _ variant _ <<<"$line"
    BUILD_DIR=$tree/out memjob 10 "$tree/dv/run_tests.sh" --build-top "$variant"
    [[ -x $tree/out/top_$variant/sim ]]
  fi
}

# Prints pass, fail or timeout. A test passes when the simulator exits 0 and
# prints a line starting with PASS on every listed seed, as in run_tests.sh.
# A wall-clock time-out is no kill, but the testbench's cycle watchdog is.
run_tree() {
  local tree=$1 test=$2 limit=$3 line bin seeds seed rc result=pass
  local args=()
  if line=$(unit_line "$test"); then
    read -r name _ _ seeds _ <<<"$line"
    bin=$tree/out/unit/$name/sim
  else
    line=$(top_line "$test")
    read -r name seeds variant rest <<<"$line"
    rest=$(without_xfail "$rest")
    # shellcheck disable=SC2206
    args=(+TEST="$name" $rest)
    bin=$tree/out/top_$variant/sim
  fi
  [[ ${COVERAGE:-0} == 1 ]] && args+=(+verilator+coverage+file+"$tree/coverage.dat")
  for seed in ${seeds//,/ }; do
    timeout "$limit" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" "${args[@]}" \
      >"$tree/sim-$seed.log" 2>&1
    rc=$?
    if [[ $rc -eq 124 || $rc -eq 137 ]]; then
      result=timeout
    elif [[ $rc -ne 0 ]] || ! grep -q "^PASS" "$tree/sim-$seed.log"; then
      echo "fail $seed"
      return
    fi
  done
  echo "$result"
}

# First failing check of a log, or its last line when none is marked, shortened
first_error() {
  { grep -m 1 -E 'ERROR|Error|[Aa]ssert|FAIL|fatal|watchdog|not found' "$1" ||
    grep . "$1" | tail -n 1; } 2>/dev/null | tr -s ' \t' ' ' | cut -c 1-160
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

apply() {
  local file=$1 at=$2 new=$3
  NEW=$new awk -v at="$at" 'FNR == at { print ENVIRON["NEW"]; next } { print }' \
    "$file" >"$file.new" && mv "$file.new" "$file"
}

# ---------------------------------------------------------------------------
# Sub-commands used through xargs
# ---------------------------------------------------------------------------

case ${1:-} in
  --locate)
    IFS=$'\t' read -r _ _ file _ old _ _ _ _ anchor < <(row_of "$2")
    locate "${3:-$root}" "$file" "$old" "${anchor:-}"
    exit ;;
  --baseline)
    test=$2
    tree=$build/base/$test
    new_tree "$tree"
    if ! build_tree "$tree" "$test" >"$tree/build.out" 2>&1; then
      printf '%s\tno-build\t0\n' "$test"
      exit 0
    fi
    start=$(date +%s)
    read -r result _ < <(run_tree "$tree" "$test" 1200)
    rm -rf "$tree/out"
    printf '%s\t%s\t%s\n' "$test" "$result" $(($(date +%s) - start))
    exit 0 ;;
  # Top-level tests of one variant share one unmutated build
  --baseline-top)
    variant=$2
    shift 2
    tree=$build/base/top_$variant
    new_tree "$tree"
    if ! BUILD_DIR=$tree/out memjob 10 "$tree/dv/run_tests.sh" --build-top "$variant" \
           >"$tree/build.out" 2>&1 || [[ ! -x $tree/out/top_$variant/sim ]]; then
      printf '%s\tno-build\t0\n' "$@"
      exit 0
    fi
    for test in "$@"; do
      start=$(date +%s)
      read -r result _ < <(run_tree "$tree" "$test" 1200)
      printf '%s\t%s\t%s\n' "$test" "$result" $(($(date +%s) - start))
    done
    rm -rf "$tree/out"
    exit 0 ;;
  --prove)
    id=$2
    start=$(date +%s)
    if memjob 1 "$build/snapshot/dv/mutants/prove.sh" "$id" >"$build/prove-$id.out" 2>&1; then
      result=proved
    else
      result=unproved
    fi
    printf '%s\t%s\t-\t%ss, %s\n' "$id" "$result" $(($(date +%s) - start)) \
      "$(grep -m 1 "$id" "$build/prove-$id.out" | tr -s ' ')"
    exit 0 ;;
  # A waived row is only found, so that a row whose line went is seen
  --waived)
    id=$2
    IFS=$'\t' read -r _ _ file line old _ _ _ _ anchor < <(row_of "$id")
    if read -r file at < <(locate "$build/snapshot" "$file" "$old" "${anchor:-}"); then
      printf '%s\twaived\t%s:%s\tnot run\n' "$id" "$file" "$at"
    else
      printf '%s\tline-gone\t%s:%s\t-\n' "$id" "$file" "$line"
    fi
    exit 0 ;;
  --mutant)
    id=$2
    IFS=$'\t' read -r _ _ file line old new _ test _ anchor < <(row_of "$id")
    tree=$build/$id
    new_tree "$tree"
    if ! read -r file at < <(locate "$tree" "$file" "$old" "${anchor:-}"); then
      printf '%s\tline-gone\t%s:%s\t-\n' "$id" "$file" "$line"
      exit 0
    fi
    apply "$tree/$file" "$at" "$new"
    where="$file:$at"

    # With AFTER_BUILDS a slice row waits, at most 45 minutes, until the test
    # list running in that folder has built its variant with the same flags.
    # All but a few of the row's C++ files are then found in the compiler
    # cache. No list has started there when its times.txt is missing.
    if [[ -n ${AFTER_BUILDS:-} && -f $AFTER_BUILDS/times.txt ]] && listed=$(top_line "$test"); then
      read -r _ _ variant _ <<<"$listed"
      for ((waited = 0; waited < 2700; waited += 10)); do
        grep -q "^[0-9]* s build top $variant\$" "$AFTER_BUILDS/times.txt" 2>/dev/null && break
        sleep 10
      done
    fi

    start=$(date +%s)
    if ! build_tree "$tree" "$test" >"$tree/build.out" 2>&1; then
      rm -rf "$tree/out"
      printf '%s\tno-build\t%s\t%s\n' "$id" "$where" "$(first_error "$tree/build.out")"
      exit 0
    fi
    built=$(($(date +%s) - start))
    # Without an unmutated time the run gets the list limit of run_tests.sh
    limit=$(awk -F'\t' -v test="$test" '$1 == test { print $3 }' "$build/baseline.tsv")
    if [[ -n $limit ]]; then
      limit=$((limit * 10 > 60 ? limit * 10 : 60))
    else
      limit=1200
    fi
    read -r outcome seed < <(run_tree "$tree" "$test" "$limit")
    case $outcome in
      pass)    result=survived detail="passes" ;;
      fail)    result=killed detail="seed $seed: $(first_error "$tree/sim-$seed.log")" ;;
      timeout) result=timeout detail="over ${limit}s" ;;
    esac
    # The logs stay; the build is large and no longer needed
    rm -rf "$tree/out"
    printf '%s\t%s\t%s\t%s\n' "$id" "$result" "$where" \
      "build ${built}s, run $(($(date +%s) - start - built))s, $detail"
    exit 0 ;;
esac

# ---------------------------------------------------------------------------
# Selection
# ---------------------------------------------------------------------------

mode=run
ids=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --ci) ;;
    --check) mode=check ;;
    --repoint) mode=repoint ;;
    --rows) mode=rows ;;
    --score)
      mode=score
      unmutated_dir=${2:-}
      [[ -n $unmutated_dir ]] || usage
      shift ;;
    -*) usage ;;
    *) ids+=("$1") ;;
  esac
  shift
done

mkdir -p "$build"
rows=$build/rows.tsv

# A scored run takes the rows, snapshot and results of the last --rows run
if [[ $mode == score ]]; then
  [[ ${#ids[@]} -eq 0 ]] || usage
  if [[ ! -f $build/rows.done || ! -s $rows || ! -d $build/snapshot ]]; then
    echo "run.sh: no finished --rows run in $build" >&2
    exit 1
  fi
  cat "$build/dropped.txt"
else
  awk -F'\t' '!/^#/ && $1 != "id"' "$table" >"$build/table.tsv"
  if [[ ${#ids[@]} -gt 0 ]]; then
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

  # Dropped rows are kept in the table for the record and never run
  awk -F'\t' '$9 ~ /^dropped/ { printf "%-11s %-5s %s\n", "dropped", $1, $9 }' "$rows" |
    tee "$build/dropped.txt"
  awk -F'\t' '$9 !~ /^dropped/' "$rows" >"$rows.live"
  mv "$rows.live" "$rows"
fi

# ---------------------------------------------------------------------------
# Check and re-point against the working RTL
# ---------------------------------------------------------------------------

if [[ $mode == check || $mode == repoint ]]; then
  lost=0
  : >"$build/moves.tsv"
  while IFS=$'\t' read -r id _ file line old _ _ _ _ anchor; do
    if ! read -r now at < <(locate "$root" "$file" "$old" "${anchor:-}"); then
      printf '%-7s %-5s %s:%s\n' gone "$id" "$file" "$line"
      lost=$((lost + 1))
    elif [[ $now != "$file" || $at != "$line" ]]; then
      printf '%-7s %-5s %s:%s -> %s:%s\n' moved "$id" "$file" "$line" "$now" "$at"
      printf '%s\t%s\t%s\n' "$id" "$now" "$at" >>"$build/moves.tsv"
    else
      printf '%-7s %-5s %s:%s\n' ok "$id" "$file" "$line"
    fi
  done <"$rows"
  if [[ $mode == repoint && -s $build/moves.tsv ]]; then
    awk -F'\t' -v OFS='\t' 'NR == FNR { file[$1] = $2; line[$1] = $3; next }
                            !/^#/ && ($1 in file) { $3 = file[$1]; $4 = line[$1] } { print }' \
      "$build/moves.tsv" "$table" >"$build/table.new" && cat "$build/table.new" >"$table"
    echo "run.sh: $(wc -l <"$build/moves.tsv") rows re-pointed in $table"
  fi
  echo "$lost rows not found"
  [[ $lost -eq 0 ]]
  exit
fi

# ---------------------------------------------------------------------------
# Unmutated tests first
# ---------------------------------------------------------------------------

export BUILD_DIR=$build
start_all=$(date +%s)

# Equivalent rows are scored by their proofs and waived rows are not run
awk -F'\t' '$9 ~ /^equivalent/ { print $1 }' "$rows" >"$build/prove_ids.txt"
awk -F'\t' '$9 ~ /^waived/ { print $1 }' "$rows" >"$build/waived_ids.txt"
awk -F'\t' '$9 !~ /^(equivalent|waived)/' "$rows" >"$rows.run"

# RTL and testbenches are copied once, so every tree sees the same ones
new_snapshot() {
  rm -rf "$build/snapshot" "$build/base"
  mkdir -p "$build/snapshot"
  cp -r "$root/rtl" "$root/dv" "$build/snapshot/"
  cp "$table" "$build/snapshot/table.tsv"
  cut -f8 "$rows.run" | sort -u >"$build/tests.txt"
}

# Prints test, result and seconds for every test of the table, as run by a
# run_tests.sh list whose times.txt is given. A test passes when every one of
# its listed seeds passed on its own build. Another list line with the same
# name, seed and build must pass too, as the two cannot be told apart there.
unmutated_from() {
  local times=$1 test line name seeds variant kind
  while read -r test; do
    if line=$(unit_line "$test"); then
      read -r name _ _ seeds _ <<<"$line"
      kind=unit variant=$name
    elif line=$(top_line "$test"); then
      read -r name seeds variant _ <<<"$line"
      kind=top variant=top_$variant
    else
      printf '%s\tnot-listed\t0\n' "$test"
      continue
    fi
    awk -v test="$test" -v kind="$kind" -v name="$name" -v variant="$variant" -v seeds="$seeds" '
      $2 == "s" && $4 == kind && $5 == name && $7 == variant {
        if (status[$6] == "" || status[$6] == "PASS") status[$6] = $3
        took[$6] = $1
      }
      END {
        result = "pass"
        count = split(seeds, list, ",")
        for (i = 1; i <= count; i++) {
          seed = "seed=" list[i]
          seconds += took[seed]
          if (!(seed in status)) result = "not-run"
          else if (status[seed] != "PASS" && result == "pass") result = tolower(status[seed])
        }
        printf "%s\t%s\t%d\n", test, result, seconds
      }' "$times"
  done <"$build/tests.txt"
}

[[ $mode == score ]] || rm -f "$build/rows.done"
if [[ $mode == score ]]; then
  # The unmutated runs come from a test list run on the snapshot's sources
  if ! diff -rq "$root/rtl" "$build/snapshot/rtl" >/dev/null ||
     ! diff -rq "$root/dv" "$build/snapshot/dv" >/dev/null; then
    echo "run.sh: rtl/ or dv/ changed after the --rows run in $build" >&2
    exit 1
  fi
  if [[ ! -s $unmutated_dir/times.txt ]]; then
    echo "run.sh: no test list results in $unmutated_dir" >&2
    exit 1
  fi
  unmutated_from "$unmutated_dir/times.txt" >"$build/baseline.tsv"
  read -r start_all end_rows <"$build/rows.timing"
elif [[ $mode == rows ]]; then
  new_snapshot
  : >"$build/baseline.tsv"
# KEEP_BASELINE=1 reuses the snapshot and unmutated results of the last run
# in this build folder, for rows whose tests it covered.
elif [[ ${KEEP_BASELINE:-0} -eq 1 && -s $build/baseline.tsv && -d $build/snapshot ]]; then
  echo "run.sh: reusing the unmutated results in $build"
else
  new_snapshot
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
  # Top-level builds are the long ones, so they start first. xargs runs its
  # command once even on empty input unless -r is given, and run.sh with no
  # arguments runs the whole table.
  LC_ALL=C sort -r "$build/baseline_jobs.txt" | xargs -r -P "$jobs" -L 1 "$0" >>"$build/baseline.tsv"
fi

# Jobs read the copied table, so the table can be edited during a run
export MUTANT_TABLE=$build/snapshot/table.tsv

while IFS=$'\t' read -r test result seconds; do
  echo "baseline $test: $result (${seconds}s)"
done <"$build/baseline.tsv"

# ---------------------------------------------------------------------------
# Mutants and proofs
# ---------------------------------------------------------------------------

# A mutant whose test does not pass unmutated proves nothing and is not run.
# With --rows every row runs, and --score later sets aside the rows whose
# test failed unmutated. Rows of top-level tests start first, as their builds
# are the long ones, and those of the full build come after the reduced
# ones, so that their largest C++ files compile once the test list's own
# slice builds are done. Rows that wait for those builds (AFTER_BUILDS) go
# last, so the unit rows and proofs run meanwhile.
if [[ $mode != score ]]; then
  {
    if [[ $mode == rows ]]; then
      awk -F'\t' '{ print $8 "\t" $1 }' "$rows.run"
    else
      awk -F'\t' 'NR == FNR { if ($2 == "pass") ok[$1] = 1; next } ($8 in ok) { print $8 "\t" $1 }' \
        "$build/baseline.tsv" "$rows.run"
    fi |
      while IFS=$'\t' read -r test id; do
        if unit_line "$test" >/dev/null; then
          echo "2 --mutant $id"
        else
          read -r _ _ variant _ < <(top_line "$test")
          if [[ $variant == full ]]; then echo "1 --mutant $id"; else echo "0 --mutant $id"; fi
        fi
      done
    sed 's/^/3 --prove /' "$build/prove_ids.txt"
    sed 's/^/4 --waived /' "$build/waived_ids.txt"
  } | if [[ -n ${AFTER_BUILDS:-} ]]; then sed 's/^[01] /5&/'; else cat; fi | sort -k1,1n -s | cut -d' ' -f2- | xargs -r -P "$jobs" -L 1 "$0" >"$build/results.tsv"
fi

if [[ $mode == rows ]]; then
  missing=$(cut -f1 "$rows" | sort | comm -23 - <(cut -f1 "$build/results.tsv" | sort))
  if [[ -n $missing ]]; then
    echo "run.sh: no result for" $missing >&2
    exit 1
  fi
  sort "$build/results.tsv" | while IFS=$'\t' read -r id result where detail; do
    printf '%-11s %-5s %-30s %s\n' "$result" "$id" "$where" "$detail"
  done
  echo "$start_all $(date +%s)" >"$build/rows.timing"
  echo "run.sh: $(wc -l <"$build/results.tsv") rows run, not yet scored against their unmutated tests"
  touch "$build/rows.done"
  exit 0
fi

awk -F'\t' -v OFS='\t' '
  FILENAME == ARGV[1] { if ($2 != "pass") bad[$1] = $2; next }
  FILENAME == ARGV[2] { if ($8 in bad) cause[$1] = bad[$8]; next }
  !($1 in cause) { print }
  END { for (id in cause) print id, "no-baseline", "-", "baseline " cause[id] }' \
  "$build/baseline.tsv" "$rows.run" "$build/results.tsv" | sort >"$build/outcomes.tsv"

# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------

awk -F'\t' -v OFS='\t' 'NR == FNR { test[$1] = $8; next } { print $0, test[$1] }' \
  "$rows" "$build/outcomes.tsv" >"$build/scored.tsv"
while IFS=$'\t' read -r id result where detail test; do
  printf '%-11s %-5s %-30s %-22s %s\n' "$result" "$id" "$where" "$test" "$detail"
done <"$build/scored.tsv"

count() { awk -F'\t' -v want="$1" '$2 == want { n++ } END { print n + 0 }' "$build/scored.tsv"; }
waived_rows=$(awk -F'\t' '!/^#/ && $9 ~ /^waived/ { n++ } END { print n + 0 }' "$table")
baseline_bad=$(awk -F'\t' '$2 != "pass" { n++ } END { print n + 0 }' "$build/baseline.tsv")
bad=$(awk -F'\t' '$2 !~ /^(killed|proved|waived)$/ { n++ } END { print n + 0 }' "$build/scored.tsv")
minutes=$(((${end_rows:-$(date +%s)} - start_all + 59) / 60))

echo "rows $(wc -l <"$build/scored.tsv"), killed $(count killed), proved equivalent $(count proved)," \
  "waived $(count waived), survived $(count survived), not built $(count no-build)"
echo "line gone $(count line-gone), timed out $(count timeout), proof failed $(count unproved)," \
  "not run $(count no-baseline), failing baselines $baseline_bad, $minutes minutes"
if [[ $waived_rows -gt $max_waived ]]; then
  echo "run.sh: $waived_rows rows of $table are waived, at most $max_waived may be"
  bad=$((bad + 1))
fi

# A live row with no result, for example from a job that died, fails the run
unscored=$(cut -f1 "$rows" | sort | comm -23 - <(cut -f1 "$build/scored.tsv" | sort))
if [[ -n $unscored ]]; then
  echo "run.sh: no result for" $unscored
  bad=$((bad + 1))
fi
[[ $bad -eq 0 && $baseline_bad -eq 0 ]]
