#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
usage() {
  echo "usage: draw.sh [-f FILE] [-m REGEX] UNIT COUNT TEST [SEED]"
  exit 2
}

# -f and -m narrow the draw to one file of the unit and to lines matching a
# pattern, for rows on logic that the earlier draws never reached.
only_file=
only_match=
while getopts "f:m:" option; do
  case $option in
    f) only_file=$OPTARG ;;
    m) only_match=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[[ $# -ge 3 ]] || usage
unit=$1
count=$2
test_name=$3
seed=${4:-lhn-$unit}
table=dv/mutants/table.tsv
[[ -d rtl/$unit ]] || { echo "no RTL folder for unit $unit"; exit 2; }
sources=(rtl/"$unit"/*.sv)
if [[ -n $only_file ]]; then
  [[ $only_file == rtl/$unit/*.sv && -f $only_file ]] || { echo "no file $only_file in unit $unit"; exit 2; }
  sources=("$only_file")
fi

# OPERATORS (old, new), first match on the line wins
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

# A statement counts as control when it is a condition or when the signal it
# assigns is a handshake, state flag, counter, credit, grant or decode, judged
# by the words of its name. Everything else (payload, line, masks, pointers,
# error fields) is data.
control_words='valid|ready|credit|credits|count|busy|done|grant|pop|push|empty|full|running|turn'
control_words+='|second|inflight|space|urgent|eligible|accept|send|fetch|active|tail|rise|given|owed'
control_words+='|held|reads|writes|retire|take|ok|finish|pending|init|sweep|needed|unexpected|twice'
control_words+='|lost|capture|clear|rotate|wakes|free|hit|here|en|we|req|irq|setup|write|mapped'
control_words+='|writable|pslverr|overflow|start|priority|wake|stall|advance|fetched'

classify() {
  local text=$1 target leaf
  if [[ $text =~ ^[[:space:]]*(end[[:space:]]+)?(else[[:space:]]+)?(if|case)[[:space:]]*\( ]]; then
    echo control
    return
  fi
  if [[ $text =~ ^[[:space:]]*\.([a-z_0-9]+)[[:space:]]*\( ]]; then
    target=${BASH_REMATCH[1]}
  else
    target=${text%%<=*}
    [[ $target == "$text" ]] && target=${text%%=*}
  fi
  target=${target//assign/}
  target=${target%%[*}
  leaf=${target##*.}
  leaf=${leaf//[[:space:]]/}
  if [[ _${leaf}_ =~ _($control_words)_ || $leaf =~ (valid|ready)$ ]]; then
    echo control
  else
    echo data
  fi
}

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# CANDIDATE LINES
# Logic statements only: no comments, declarations, assertions, loop headers,
# generate blocks, reset conditions, trailing comments or lines that occur
# twice in their file (run.sh finds the line by its text).
mapfile -t shuffled < <(
  grep -nH -E "(==|!=|&&|\|\||1'b[01]| < | \+ | - | & | \| |~|!)" "${sources[@]}" |
    grep -v -E '_chk\.sv:|_bind\.sv:' |
    grep -E -- "${only_match:-.}" |
    grep -v -E ':[0-9]+:\s*(//|logic|localparam|parameter|input|output|assert|assume|cover|`|for\b|if \(!rst_n\))' |
    grep -v -E 'begin\s*:\s*g_|//|	' |
    shuf --random-source=<(random_source "$seed")
)

touch "$table"
if ! grep -q '^#' "$table"; then
  {
    echo '# Deliberate test bugs: run.sh applies each row to a copy of the RTL, never to the design.'
    printf '# id\tfile\told\tnew\ttest\tclass\tnote\n'
  } >"$table"
fi

rows=$(grep -c -v '^#' "$table" || true)
control_rows=$(awk -F'\t' '!/^#/ && $6 == "control"' "$table" | wc -l)
last=$(awk -F'\t' '!/^#/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table")

# Keep control rows at half of the table, rounded up.
want_control=$(((rows + count + 1) / 2 - control_rows))
((want_control < 0)) && want_control=0
((want_control > count)) && want_control=$count
want_data=$((count - want_control))

# DRAW
# The first pass keeps to the control and data quotas. Where a unit has too
# few lines of one class, the second pass fills up from the other.
added=0
added_control=0
for pass in quota fill; do
  for entry in "${shuffled[@]}"; do
    ((added < count)) || break
    file=${entry%%:*}
    rest=${entry#*:}
    text=${rest#*:}
    [[ $(grep -cxF -- "$text" "$file") == 1 ]] || continue
    grep -qF -- "	$file	$text	" "$table" && continue

    class=$(classify "$text")
    if [[ $pass == quota && $class == control ]]; then
      ((want_control > 0)) || continue
    elif [[ $pass == quota ]]; then
      ((want_data > 0)) || continue
    fi

    for pair in "${operators[@]}"; do
      old=${pair%%@*}
      new=${pair#*@}
      if [[ $text == *"$old"* ]]; then
        mutated=${text/"$old"/"$new"}
        last=$((last + 1))
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t\n' "$last" "$file" "$text" "$mutated" "$test_name" "$class" >>"$table"
        added=$((added + 1))
        if [[ $class == control ]]; then
          added_control=$((added_control + 1))
          want_control=$((want_control - 1))
        else
          want_data=$((want_data - 1))
        fi
        break
      fi
    done
  done
done

echo "added $added rows for $unit ($added_control control, $((added - added_control)) data)"
((added == count))
