#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
[[ $# -eq 3 ]] || { echo "usage: coverage.sh BUILD_DIR UNIT_DIR TEST_DIR"; exit 2; }
build=$(realpath -m "$1")
unit_dir=$(realpath -m "$2")
test_dir=$(realpath -m "$3")
mkdir -p "$build"
bound=${LHN_COVERAGE_BOUND:-90}
units=(atomic common databuf filter hazard ingress ioport maint memport regs snoop top tracker)
status=0
start=$SECONDS

# RESULTS OF THE TEST RUN
# make test leaves the instrumented unit and top-level runs in UNIT_DIR and
# TEST_DIR. Their results must be complete, instrumented and taken on the
# sources in front of us, or the figures would describe something else.
digest=$(bash dv/source_digest.sh .)
for results in "$unit_dir/results.txt" "$test_dir/results.txt"; do
  if [[ ! -s $results ]]; then
    echo "coverage: $results is missing, run make test first"
    exit 1
  fi
  if ! grep -qx "sources $digest" "$results" || ! grep -qx "coverage 1" "$results"; then
    echo "coverage: $results is not from an instrumented run of these sources"
    exit 1
  fi
done
if ! grep -qx "selection all" "$unit_dir/results.txt"; then
  echo "coverage: $unit_dir/results.txt does not cover every unit bench"
  exit 1
fi
list_names=$(grep -v '^\s*#' dv/tests/cases/testlist | awk 'NF { print $1 }' | sort)
if [[ $(awk '$1 ~ /^(PASS|KNOWN|FAIL)$/ { print $2 }' "$test_dir/results.txt" | sort) != "$list_names" ]]; then
  echo "coverage: $test_dir/results.txt does not cover the whole top-level list"
  exit 1
fi
unit_passed=$(grep -c '^PASS unit_' "$unit_dir/results.txt")
unit_failed=$(grep -c '^FAIL ' "$unit_dir/results.txt")
top_passed=$(grep -c '^PASS ' "$test_dir/results.txt")
top_known=$(grep -c '^KNOWN ' "$test_dir/results.txt")
top_failed=$(grep -c '^FAIL ' "$test_dir/results.txt")
echo "unit tests: $unit_passed passed, $unit_failed failed"
echo "top-level tests: $top_passed passed, $top_failed failed, $top_known known failures"
if ((unit_failed != 0 || top_failed != 0)); then
  echo "coverage: a test failed, see make test"
  status=1
fi

# DATA FILES OF PASSING TESTS
# A passing test without its data file fails the run, because its points
# would silently count as missed.
dats=()
while read -r name; do
  [[ -d $unit_dir/$name/obj ]] || continue # the C model's self-test has no RTL
  file=$unit_dir/$name/coverage.dat
  if [[ -s $file ]]; then dats+=("$file"); else echo "coverage: no data file for $name"; status=1; fi
done < <(sed -n 's/^PASS \(unit_[a-z0-9_]*\)$/\1/p' "$unit_dir/results.txt")
while read -r name; do
  file=$test_dir/cov/$name.dat
  if [[ -s $file ]]; then dats+=("$file"); else echo "coverage: no data file for $name"; status=1; fi
done < <(sed -n 's/^PASS \([A-Za-z0-9_]*\)$/\1/p' "$test_dir/results.txt")
if ((${#dats[@]} == 0)); then
  echo "coverage: no data files"
  exit 1
fi

# MERGE
# Points are merged per source line over all instances and benches: the
# hierarchy is dropped from every key, and the page keeps only its type. Line
# and branch points are kept for RTL files only, while cover statements and
# covergroups keep their points wherever they are written.
# The line ranges of dv/coverage.vlt are also dropped here, so that data files
# written before an exclusion was added give the same figures.
mkdir -p "$build/merge"
rm -f "$build"/merge/*.dat
sed -nE 's/^coverage_off -file "\*?([^"]*)" -lines ([0-9]+)-([0-9]+).*/\1 \2 \3/p' dv/coverage.vlt \
  >"$build/merge/ranges.txt"
index=0
for file in "${dats[@]}"; do
  index=$((index + 1))
  awk -v keep='^rtl/' -v skip='_(chk|bind)\\.sv$' -v ranges="$build/merge/ranges.txt" '
    BEGIN {
      FS = "\001"; OFS = "\001"
      while ((getline entry < ranges) > 0) { split(entry, part, " "); path[++r] = part[1]; low[r] = part[2]; high[r] = part[3] }
    }
    /^C / {
      key = $0; sub(/^C \047/, "", key); count = key; sub(/\047 [0-9]+$/, "", key)
      sub(/.*\047 /, "", count)
      n = split(key, field, "\001")
      out = ""; file = ""; type = ""
      for (i = 1; i <= n; i++) {
        if (field[i] == "") continue
        split(field[i], pair, "\002")
        if (pair[1] == "h") continue
        if (pair[1] == "page") sub(/\/.*/, "", field[i])
        if (pair[1] == "f") file = pair[2]
        if (pair[1] == "t") type = pair[2]
        if (pair[1] == "l") line = pair[2] + 0
        out = out "\001" field[i]
      }
      if ((type == "line" || type == "branch") && (file !~ keep || file ~ skip)) next
      for (i = 1; i <= r; i++) {
        tail = substr(file, length(file) - length(path[i]) + 1)
        if (tail == path[i] && line >= low[i] && line <= high[i]) next
      }
      printf "C \047%s\047 %s\n", out, count
      next
    }
    { print }
  ' "$file" >"$build/merge/$index.dat"
done
if ! verilator_coverage --write "$build/merged.dat" "$build"/merge/*.dat >"$build/merge.log" 2>&1; then
  cat "$build/merge.log"
  echo "coverage: verilator_coverage could not merge the data files"
  exit 1
fi

# FIGURES
# verilator_coverage gives each figure. A unit's figure is taken from the
# merged file cut down to the unit's folder.
summary() {
  local file=$1 type=$2 line
  line=$(verilator_coverage --filter-type "$type" "$file" 2>/dev/null | grep -E "^ +$type +:")
  [[ -n $line ]] || { echo "no points"; return 1; }
  echo "$line" | sed -E 's/^ +[a-z]+ +: +//; s/\( +/(/; s/ +\)/)/'
}
percent() { echo "$1" | sed -E 's/%.*//'; }

echo "line and branch coverage, $((${#dats[@]})) data files merged, exclusions in dv/coverage.vlt:"
printf '  %-13s %-24s %s\n' unit line branch
for unit in "${units[@]}"; do
  grep -E "^#|"$'\001'"f"$'\002'"rtl/$unit/" "$build/merged.dat" >"$build/merge/unit_$unit.dat"
  printf '  %-13s %-24s %s\n' "rtl/$unit" "$(summary "$build/merge/unit_$unit.dat" line)" \
    "$(summary "$build/merge/unit_$unit.dat" branch)"
done
slice_line=$(summary "$build/merged.dat" line) || status=1
slice_branch=$(summary "$build/merged.dat" branch) || status=1
printf '  %-13s %-24s %s\n' slice "$slice_line" "$slice_branch"
for figure in "$slice_line" "$slice_branch"; do
  value=$(percent "$figure")
  if ! [[ $value =~ ^[0-9.]+$ ]] || awk -v v="$value" -v b="$bound" 'BEGIN { exit !(v < b) }'; then
    echo "coverage: slice figure $figure is below $bound%"
    status=1
  fi
done

# ANNOTATION
# Lines with a point that no test reached are marked % or ~ in the copies,
# which start one line below the source.
rm -rf "$build/annotate"
verilator_coverage --annotate "$build/annotate" --annotate-min 1 "$build/merged.dat" >/dev/null 2>&1 ||
  { echo "coverage: annotation failed"; status=1; }
for file in "$build"/annotate/*.sv; do
  [[ -e $file ]] || continue
  awk -v name="${file##*/}" '
    /^[%~][0-9]+ / {
      line = NR - 1
      if (line == last + 1) { last = line; next }
      flush(); first = line; last = line; next
    }
    function flush() { if (first) ranges = ranges (ranges ? "," : "") (first == last ? first : first "-" last) }
    END { flush(); if (ranges) print name ": " ranges }' "$file"
done >"$build/missed.txt"
echo "annotated sources with the missed points marked: $build/annotate"
echo "lines with a missed point, per file: $build/missed.txt"

# HOME MODEL COVER POINTS
# Summed over every passing top-level test. A point at zero must be named in
# the verification document with its reason.
echo "home model cover points over the top-level tests (hits):"
: >"$build/home_cover.txt"
logs=()
while read -r name; do logs+=("$test_dir/logs/$name.log"); done < \
  <(sed -n 's/^PASS \([A-Za-z0-9_]*\)$/\1/p' "$test_dir/results.txt")
((${#logs[@]})) && cat "${logs[@]}" | awk '/^LHN-HOME cover [^:]/ {
    name = substr($0, 16, 44); sub(/ +$/, "", name)
    if (!(name in hits)) order[n++] = name
    hits[name] += $NF
  }
  END { for (i = 0; i < n; i++) printf "  %-44s %d\n", order[i], hits[order[i]] }' >"$build/home_cover.txt"
cat "$build/home_cover.txt"
if [[ ! -s $build/home_cover.txt ]]; then
  echo "coverage: no home model cover points in the logs"
  status=1
fi
while read -r name; do
  if ! awk -v want="* $name. " 'index($0, want) == 1 { found = 1 } END { exit !found }' doc/verification.rst; then
    echo "coverage: home model point \"$name\" stays at zero and doc/verification.rst gives no reason"
    status=1
  fi
done < <(awk '$NF == 0 { name = substr($0, 3, 44); sub(/ +$/, "", name); print name }' "$build/home_cover.txt")

# SYSTEMVERILOG COVER POINTS
# Cover statements and covergroup bins, read from the merged data file.
echo "SystemVerilog cover statements and covergroup bins (hits):"
awk 'BEGIN { FS = "\001" }
  /^C / {
    count = $0; sub(/.*\047 /, "", count)
    key = $0; sub(/\047 [0-9]+$/, "", key)
    n = split(key, field, "\001")
    file = ""; line = ""; type = ""; label = ""; bin = ""
    for (i = 1; i <= n; i++) {
      split(field[i], pair, "\002")
      if (pair[1] == "f") file = pair[2]
      if (pair[1] == "l") line = pair[2]
      if (pair[1] == "t") type = pair[2]
      if (pair[1] == "o") label = " " pair[2]
      if (pair[1] == "bin") bin = " bin " pair[2]
    }
    if (type == "user" || type == "covergroup") { printf "  %-60s %d\n", file ":" line label bin, count; points++ }
  }
  END { if (points == 0) print "  none" }' "$build/merged.dat" | sort >"$build/sv_cover.txt"
cat "$build/sv_cover.txt"
while read -r place label _; do
  if ! grep -qF "$label" doc/verification.rst; then
    echo "coverage: cover point $place $label stays at zero and doc/verification.rst gives no reason"
    status=1
  fi
done < <(awk '$NF == 0 && NF >= 3' "$build/sv_cover.txt")

echo "coverage merge and report: $((SECONDS - start)) s"
exit "$status"
