#!/usr/bin/env bash
# =============================================================================
# prove.sh : rerun the equivalence proofs of mutant rows
# =============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
table=${MUTANT_TABLE:-$here/mutants.tsv}
build=${BUILD_DIR:-$root/build/mutants}/prove
export TMPDIR=/tmp

# Every row marked equivalent when none is named
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $9 ~ /^equivalent/ { print $1 }' "$table")
fi

failed=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ _ file _ _ new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [[ -z ${file:-} ]]; then
    echo "prove.sh: no such mutant: $id" >&2
    exit 1
  fi
  script=$(compgen -G "$here/$id.eqy" || compgen -G "$here/$id.ys")
  if [[ -z $script ]]; then
    printf '%-9s %s: no proof script\n' FAIL "$id"
    failed=$((failed + 1))
    continue
  fi

  # gold/ and gate/ hold the RTL and every proof wrapper, as rows can share one
  work=$build/$id
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  for side in gold gate; do
    cp "$root"/rtl/*.sv "$work/$side/"
    cp "$here"/*.sv "$work/$side/"
  done
  if ! read -r found at < <("$here/run.sh" --locate "$id" "$root"); then
    printf '%-9s %s: line gone from %s\n' FAIL "$id" "$file"
    failed=$((failed + 1))
    continue
  fi
  NEW=$new awk -v at="$at" 'FNR == at { print ENVIRON["NEW"]; next } { print }' \
    "$root/$found" >"$work/gate/$(basename "$found")"
  cp "$script" "$work/"
  cp "$here/$id"_*.txt "$work/" 2>/dev/null

  start=$(date +%s)
  if [[ $script == *.eqy ]]; then
    (cd "$work" && eqy -f "$(basename "$script")" >proof.log 2>&1)
  else
    (cd "$work" && yosys -q -l proof.log "$(basename "$script")" >/dev/null 2>&1)
  fi
  rc=$?
  result=PASS
  [[ $rc -ne 0 ]] && result=FAIL && failed=$((failed + 1))
  printf '%-9s %s (%ss, %s)\n' "$result" "$id" $(($(date +%s) - start)) "$work/proof.log"
done

echo "$((${#ids[@]} - failed)) proved, $failed failed"
[[ $failed -eq 0 ]]
