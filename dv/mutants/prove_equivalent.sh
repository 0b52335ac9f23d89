#!/usr/bin/env bash
# Prove one mutant row equivalent to the unchanged RTL, with Yosys's equiv passes or a miter from reset
# usage: dv/mutants/prove_equivalent.sh ID
# prints: ID proved equiv|proved miter|unproved|not-logic|gone|ambiguous|timeout|error
set -u
id=$1
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-build/mutants}
limit=${MUTANT_PROOF_TIMEOUT:-1800}
work=$build/equivalent/$id
results=$build/results
mkdir -p "$work" "$results"
rm -f "$results/equivalent-$id"

finish() {
  echo "$id $1" | tee "$results/equivalent-$id"
  exit 0
}

row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || finish error
IFS=$'\t' read -r _ _ unit line old new _ <<<"$row"

# Mutated copy and probe copy of the unit's file, under their own module names.
# The probe puts three names in front of the old text, which is a syntax error
# wherever the line is compiled. The old text stays so that the brackets still
# pair up when the line closes a macro call.
apply=$(dirname "$0")/apply.py
target=$(python3 "$apply" "rtl/$unit.sv" "$line" "$old" "$new" "$work/${unit}_mutant.sv" \
  --module "${unit}_mutant" 2>"$work/apply.log")
case $? in
  0) ;;
  3) finish gone ;;
  4) finish ambiguous ;;
  *) finish error ;;
esac
python3 "$apply" "rtl/$unit.sv" "$line" "$old" "bae_mutant_probe bae_mutant_probe bae_mutant_probe $old" \
  "$work/${unit}_probe.sv" --module "${unit}_probe" >/dev/null || finish error

# Classifier units are read with the classifier's small file list
list=rtl/bae_small.f
grep -q "/$unit.sv$" "$list" || list=rtl/bae_classifier_small.f
sources=$(grep '\.sv$' "$list" | grep -v "/$unit.sv$" | tr '\n' ' ')

# A line that the proof does not compile, such as one inside an assertion
# macro or a disabled ifdef, would be proved equal without being compared
# shellcheck disable=SC2086
TMPDIR=/tmp yosys -q -l "$work/probe.log" \
  -p "read_slang -D BAE_SMALL -I rtl $sources $work/${unit}_probe.sv --top ${unit}_probe" \
  >/dev/null 2>&1 && finish not-logic
grep -q "${unit}_probe.sv:$target:" "$work/probe.log" || finish error

# A line that is compiled but reaches no logic, such as one in a function that
# only assertions call, leaves the elaborated unit as it was. Both copies are
# read from files of the same name, so that their netlists can be compared as
# text.
mkdir -p "$work/gold" "$work/gate"
cp "rtl/$unit.sv" "$work/gold/$unit.sv"
python3 "$apply" "rtl/$unit.sv" "$line" "$old" "$new" "$work/gate/$unit.sv" >/dev/null || finish error
root=$PWD
for copy in gold gate; do
  # shellcheck disable=SC2086
  (cd "$work/$copy" && TMPDIR=/tmp yosys -q -l netlist.log \
    -p "read_slang -D BAE_SMALL -I $root/rtl $(printf "$root/%s " $sources) $unit.sv --top $unit" \
    -p "proc; flatten; opt_clean; write_verilog -noattr netlist.v" >/dev/null 2>&1) || finish error
done
cmp -s "$work/gold/netlist.v" "$work/gate/netlist.v" && finish not-logic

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

TMPDIR=/tmp timeout -k 30 "$limit" yosys -q -l "$work/equivalent.log" "$work/equivalent.ys" >/dev/null 2>&1
status=$?

# Only the last pass decides, and a proof over no cells proves nothing
[ $status -eq 124 ] || [ $status -eq 137 ] && finish timeout
if [ $status -eq 0 ] && grep -Eq '^ +Of those cells [1-9][0-9]* are proven and 0 are unproven' "$work/equivalent.log"; then
  finish "proved equiv"
fi
grep -q "unproven \$equiv cells in 'equiv_status -assert'" "$work/equivalent.log" || finish error

# equiv_make pairs registers by name, so a mutant that only re-encodes a
# register, such as a count run down instead of up, is left unproven. Such a
# row gets a second proof: both copies run side by side from reset on the same
# inputs, and abc pdr must show that every output agrees forever.
# shellcheck disable=SC2086
TMPDIR=/tmp yosys -q -p "read_slang -D BAE_SMALL -I rtl $sources rtl/$unit.sv --top $unit" \
  -p "tee -q -o $work/ports.txt portlist $unit" >/dev/null 2>&1 || finish error

# Registers without reset start from free values of their own in each copy,
# so a unit whose outputs depend on one is never proved this way. Outputs are
# compared from step 1, because a synchronous reset only takes effect there.
awk -v unit="$unit" '
  $1 == "input" { ports = ports sep "  input " $2 " " $3; sep = ",\n"
                  gold = gold ", ." $3 "(" $3 ")"; gate = gate ", ." $3 "(" $3 ")"
                  if ($3 == "rst_ni") reset = 1 }
  $1 == "output" { wires = wires "  wire " $2 " gold_" $3 ", gate_" $3 ";\n"
                   gold = gold ", ." $3 "(gold_" $3 ")"; gate = gate ", ." $3 "(gate_" $3 ")"
                   checks = checks "    if (!$initstate) assert (gold_" $3 " == gate_" $3 ");\n" }
  $1 == "inout" { exit 1 }
  END {
    printf "module bae_mutant_miter (\n%s\n);\n%s", ports, wires
    print "  " unit " gold (" substr(gold, 3) ");"
    print "  " unit "_mutant gate (" substr(gate, 3) ");"
    print "  always @* begin"
    if (reset) print "    if ($initstate) assume (!rst_ni);"
    printf "%s  end\nendmodule\n", checks
  }' "$work/ports.txt" >"$work/miter.v" || finish error

# shellcheck disable=SC2086
cat >"$work/miter.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D BAE_SMALL -I $root/rtl $(printf "$root/%s " $sources rtl/$unit.sv) $(realpath "$work/${unit}_mutant.sv") --top $unit --top ${unit}_mutant
read_verilog -formal miter.v
hierarchy -top bae_mutant_miter
proc
flatten
opt_clean
formalff -declockgate
opt_clean
select -assert-none t:\$dlatch
async2sync
prep -top bae_mutant_miter

[files]
$(realpath "$work/miter.v")
SBY

TMPDIR=/tmp timeout -k 30 "$limit" sby -f "$work/miter.sby" >"$work/miter.log" 2>&1
case $? in
  0) finish "proved miter" ;;
  124 | 137) finish timeout ;;
esac
grep -Eq 'DONE \((FAIL|UNKNOWN)' "$work/miter.log" && finish unproved
finish error
