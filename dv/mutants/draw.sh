#!/usr/bin/env bash
# Draw one-line RTL faults for the mutant table. Run once; later draws only append rows.
# usage: dv/mutants/draw.sh COUNT SEED [control|data|both] [autoencoder|classifier] >> dv/mutants/mutants.tsv
set -eu
count=${1:-30}
seed=${2:-1}
kinds=${3:-both}
block=${4:-autoencoder}

# The classifier's rows are shared out among its units by weight, so that
# the largest file does not take most of them
if [ "$block" = classifier ]; then
  control_files="bae_link_receiver:3 bae_decision_sequencer:2 bae_tree_store:2 bae_classifier_regs:3"
  data_files="bae_tree_evaluator:4 bae_score_unit:6"
else
  control_files="bae_lane_rx bae_sequencer bae_weight_store bae_store_access bae_store_banks bae_weight_segment bae_fcmd_decoder bae_i2c_bus bae_i2c_regs"
  data_files="bae_input_capture bae_conv_layer bae_dense_layer bae_mac_array bae_adder_tree bae_mac_row bae_framer"
fi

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

# Lines of a file as N:text, without those that only assertions compile: the
# BAE_ASSERTIONS_ON blocks and every line of an assertion macro's call. A
# module's function that no other line calls goes with its body, so one that
# only assertions call goes as well. A package's functions are called from
# other files and all stay.
logic_lines() {
  awk '{ text[FNR] = $0 }
    /^package / { package_file = 1 }
    /^[[:space:]]*`ifdef BAE_ASSERTIONS_ON/ { skip = 1; depth = 0 }
    skip && /^[[:space:]]*`if(n?def)? / { depth++ }
    skip && /^[[:space:]]*`endif/ { if (--depth == 0) { skip = 0; out[FNR] = 1; next } }
    skip { out[FNR] = 1; next }
    !call && /`BAE_ASSERT/ { call = 1; open = 0; opened = 0 }
    call {
      line = $0
      count = gsub(/\(/, "", line); open += count; if (count) opened = 1
      open -= gsub(/\)/, "", line)
      if (opened && open <= 0) call = 0
      out[FNR] = 1
    }
    END {
      for (n = 1; n <= FNR && !package_file; n++) {
        if (text[n] !~ /^[[:space:]]*function automatic/) continue
        match(text[n], /[A-Za-z_][A-Za-z0-9_]*[[:space:]]*\(/)
        name = substr(text[n], RSTART, RLENGTH - 1); sub(/[[:space:]]+$/, "", name)
        functions++; function_name[functions] = name; first[functions] = n
        for (last[functions] = n; last[functions] < FNR && text[last[functions]] !~ /endfunction/; last[functions]++) {}
      }
      do {
        changed = 0
        for (f = 1; f <= functions; f++) {
          if (gone[f]) continue
          called = 0
          for (n = 1; n <= FNR && !called; n++) {
            if (out[n] || (n >= first[f] && n <= last[f])) continue
            if (text[n] ~ ("(^|[^A-Za-z0-9_$])" function_name[f] "[[:space:]]*\\(")) called = 1
          }
          if (!called) {
            gone[f] = 1; changed = 1
            for (n = first[f]; n <= last[f]; n++) out[n] = 1
          }
        }
      } while (changed)
      for (n = 1; n <= FNR; n++) if (!out[n]) print n ":" text[n]
    }' "$1"
}

candidates() {
  for unit in $1; do
    logic_lines "rtl/$unit.sv" | grep -E "^[0-9]+:.*(==|!=|&&|\|\||\+ 1| < | > |1'b[01]| & | \| | \^ |!|~)" |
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
    bae_weight_store | bae_store_access | bae_store_banks | bae_weight_segment) echo unit-store ;;
    bae_fcmd_decoder) echo unit-fcmd ;;
    bae_i2c_bus | bae_i2c_regs) echo unit-i2c ;;
    bae_conv_layer | bae_dense_layer | bae_mac_array | bae_adder_tree | bae_mac_row) echo unit-mac ;;
    bae_link_receiver | bae_decision_sequencer) echo unit-classifier_control ;;
    bae_tree_store) echo unit-tree_store ;;
    bae_tree_evaluator | bae_score_unit) echo test-classifier-small-random_mix ;;
    bae_classifier_regs) echo test-classifier-small-register_map ;;
    *) echo test-top-small ;;
  esac
}

draw() {
  local kind=$1 files=$2 number=$3
  if [[ "$files" == *:* ]]; then
    shared "$kind" "$files" "$number"
    return
  fi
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

# Rows of unit:weight entries, weights scaled to the number asked for. A unit
# with too few candidate lines leaves the rest of its share to the last unit.
shared() {
  local kind=$1 files=$2 number=$3 total=0 given=0 entry weight share rows
  for entry in $files; do total=$((total + ${entry#*:})); done
  for entry in $files; do
    weight=${entry#*:}
    share=$(((number * weight + total / 2) / total))
    [ "$entry" = "${files##* }" ] && share=$((number - given))
    rows=$(draw "$kind" "${entry%%:*}" "$share")
    [ -n "$rows" ] && printf '%s\n' "$rows"
    given=$((given + $(printf '%s' "$rows" | grep -c . || true)))
  done
}

case $kinds in
  control) draw control "$control_files" "$count" ;;
  data) draw data "$data_files" "$count" ;;
  *)
    draw control "$control_files" $((count / 2))
    draw data "$data_files" $((count - count / 2))
    ;;
esac
