#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
[[ $# -ge 3 ]] || { echo "usage: draw.sh UNIT COUNT TEST [SEED]"; exit 2; }
unit=$1
count=$2
test_name=$3
seed=${4:-lhn-$unit}
table=dv/mutants/table.tsv

# OPERATORS (old, new)
operators=(
  '==@!='
  '!=@=='
  '&&@||'
  '||@&&'
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' < @ <= '
  ' + @ - '
  ' - @ + '
  ' & @ | '
  ' | @ & '
  '~@'
  '!@'
)

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# candidate lines: logic statements, not comments, declarations or assertions
mapfile -t candidates < <(
  grep -nH -E "(==|!=|&&|\|\||1'b[01]| < | \+ | - | & | \| |~|!)" rtl/"$unit"/*.sv |
    grep -v -E '_chk\.sv:|_bind\.sv:' |
    grep -v -E ':[0-9]+:\s*(//|logic|localparam|parameter|input|output|assert|assume|cover|`)' |
    shuf --random-source=<(random_source "$seed")
)

touch "$table"
next=$(($(grep -c . "$table" || true) + 1))
added=0
for entry in "${candidates[@]}"; do
  ((added < count)) || break
  file=${entry%%:*}
  rest=${entry#*:}
  text=${rest#*:}
  grep -qF -- "$file	$text	" "$table" && continue
  for pair in "${operators[@]}"; do
    old=${pair%%@*}
    new=${pair#*@}
    if [[ $text == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      printf 'M%02d\t%s\t%s\t%s\t%s\n' "$next" "$file" "$text" "$mutated" "$test_name" >>"$table"
      next=$((next + 1))
      added=$((added + 1))
      break
    fi
  done
done
echo "added $added rows for $unit"
