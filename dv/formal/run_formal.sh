#!/usr/bin/env bash
# Runs every SymbiYosys proof of dv/formal and prints one line per proof and a total.
set -u
cd "$(dirname "$0")"
out="${SR_BUILD_DIR:-../../build}/formal"
mkdir -p "$out"
export TMPDIR=/tmp

# Each proof is a .sby file and an optional task
proofs=(
  "fv_alloc.sby prove_3d"
  "fv_alloc.sby prove_4d"
  "fv_output_port.sby"
  "fv_reconfig.sby"
  "fv_drain.sby grant16"
  "fv_drain.sby grant64"
)

passed=0
failed=0
for proof in "${proofs[@]}"; do
  read -r file task <<<"$proof"
  name="${file%.sby}${task:+_$task}"
  if ! command -v sby >/dev/null; then
    echo "FAIL $name: sby not found"
    failed=$((failed + 1))
    continue
  fi
  timeout 1500 sby -f -d "$out/$name" "$file" $task >"$out/$name.log" 2>&1
  if grep -q "DONE (PASS, rc=0)" "$out/$name.log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (see $out/$name.log)"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
