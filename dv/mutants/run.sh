#!/usr/bin/env bash
# Apply one row of the mutant table to a copy of the tree and run its test.
# usage: dv/mutants/run.sh ID        prints: ID killed|survived|no-build|gone TEST
#        dv/mutants/run.sh base TEST runs TEST on an unchanged copy: base TEST passed|failed
set -u
id=$1

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z | xargs -0 cp --parents -t "$1"
}

if [ "$id" = base ]; then
  work=build/mutants/base-$2
  copy_tree "$work"
  if make -C "$work" "$2" >"$work/test.log" 2>&1; then
    echo "base $2 passed"
  else
    echo "base $2 failed"
  fi
  exit 0
fi

table=dv/mutants/mutants.tsv
row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "$id error no-such-row"; exit 1; }
IFS=$'\t' read -r _ _ unit line old new test <<<"$row"

work=build/mutants/$id
copy_tree "$work"

# Apply the fault to its line, or to the one line that still holds the old text
file=$work/rtl/$unit.sv
if ! python3 - "$file" "$line" "$old" "$new" <<'PYTHON'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
target = line - 1
if target >= len(lines) or lines[target].strip() != old:
    hits = [n for n, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(1)
    target = hits[0]
indent = lines[target][:len(lines[target]) - len(lines[target].lstrip())]
lines[target] = indent + new
open(path, 'w').write('\n'.join(lines))
PYTHON
then
  echo "$id gone $test"
  exit 0
fi

# A fault that does not build is no kill
for build in large small; do
  if ! (cd "$work" && verilator --lint-only -Wno-fatal --top-module bae_top -f "rtl/bae_$build.f" \
    rtl/lint_waivers.vlt >/dev/null 2>&1); then
    echo "$id no-build $test"
    exit 0
  fi
done

if make -C "$work" "$test" >"$work/test.log" 2>&1; then
  echo "$id survived $test"
else
  echo "$id killed $test"
fi
