#!/usr/bin/env bash
# =============================================================================
# run_models.sh : generate, build and check the Murphi models
# =============================================================================
set -euo pipefail

out=${1:?usage: run_models.sh OUTPUT_DIR}
here=$(cd "$(dirname "$0")" && pwd)
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"

# Second configuration of the message model: two trackers leave one to
# ingress, so a second request is always retried, reads of the target line
# allocate in the SLC, and WriteCleanFull and WriteEvictFull are issued.
sed -e 's/^\(  NUM_TRACKERS *: *\)3;/\12;/' \
    -e 's/^\(  TARGET_READ_ALLOC *: *\)false;/\1true;/' \
    -e 's/^\(  CLEAN_COPYBACKS *: *\)false;/\1true;/' \
    "$here/th_protocol.m" > "$out/th_protocol_retry.m"
if cmp -s "$here/th_protocol.m" "$out/th_protocol_retry.m"; then
  echo "run_models.sh: configuration constants not found in th_protocol.m" >&2
  exit 1
fi

# Second configuration of the pipeline model: set 0 alone with three lines
# on two SF ways, so SF victims occur, and with plain reads that leave an SLC
# copy in place when its SF way is taken.
sed -e 's/^\(  SET0_LINES *: *\)2;/\13;/' \
    -e 's/^\(  NUM_SETS *: *\)2;/\11;/' \
    -e 's/^\(  SET0_PLAIN_READS *: *\)false;/\1true;/' \
    "$here/th_pipeline.m" > "$out/th_pipeline_one_set.m"
if cmp -s "$here/th_pipeline.m" "$out/th_pipeline_one_set.m"; then
  echo "run_models.sh: configuration constants not found in th_pipeline.m" >&2
  exit 1
fi

passed=0
failed=0
for model in "$here/th_protocol.m" "$out/th_protocol_retry.m" \
             "$here/th_pipeline.m" "$out/th_pipeline_one_set.m"; do
  name=$(basename "$model" .m)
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
    echo "FAIL $name: exit $rc, see $log"
    grep -A 1 -m 1 'error trace for the error' "$log" | tail -n 1 || true
    failed=$((failed + 1))
  fi
done

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
