#!/usr/bin/env bash
# Prove one mutant row equivalent to the unchanged RTL with Yosys's equiv passes
# usage: dv/mutants/prove_equivalent.sh ID    prints: ID proved|unproved
# The unit is read in the small build, flattened, and its mutated copy must
# match it on every output and register for every input sequence.
set -u
id=$1
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-build/mutants}
work=$build/equivalent/$id
results=$build/results
mkdir -p "$work" "$results"

row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "$id unproved" | tee "$results/equivalent-$id"; exit 0; }
IFS=$'\t' read -r _ _ unit line old new _ <<<"$row"

# Mutated copy of the unit's file, under its own module name
python3 - "rtl/$unit.sv" "$line" "$old" "$new" "$work/${unit}_mutant.sv" "$unit" <<'PYTHON'
import sys
path, line, old, new, out, unit = sys.argv[1:]
lines = open(path).read().split('\n')
target = int(line) - 1
if target >= len(lines) or lines[target].strip() != old:
    hits = [n for n, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(1)
    target = hits[0]
indent = lines[target][:len(lines[target]) - len(lines[target].lstrip())]
lines[target] = indent + new
open(out, 'w').write('\n'.join(lines).replace(f'module {unit}', f'module {unit}_mutant', 1))
PYTHON
[ $? -eq 0 ] || { echo "$id unproved" | tee "$results/equivalent-$id"; exit 0; }

sources=$(grep '\.sv$' rtl/bae_small.f | grep -v "/$unit.sv$" | tr '\n' ' ')
cat >"$work/equivalent.ys" <<YOSYS
read_slang -D BAE_SMALL -I rtl $sources rtl/$unit.sv --top $unit
proc; flatten; opt_clean
rename $unit gold
design -stash gold
read_slang -D BAE_SMALL -I rtl $sources $work/${unit}_mutant.sv --top ${unit}_mutant
proc; flatten; opt_clean
rename ${unit}_mutant gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -undef
equiv_induct -undef
equiv_status -assert
YOSYS

if TMPDIR=/tmp yosys -q -l "$work/equivalent.log" "$work/equivalent.ys" >/dev/null 2>&1; then
  echo "$id proved" | tee "$results/equivalent-$id"
else
  echo "$id unproved" | tee "$results/equivalent-$id"
fi
