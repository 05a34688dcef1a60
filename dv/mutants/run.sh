#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
[[ $# -ge 1 ]] || { echo "usage: run.sh BUILD_DIR [ID ...]"; exit 2; }
build=$(realpath -m "$1")
shift
table=dv/mutants/table.tsv
[[ -s $table ]] || { echo "mutant table missing or empty"; exit 1; }
mkdir -p "$build"

killed=0
survived=0
broken=0
waived=0
while IFS=$'\t' read -r id file old new test_name; do
  [[ -z $id || $id == \#* ]] && continue
  if (($# > 0)) && [[ " $* " != *" $id "* ]]; then continue; fi
  if grep -q "^$id	" dv/mutants/waivers.tsv 2>/dev/null; then
    echo "$id waived"
    waived=$((waived + 1))
    continue
  fi

  # MUTATED COPY
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv Makefile "$copy"/
  if ! python3 - "$copy/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().split('\n')
hits = [i for i, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(1)
lines[hits[0]] = new
open(path, 'w').write('\n'.join(lines))
PY
  then
    echo "$id line gone or not unique in $file"
    broken=$((broken + 1))
    continue
  fi

  # RUN ITS TEST
  log=$copy/run.log
  (cd "$copy" && bash dv/run_tests.sh "$copy/build" "$test_name") >"$log" 2>&1
  status=$?
  if grep -q "^BUILD FAILED" "$log"; then
    echo "$id build error (not a kill)"
    broken=$((broken + 1))
  elif ((status != 0)) && grep -q "^TEST $test_name FAIL" "$log"; then
    echo "$id killed by $test_name"
    killed=$((killed + 1))
  else
    echo "$id SURVIVED $test_name"
    survived=$((survived + 1))
  fi
done <"$table"

echo "mutants: $killed killed, $survived survived, $waived waived, $broken not built"
((survived == 0 && broken == 0))
