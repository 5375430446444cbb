#!/usr/bin/env bash
# Proves with eqy that a route-computation mutant of mutants.tsv changes no output, in both builds.
set -euo pipefail
id=${1:?mutant id}
root=$(cd "$(dirname "$0")/../.." && pwd)
row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
[ -n "$row" ] || { echo "no row $id"; exit 1; }
file=$(cut -f3 <<<"$row")
old=$(cut -f6 <<<"$row")
new=$(cut -f7 <<<"$row")
[ "$file" = rtl/sr_route_compute.sv ] || { echo "$id: only route-computation rows are proved here"; exit 1; }

work=${SR_BUILD_DIR:-$root/build}/mutants/$id-eqy
rm -rf "$work"
mkdir -p "$work"
OLD="$old" NEW="$new" python3 - "$root/$file" "$work/sr_route_compute.sv" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [n for n, text in enumerate(lines) if text.strip() == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit("the mutated line is gone or not unique")
text = lines[hits[0]]
lines[hits[0]] = text[: len(text) - len(text.lstrip())] + os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY

status=0
for build in 3d 4d; do
  top=route_compute_$build
  cat > "$work/$build.eqy" <<EQY
[gold]
read_slang $root/rtl/sr_pkg.sv $root/rtl/sr_route_compute.sv $root/dv/mutants/route_compute_tops.sv --top $top
prep -top $top
flatten
rename -hide w:u_route_compute.*

[gate]
read_slang $root/rtl/sr_pkg.sv $work/sr_route_compute.sv $root/dv/mutants/route_compute_tops.sv --top $top
prep -top $top
flatten
rename -hide w:u_route_compute.*

[strategy sat]
use sat
depth 1
EQY
  if (cd "$work" && TMPDIR=/tmp eqy -f "$build.eqy" > "$build.log" 2>&1); then
    echo "$id $build: equivalent"
  else
    echo "$id $build: not proved equivalent, see $work/$build.log"
    status=1
  fi
done
exit $status
