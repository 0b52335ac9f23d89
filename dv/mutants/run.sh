#!/usr/bin/env bash
# Run one row of the mutant table, or one test on an unchanged copy, in a copy of the tree.
# usage: dv/mutants/run.sh ID          prints: ID killed|survived|no-build|timeout|gone|ambiguous|untested TEST SECONDS
#        dv/mutants/run.sh base TEST   prints: base TEST passed|failed|no-build|timeout SECONDS
set -u
id=$1
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-build/mutants}
results=$build/results
copy_paths=${MUTANT_COPY:-Makefile rtl dv sw}
make_flags=${MUTANT_MAKE_FLAGS:-}
timeout_factor=${MUTANT_TIMEOUT_FACTOR:-4}
timeout_margin=${MUTANT_TIMEOUT_MARGIN:-300}
verilator=$(command -v "${VERILATOR:-verilator}") || { echo "$id error no-verilator"; exit 1; }

# Plain copies of the tracked files that a test reads, about 1 MB
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  # shellcheck disable=SC2086
  git ls-files -z -- $copy_paths | xargs -0 cp --parents -t "$1"
}

# Every Verilator call in the copy goes through this wrapper, which leaves a
# marker when it fails. A failed Verilator run is a failed build, never a kill.
add_wrapper() {
  mkdir -p "$1/.mutant-bin"
  cat >"$1/.mutant-bin/verilator" <<WRAPPER
#!/bin/sh
"$verilator" "\$@" && exit 0
status=\$?
touch "$(realpath "$1")/.mutant-no-build"
exit \$status
WRAPPER
  chmod +x "$1/.mutant-bin/verilator"
}

# Runs TEST in the copy under a wall-clock limit; prints the outcome and seconds
run_test() {
  local work=$1 test=$2 limit=$3 start status
  start=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$work" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL PATH="$PWD/.mutant-bin:$PATH" \
    timeout -k 30 "$limit" make --no-print-directory "$test" VERILATOR=verilator $make_flags \
    </dev/null >test.log 2>&1)
  status=$?
  local seconds=$(($(date +%s) - start))
  if [ -e "$work/.mutant-no-build" ]; then
    echo "no-build $seconds"
  elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "timeout $seconds"
  elif [ $status -eq 0 ]; then
    echo "passed $seconds"
  else
    echo "failed $seconds"
  fi
}

# Objects and traces are dropped after a run to keep the disk use of a full run small
clean_copy() {
  [ -n "${MUTANT_KEEP:-}" ] && return
  [ -d "$1/build" ] || return
  find "$1/build" -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.h' \
    -o -name '*.gch' -o -name 'trace.txt' \) -delete
}

mkdir -p "$results"
if [ "$id" = base ]; then
  test=$2
  rm -f "$results/base-$test"
  work=$build/base/$test
  copy_tree "$work"
  add_wrapper "$work"
  read -r outcome seconds <<<"$(run_test "$work" "$test" "${MUTANT_BASE_TIMEOUT:-3600}")"
  clean_copy "$work"
  echo "base $test $outcome $seconds" | tee "$results/base-$test"
  exit 0
fi

row=$(grep -v '^#' "$table" | awk -F'\t' -v id="$id" '$1 == id')
[ -n "$row" ] || { echo "$id error no-such-row"; exit 1; }
IFS=$'\t' read -r _ _ unit line old new test <<<"$row"
work=$build/$id
rm -f "$results/$id"

# A mutant counts only against a test that passes on an unchanged copy
base=$(cat "$results/base-$test" 2>/dev/null)
read -r _ _ base_outcome base_seconds <<<"$base"
if [ "${base_outcome:-}" != passed ]; then
  echo "$id untested $test 0" | tee "$results/$id"
  exit 0
fi
copy_tree "$work"
add_wrapper "$work"

# Apply the fault to its line, or to the one line that still holds the old text
file=$work/rtl/$unit.sv
python3 "$(dirname "$0")/apply.py" "$file" "$line" "$old" "$new" "$file" >/dev/null 2>"$work/apply.log"
case $? in
  0) ;;
  3) echo "$id gone $test 0" | tee "$results/$id"; exit 0 ;;
  4) echo "$id ambiguous $test 0" | tee "$results/$id"; exit 0 ;;
  *) echo "$id error apply"; exit 1 ;;
esac

# A wall-clock time-out is no kill; the limit scales with the unchanged run
limit=$((timeout_factor * base_seconds + timeout_margin))
read -r outcome seconds <<<"$(run_test "$work" "$test" "$limit")"
clean_copy "$work"
case $outcome in
  passed) outcome=survived ;;
  failed) outcome=killed ;;
esac
echo "$id $outcome $test $seconds" | tee "$results/$id"
