#!/usr/bin/env bash
# =============================================================================
# run_models.sh : generate, build and check the Murphi models
# =============================================================================
set -euo pipefail

out=${1:?usage: run_models.sh OUTPUT_DIR}
here=$(cd "$(dirname "$0")" && pwd)
limit=${MODEL_TIME_LIMIT:-300}
only=${MODEL_ONLY:-}
mkdir -p "$out"

# Message model configurations. Each issues ReadShared and WriteBackFull to
# the target line, and one of ReadUnique, CleanUnique or WriteUniqueFull, or
# all three in the _all configurations. The retry configurations have two
# trackers, which leave one to ingress, so a second request is always
# retried, reads of the target line allocate in the SLC, and WriteCleanFull
# and WriteEvictFull are issued.
derive() {
  local name=$1
  shift
  sed "$@" "$here/th_protocol.m" > "$out/$name.m"
  if cmp -s "$here/th_protocol.m" "$out/$name.m"; then
    echo "run_models.sh: configuration constants not found in th_protocol.m" >&2
    exit 1
  fi
}
no_read=(-e 's/^\(  READ_UNIQUES *: *\)true;/\1false;/')
clean=("${no_read[@]}" -e 's/^\(  CLEAN_UNIQUES *: *\)false;/\1true;/')
write=("${no_read[@]}" -e 's/^\(  WRITE_UNIQUES *: *\)false;/\1true;/')
all=(-e 's/^\(  CLEAN_UNIQUES *: *\)false;/\1true;/'
     -e 's/^\(  WRITE_UNIQUES *: *\)false;/\1true;/')
retry=(-e 's/^\(  NUM_TRACKERS *: *\)3;/\12;/'
       -e 's/^\(  TARGET_READ_ALLOC *: *\)false;/\1true;/'
       -e 's/^\(  CLEAN_COPYBACKS *: *\)false;/\1true;/')
derive th_protocol_clean "${clean[@]}"
derive th_protocol_write "${write[@]}"
derive th_protocol_all "${all[@]}"
derive th_protocol_retry "${retry[@]}"
derive th_protocol_retry_clean "${retry[@]}" "${clean[@]}"
derive th_protocol_retry_write "${retry[@]}" "${write[@]}"
derive th_protocol_retry_all "${retry[@]}" "${all[@]}"

# Second configuration of the pipeline model: set 0 alone with three lines
# on two SF ways, so SF victims occur, and with plain reads that leave an SLC
# copy in place when its SF way is taken. Third configuration: set 0 alone
# with four lines, so that a pass finds the SF set full of other lines while
# every tracker is busy and parks on trackers. Line 3 issues plain reads only.
# Fourth configuration: the one-set configuration with four trackers, so that
# three requests can hold trackers and two of them lock both SF ways while a
# third parks on them, without copy-backs and with plain reads on line 2.
pipeline() {
  local name=$1
  shift
  sed "$@" "$here/th_pipeline.m" > "$out/$name.m"
  if cmp -s "$here/th_pipeline.m" "$out/$name.m"; then
    echo "run_models.sh: configuration constants not found in th_pipeline.m" >&2
    exit 1
  fi
}
pipeline th_pipeline_one_set \
  -e 's/^\(  SET0_LINES *: *\)2;/\13;/' \
  -e 's/^\(  NUM_SETS *: *\)2;/\11;/' \
  -e 's/^\(  TAIL_ALLOC_READS *: *\)false;/\1true;/'
pipeline th_pipeline_four_lines \
  -e 's/^\(  NUM_LINES *: *\)3;/\14;/' \
  -e 's/^\(  SET0_LINES *: *\)2;/\14;/' \
  -e 's/^\(  NUM_SETS *: *\)2;/\11;/' \
  -e 's/^\(  TAIL_ALLOC_READS *: *\)false;/\1true;/'
pipeline th_pipeline_four_trackers \
  -e 's/^\(  SET0_LINES *: *\)2;/\13;/' \
  -e 's/^\(  NUM_SETS *: *\)2;/\11;/' \
  -e 's/^\(  NUM_TRACKERS *: *\)3;/\14;/' \
  -e 's/^\(  COPYBACKS *: *\)true;/\1false;/'

passed=0
failed=0
messages=(th_protocol_clean th_protocol_write th_protocol_all th_protocol_retry
          th_protocol_retry_clean th_protocol_retry_write th_protocol_retry_all)
for model in "$here/th_protocol.m" "${messages[@]/#/$out/}" \
             "$here/th_pipeline.m" "$out/th_pipeline_one_set.m" \
             "$out/th_pipeline_four_lines.m" "$out/th_pipeline_four_trackers.m"; do
  model=${model%.m}.m
  name=$(basename "$model" .m)
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  log="$out/$name.log"

  rumur --deadlock-detection stuck --output "$out/$name.c" "$model"
  cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c"

  start=$(date +%s)
  rc=0
  timeout "$limit" "$out/$name" > "$log" 2>&1 || rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 || true)

  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "PASS $name: ${states:-no count} in ${seconds} s"
    passed=$((passed + 1))
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL $name: not finished within ${limit} s"
    failed=$((failed + 1))
  else
    echo "FAIL $name: exit $rc, ${states:-no count} in ${seconds} s, see $log"
    grep -A 2 -m 1 'error trace for the error' "$log" | tail -n 1 || true
    failed=$((failed + 1))
  fi
done

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
