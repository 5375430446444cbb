#!/usr/bin/env bash
set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${SR_BUILD_DIR:-$root/build}/model"
threads="${SR_JOBS:-2}"
limit=300
status=0

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done
mkdir -p "$build"

for model in sr_epoch_messages sr_epoch_pipeline; do
  log="$build/$model.log"
  if ! rumur --threads "$threads" --deadlock-detection off --set-capacity 1000000000 \
       --output "$build/$model.c" "$root/model/$model.m"; then
    echo "$model: rumur failed"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    echo "$model: cc failed"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$model" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | sed 's/^[[:space:]]*//')

  # Timeout's 124 and any error trace both fail the run.
  if [ "$rc" -eq 124 ]; then
    echo "$model: FAIL, time-out after ${limit} s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "$model: FAIL (exit $rc), trace in $log"
    grep -m1 -E 'failed|violated|error' "$log"
    status=1
  else
    echo "$model: pass, $states, ${seconds} s"
  fi
done

exit $status
