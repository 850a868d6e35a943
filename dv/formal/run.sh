#!/usr/bin/env bash
set -u -o pipefail

out_dir=$(realpath -m "${1:-$(dirname "$0")/../../build/formal}")
parallel=${2:-1}
# The recovery retire proof took 767 s on a machine loaded 4 to 5 times over.
limit=${FORMAL_TIMEOUT:-1500}

# abc can hang under a long TMPDIR, so the jobs keep their temporary files in /tmp.
export TMPDIR=/tmp
cd "$(dirname "$0")"
mkdir -p "$out_dir"

# TOOLS
for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" >/dev/null 2>&1 || { echo "error: $tool is not on PATH, so the proofs cannot run"; exit 1; }
done

# JOBS
# Each line is the .sby name and its task. The slowest come first so that they
# start before the short ones when jobs run side by side.
jobs=(
  "tm_retire prove"
  "seg_fetch prove"
  "link_replay prove"
  "cpl_once prove"
  "link_credit prove"
  "tx_bytes prove"
  "seg_offer prove"
  "link_order prove"
  "tag_live prove"
  "tm_retire cover"
  "tag_live cover"
  "seg_fetch cover"
  "link_replay cover"
  "seg_offer cover"
  "tx_bytes cover"
  "link_credit cover"
  "cpl_once cover"
  "link_order cover"
)

# A job that fails on purpose keeps its line here with the reason, and the run
# still passes. None is listed while every proof holds.
known_failures=()

run_job() {
  local name=$1 task=$2
  local dir="$out_dir/${name}_${task}"
  local start rc result
  start=$(date +%s)
  timeout "$limit" sby -f -d "$dir" "$name.sby" "$task" >"$out_dir/${name}_${task}.log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    result=TIMEOUT
  elif [ -f "$dir/status" ]; then
    result=$(awk '{print $1}' "$dir/status")
  else
    result=ERROR
  fi
  echo "$result $(($(date +%s) - start))" >"$out_dir/${name}_${task}.result"
}

# JOB SLOTS
# Under make -j each job beyond the first takes a token from make's jobserver, so
# the proofs share the cores with whatever else the same make call runs.
slots=
auth=$(grep -o -- '--jobserver-auth=fifo:[^ ]*' <<<"${MAKEFLAGS:-}" | tail -n 1 || true)
if [ -n "$auth" ] && [ -p "${auth#*fifo:}" ]; then
  exec {slots}<>"${auth#*fifo:}"
fi
own_free=1
running=0
declare -A token_of=()

take_slot() {
  while :; do
    if [ "$own_free" -eq 1 ]; then
      own_free=0
      token=own
      return
    fi
    if [ -z "$slots" ]; then
      token=none
      return
    fi
    # A read can time out (status 142) just after it has taken a byte, which
    # is then left in token. Test the byte rather than the status, or the slot
    # is lost to the whole make call.
    token=
    IFS= read -r -N 1 -t 0.2 -u "$slots" token
    [ -n "$token" ] && return
    reap_finished
  done
}

reap_finished() {
  local pid live
  live=" $(jobs -rp | tr '\n' ' ') "
  for pid in ${token_of[@]+"${!token_of[@]}"}; do
    [[ $live == *" $pid "* ]] && continue
    wait "$pid"
    case ${token_of[$pid]} in
      own) own_free=1 ;;
      none) ;;
      *) printf '%s' "${token_of[$pid]}" >&"$slots" ;;
    esac
    unset "token_of[$pid]"
    running=$((running - 1))
  done
}

# RUN
for line in "${jobs[@]}"; do
  read -r name task <<<"$line"
  rm -f "$out_dir/${name}_${task}.result"
  while [ "$running" -ge "$parallel" ]; do
    sleep 0.2
    reap_finished
  done
  take_slot
  run_job "$name" "$task" &
  token_of[$!]=$token
  running=$((running + 1))
done
while [ "$running" -gt 0 ]; do
  sleep 0.2
  reap_finished
done

# SUMMARY
failed=0
summary="$out_dir/summary.txt"
printf '%-12s %-6s %-8s %6s\n' job task result seconds | tee "$summary"

for line in "${jobs[@]}"; do
  read -r name task <<<"$line"
  result=ERROR
  seconds=0
  if [ -f "$out_dir/${name}_${task}.result" ]; then
    read -r result seconds <"$out_dir/${name}_${task}.result"
  fi
  known=""
  for entry in "${known_failures[@]}"; do
    [ "${entry%% *}" = "${name}_${task}" ] && known=" (known failure: ${entry#* })"
  done
  printf '%-12s %-6s %-8s %6d%s\n' "$name" "$task" "$result" "$seconds" "$known" | tee -a "$summary"
  if [ "$result" != PASS ] && [ -z "$known" ]; then
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "error: a proof failed, timed out or did not run; logs are in $out_dir"
  exit 1
fi
echo "formal: every job passed"
