#!/usr/bin/env bash
set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build="${SR_BUILD_DIR:-$root/build}/model"
threads="${SR_JOBS:-2}"
limit=300
status=0

# model, first and last start mode (- for every one), and the one property that a run listed
# as a known issue fails (- when every property must hold)
runs=(
  "sr_epoch_messages 0 13 -"
  "sr_epoch_messages 14 14 -"
  "sr_epoch_pipeline - - -"
)

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool" >&2
    exit 1
  fi
done
mkdir -p "$build"

for run in "${runs[@]}"; do
  read -r model first last known <<<"$run"
  name="$model"
  source="$root/model/$model.m"
  if [ "$first" != "-" ]; then
    name="$model.$first-$last"
    source="$build/$name.m"
    # Only the start modes are changed, in a copy in the build folder.
    sed -e "s/^  FIRST_MODE: [0-9]*;/  FIRST_MODE: $first;/" \
        -e "s/^  LAST_MODE: [0-9]*;/  LAST_MODE: $last;/" "$root/model/$model.m" >"$source"
    if ! grep -q "^  FIRST_MODE: $first;" "$source" || ! grep -q "^  LAST_MODE: $last;" "$source"; then
      echo "$name: start modes not set"
      status=1
      continue
    fi
  fi

  log="$build/$name.log"
  if ! rumur --threads "$threads" --deadlock-detection off --set-capacity 1000000000 \
       --output "$build/$name.c" "$source"; then
    echo "$name: rumur failed"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "$name: cc failed"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | sed 's/^[[:space:]]*//')

  # Timeout's 124 and any error trace both fail the run. A known issue counts only when its
  # named property is the one error found.
  if [ "$rc" -eq 124 ]; then
    echo "$name: FAIL, time-out after ${limit} s"
    status=1
  elif [ "$known" != "-" ]; then
    if [ "$rc" -ne 0 ] && grep -q "invariant \"$known\" failed" "$log" && grep -q '^[[:space:]]*1 error(s) found' "$log"; then
      echo "$name: KNOWN, fails \"$known\" as listed, $states, ${seconds} s"
    elif grep -q 'No error found' "$log"; then
      echo "$name: pass (listed as a known issue, now passing), $states, ${seconds} s"
    else
      echo "$name: FAIL (exit $rc), trace in $log"
      grep -m1 -E 'failed|violated|error' "$log"
      status=1
    fi
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "$name: FAIL (exit $rc), trace in $log"
    grep -m1 -E 'failed|violated|error' "$log"
    status=1
  else
    echo "$name: pass, $states, ${seconds} s"
  fi
done

exit $status
