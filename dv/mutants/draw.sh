#!/usr/bin/env bash
# =============================================================================
# draw.sh
# Draws one-line RTL faults into the mutant table
# =============================================================================
#
# Lines are drawn with shuf from a fixed random source, per unit and per
# class (control or data), and each drawn line gets the first operator of
# the fixed list that applies to it. The table is only ever appended to.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
seed_text="matane-mimo-mutants"

# Operators, tried in this order
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' < @ >= '
  ' > @ <= '
  ' + @ - '
  ' - @ + '
  ' & @ | '
  ' | @ & '
  '(!@('
)

random_source() {
  yes "$seed_text-$1" | head -c 1048576
}

candidates() {
  local unit=$1 class=$2
  grep -nHE '[=<>!&|+-]' rtl/"$unit"/*.sv |
    grep -vE ':[0-9]+:\s*(//|`|localparam|parameter|typedef|import|input|output|logic|module|endmodule)' |
    grep -vE 'MTN_ASSERT|MTN_COVER|assert|unused|[|][-=]>|##|\$' |
    if [ "$class" = control ]; then
      grep -E 'if \(|valid|ready|state|count|last|claim|release|commit|free|full|empty|busy|done'
    else
      grep -vE 'if \(|valid|ready|state|count|last|claim|release|commit|free|full|empty|busy|done'
    fi
}

apply_operator() {
  local text=$1 pair old new
  for pair in "${operators[@]}"; do
    old=${pair%%@*}
    new=${pair#*@}
    # The data operators must not match a non-blocking assignment
    if [[ "$old" == ' < ' && "$text" == *' <= '* ]]; then continue; fi
    if [[ "$text" == *"$old"* ]]; then
      printf '%s\t%s\n' "$old" "$new"
      return 0
    fi
  done
  return 1
}

declare -A share=(
  [registers]=3 [scheduler]=3 [dma]=5 [gram]=3
  [cholesky]=4 [former]=4 [apply]=4 [demapper]=4
  [monitor]=2 [neumann]=2 [normalizer]=2
  [covariance]=4 [whiten]=3 [soft_mapper]=3
)
declare -A unit_test=(
  [registers]=unit-regs [scheduler]=unit-regs [dma]=unit-dma [gram]=unit-gram
  [cholesky]=unit-chol [former]=unit-former [apply]=unit-apply [demapper]=unit-demap
  [monitor]=unit-neumann [neumann]=unit-neumann [normalizer]=unit-normalizer
  [covariance]=unit-cov [whiten]=unit-whiten [soft_mapper]=unit-soft
)

[ -f "$table" ] || printf '# Deliberate test bugs: one-line faults planted in copies of the RTL\nid\tunit\tclass\tfile\tline\told\tnew\ttest\n' > "$table"
next_id=$(($(cut -f1 "$table" | grep -E '^[0-9]+$' | sort -n | tail -1) + 1))

units=("$@")
[ ${#units[@]} -gt 0 ] || units=(registers scheduler dma gram cholesky former apply demapper monitor neumann normalizer
  covariance whiten soft_mapper)

for unit in "${units[@]}"; do
  if grep -qP "^\d+\t$unit\t" "$table"; then
    continue
  fi
  wanted=${share[$unit]}
  for index in $(seq 1 "$wanted"); do
    if (( index % 2 )); then class=control; else class=data; fi
    picked=""
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      text=${rest#*:}
      if grep -qP "\t$file\t$line\t" "$table"; then continue; fi
      if operator=$(apply_operator "$text"); then
        old=${operator%%$'\t'*}
        new=${operator#*$'\t'}
        trimmed=$(sed -E 's/^\s+//' <<< "$text")
        picked="$file	$line	$trimmed	${trimmed/"$old"/"$new"}"
        break
      fi
    done < <(candidates "$unit" "$class" | shuf --random-source=<(random_source "$unit-$index"))
    if [ -n "$picked" ]; then
      printf '%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$picked" "${unit_test[$unit]}" >> "$table"
      next_id=$((next_id + 1))
    fi
  done
done
