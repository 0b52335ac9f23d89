#!/usr/bin/env bash
# Draw one-line RTL faults for the mutant table. Run once; later draws only append rows.
# usage: dv/mutants/draw.sh COUNT SEED [control|data|both] >> dv/mutants/mutants.tsv
set -eu
count=${1:-30}
seed=${2:-1}
kinds=${3:-both}

control_files="bae_lane_rx bae_sequencer bae_weight_store bae_weight_segment bae_fcmd_decoder bae_i2c_bus bae_i2c_regs"
data_files="bae_input_capture bae_conv_layer bae_dense_layer bae_mac_array bae_framer"

# Fixed operator list, tried in this order on each drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' + 1@ - 1'
  ' < @ <= '
  ' > @ >= '
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' & @ | '
  ' | @ & '
  ' ^ @ & '
  '!@'
  '~@'
)

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

# Numbered lines of a source outside its BAE_ASSERTIONS_ON blocks, which
# exist only in simulation with assertions on, so a fault there cannot
# change the logic
logic_lines() {
  awk '/^`ifdef BAE_ASSERTIONS_ON/ { depth = 1; next }
    depth && /^`if/ { depth++ }
    depth && /^`endif/ { depth--; next }
    !depth { print NR ":" $0 }' "$1"
}

candidates() {
  for unit in $1; do
    logic_lines "rtl/$unit.sv" |
      grep -E "==|!=|&&|\|\||\+ 1| < | > |1'b[01]| & | \| | \^ |!|~" |
      grep -vE 'BAE_ASSERT|\|->|\|=>|for \(|^\s*[0-9]+:\s*//|assert|import|localparam|parameter|input|output|logic|module|<= *\S+;$' |
      sed "s|^|$unit:|"
  done | taken_out
}

# Lines that already have a row in the table are not drawn again
taken_out() {
  local table
  table=$(dirname "$0")/mutants.tsv
  awk -F'\t' 'NR == FNR { if ($1 ~ /^[0-9]+$/) { text = $5; gsub(/^ +| +$/, "", text); taken[$3 ":" text] = 1 }; next }
    { split($0, part, ":"); text = $0; sub(/^[^:]*:[^:]*:/, "", text); gsub(/^ +| +$/, "", text)
      if (!((part[1] ":" text) in taken)) print }' "$table" -
}

test_of() {
  case $1 in
    bae_lane_rx | bae_input_capture) echo unit-capture ;;
    bae_sequencer) echo unit-sequencer ;;
    bae_weight_store | bae_weight_segment) echo unit-store ;;
    bae_fcmd_decoder) echo unit-fcmd ;;
    bae_i2c_bus | bae_i2c_regs) echo unit-i2c ;;
    bae_conv_layer | bae_dense_layer | bae_mac_array) echo unit-mac ;;
    *) echo test-top-small ;;
  esac
}

draw() {
  local kind=$1 files=$2 number=$3
  candidates "$files" | shuf --random-source=<(random_source) |
    while IFS= read -r entry; do
      unit=${entry%%:*}
      rest=${entry#*:}
      line=${rest%%:*}
      text=${rest#*:}
      for operator in "${operators[@]}"; do
        old=${operator%%@*}
        new=${operator#*@}
        if [[ "$text" == *"$old"* ]]; then
          mutated=${text/"$old"/"$new"}
          printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$kind" "$unit" "$line" "$(echo "$text" | sed 's/^ *//')" \
            "$(echo "$mutated" | sed 's/^ *//')" "$(test_of "$unit")"
          break
        fi
      done
    done | head -n "$number"
}

case $kinds in
  control) draw control "$control_files" "$count" ;;
  data) draw data "$data_files" "$count" ;;
  *)
    draw control "$control_files" $((count / 2))
    draw data "$data_files" $((count - count / 2))
    ;;
esac
