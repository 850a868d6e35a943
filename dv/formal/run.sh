#!/usr/bin/env bash
set -u -o pipefail

out_dir=$(realpath -m "${1:-$(dirname "$0")/../../build/formal}")
limit=${FORMAL_TIMEOUT:-900}

# abc can hang under a long TMPDIR, so the jobs keep their temporary files in /tmp.
export TMPDIR=/tmp
cd "$(dirname "$0")"
mkdir -p "$out_dir"

# JOBS
# Each line is the .sby name, its task and the result that counts as a pass.
jobs=(
  "tag_live prove PASS"
  "tag_live cover PASS"
  "tm_retire prove PASS"
  "tm_retire cover PASS"
  "seg_fetch prove PASS"
  "seg_fetch cover PASS"
  "seg_offer prove PASS"
  "seg_offer cover PASS"
  "tx_bytes prove PASS"
  "tx_bytes cover PASS"
  "skid_order prove PASS"
  "skid_order cover PASS"
  "cpl_once prove PASS"
  "cpl_once cover PASS"
)

# A job that fails on purpose keeps its line here with the reason, and the run
# still passes. None is listed while every proof holds.
known_failures=()

failed=0
summary="$out_dir/summary.txt"
printf '%-12s %-6s %-8s %6s\n' job task result seconds | tee "$summary"

for line in "${jobs[@]}"; do
  read -r name task expect <<<"$line"
  dir="$out_dir/${name}_${task}"
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$name.sby" "$task" >"$out_dir/${name}_${task}.log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  if [ "$rc" -eq 124 ]; then
    result=TIMEOUT
  elif [ -f "$dir/status" ]; then
    result=$(awk '{print $1}' "$dir/status")
  else
    result=ERROR
  fi
  known=""
  for entry in "${known_failures[@]}"; do
    [ "${entry%% *}" = "${name}_${task}" ] && known=" (known failure: ${entry#* })"
  done
  printf '%-12s %-6s %-8s %6d%s\n' "$name" "$task" "$result" "$seconds" "$known" | tee -a "$summary"
  if [ "$result" != "$expect" ] && [ -z "$known" ]; then
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "error: a proof failed, timed out or did not run; logs are in $out_dir"
  exit 1
fi
echo "formal: every job passed"
