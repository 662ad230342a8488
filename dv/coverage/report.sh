#!/usr/bin/env bash
# merges the coverage data of every test and checks rtl/ against the coverage targets
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-build}
data=$build/coverage
exclusions=dv/coverage/exclusions.txt
known=dv/coverage/known_misses.txt
target=90
errors=()

# data file of every test
tests=()
for dir in dv/unit/*/; do
  tests+=("unit-$(basename "$dir")")
done
if [ -f dv/tb/tests.txt ]; then
  while read -r name; do
    [ -n "$name" ] && tests+=("tb-$name")
  done < <(grep -v '^#' dv/tb/tests.txt)
fi

inputs=()
missing=()
for test in "${tests[@]}"; do
  if [ -s "$data/$test.dat" ]; then
    inputs+=("$data/$test.dat")
  else
    missing+=("$test")
  fi
done

if ! command -v verilator_coverage > /dev/null; then
  echo "FAIL  verilator_coverage is not installed"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ ${#inputs[@]} -eq 0 ]; then
  echo "FAIL  no coverage data in $data, run make test COVERAGE=1 first"
  echo "0 passed, 1 failed"
  exit 1
fi

# merge
rm -rf "$data/annotate"
if ! verilator_coverage --write "$data/merged.dat" "${inputs[@]}" > "$data/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$data/merged.info" "$data/merged.dat" >> "$data/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$data/annotate" "$data/merged.dat" >> "$data/merge.log" 2>&1; then
  cat "$data/merge.log"
  echo "FAIL  verilator_coverage could not merge the data"
  echo "0 passed, 1 failed"
  exit 1
fi

# excluded line ranges, each checked against the first line of its range
ranges=$data/excluded_ranges.txt
: > "$ranges"
if [ -f "$exclusions" ]; then
  while IFS=$'\t' read -r file lines text reason; do
    [[ $file =~ ^# ]] && continue
    [ -z "$file" ] && continue
    if [ "$lines" = all ] && [ -n "$reason" ] && [ -f "$file" ]; then
      printf '%s\t%s\t%s\n' "$file" 1 999999 >> "$ranges"
      continue
    fi
    if ! [[ $lines =~ ^([0-9]+)-([0-9]+)$ ]] || [ -z "$reason" ] || [ ! -f "$file" ]; then
      errors+=("unparsed exclusion: $file $lines")
      continue
    fi
    first=${BASH_REMATCH[1]}
    last=${BASH_REMATCH[2]}
    found=$(sed -n "${first}p" "$file" | sed 's/^[[:space:]]*//')
    if [ "$found" != "$text" ]; then
      errors+=("stale exclusion: $file line $first is no longer '$text'")
      continue
    fi
    printf '%s\t%s\t%s\n' "$file" "$first" "$last" >> "$ranges"
  done < "$exclusions"
else
  errors+=("no exclusion file $exclusions")
fi

# files turned off in the Verilator configuration, each needing a whole-file exclusion
declare -A file_reason turned_off
while IFS=$'\t' read -r file lines text reason; do
  [[ $file =~ ^# ]] && continue
  [ "$lines" = all ] && [ -n "$reason" ] && file_reason[$file]=$reason
done < <(cat "$exclusions" 2> /dev/null)
while read -r file; do
  [ -f "$file" ] || errors+=("coverage.vlt turns off $file, which does not exist")
  [ -n "${file_reason[$file]:-}" ] ||
    errors+=("coverage.vlt turns off $file without a whole-file row in $exclusions")
  turned_off[$file]=1
done < <(sed -n -E 's/^[[:space:]]*coverage_off[[:space:]]+-file[[:space:]]+"(rtl\/[^"*]+)".*/\1/p' \
  dv/coverage/coverage.vlt)
for file in "${!file_reason[@]}"; do
  [ -n "${turned_off[$file]:-}" ] ||
    errors+=("$exclusions excludes all of $file, but coverage.vlt does not turn it off")
done

# cover points of the RTL, of the top-level testbench and of the formal checkers bound in simulation.
# The formal tops (*_formal.sv) are built only by the proofs, whose cover jobs check their covers.
declared=$data/declared_covers.txt
bound_checkers=$(ls dv/formal/*.sv | grep -v '_formal\.sv$')
perl -0777 -ne '
  while (/(?:\bGCT_COVER|\bGCT_FORMAL_COVER)\(\s*(\w+)|(?:^|;|\n)[ \t]*(\w+)[ \t\n]*:[ \t\n]*cover[ \t\n]+property/g) {
    my $name = defined $1 ? $1 : $2;
    my $line = 1 + (substr($_, 0, $-[0]) =~ tr/\n//);
    $line++ if substr($_, $-[0], 1) eq "\n";
    print "$ARGV\t$line\t$name\n";
  }
' rtl/*.sv dv/tb/*.sv dv/tb/*.svh $bound_checkers > "$declared"

# one point a source position, hit when any instance in any test hit it
summary=$data/summary.txt
awk -v ranges="$ranges" -v declared="$declared" '
  BEGIN {
    quote = "\047"
    FS = "\t"
    while ((getline line < ranges) > 0) {
      split(line, r, "\t")
      nranges++
      range_file[nranges] = r[1]; range_first[nranges] = r[2]; range_last[nranges] = r[3]
    }
    while ((getline line < declared) > 0) {
      split(line, d, "\t")
      cover_line[d[1] SUBSEP d[3]] = d[2]
      cover_order[++ncovers] = d[1] SUBSEP d[3]
    }
    FS = " "
  }
  NR == 1 && /^# SystemC::Coverage-3$/ { next }
  {
    if (substr($0, 1, 3) != "C " quote || !match($0, quote " [0-9]+$")) {
      print "unparsed\t" NR
      next
    }
    key = substr($0, 4, RSTART - 4)
    count = substr($0, RSTART + 2) + 0
    delete field
    n = split(key, pairs, "\001")
    for (i = 1; i <= n; i++) {
      split(pairs[i], kv, "\002")
      field[kv[1]] = kv[2]
    }
    file = field["f"]
    type = field["t"]
    if (type == "user" && (substr(file, 1, 10) == "dv/formal/" || substr(file, 1, 6) == "dv/tb/")) {
      id = file SUBSEP field["o"]
      cover_count[id] += count
      next
    }
    if (substr(file, 1, 4) != "rtl/") next
    if (type == "user") {
      id = file SUBSEP field["o"]
      cover_count[id] += count
      next
    }
    if (type != "line" && type != "branch") next
    excluded = 0
    for (i = 1; i <= nranges; i++) {
      if (file == range_file[i] && field["l"] >= range_first[i] + 0 && field["l"] <= range_last[i] + 0) {
        excluded = 1
      }
    }
    if (excluded) next
    id = file SUBSEP field["l"] SUBSEP field["n"] SUBSEP type SUBSEP field["o"]
    if (!(id in point_hit)) {
      point_hit[id] = 0
      total[file SUBSEP type]++
      files[file] = 1
    }
    if (count > 0 && !point_hit[id]) {
      point_hit[id] = 1
      hit[file SUBSEP type]++
    }
  }
  END {
    for (file in files) {
      printf "file\t%s\t%d\t%d\t%d\t%d\n", file, hit[file SUBSEP "line"], total[file SUBSEP "line"],
        hit[file SUBSEP "branch"], total[file SUBSEP "branch"]
    }
    for (i = 1; i <= ncovers; i++) {
      id = cover_order[i]
      split(id, part, SUBSEP)
      state = !(id in cover_count) ? "unbuilt" : (cover_count[id] > 0 ? "hit" : "unhit")
      printf "cover\t%s\t%s\t%s\t%s\t%d\n", part[1], cover_line[id], part[2], state, cover_count[id]
    }
    for (id in cover_count) {
      if (!(id in cover_line)) {
        split(id, part, SUBSEP)
        printf "cover\t%s\t0\t%s\t%s\t%d\n", part[1], part[2], (cover_count[id] > 0 ? "hit" : "unhit"),
          cover_count[id]
      }
    }
  }
' "$data/merged.dat" > "$summary.unsorted" || errors+=("awk failed on $data/merged.dat")
sort "$summary.unsorted" > "$summary"

while IFS=$'\t' read -r kind where; do
  errors+=("unparsed line $where of $data/merged.dat")
done < <(grep '^unparsed' "$summary")

# known misses
declare -A known_reason
if [ -f "$known" ]; then
  while IFS=$'\t' read -r kind name reason; do
    [[ $kind =~ ^# ]] && continue
    [ -z "$kind" ] && continue
    if ! [[ $kind =~ ^(line|branch|cover|data)$ ]] || [ -z "$name" ] || [ -z "$reason" ]; then
      errors+=("unparsed known miss: $kind $name")
      continue
    fi
    known_reason["$kind $name"]=$reason
  done < "$known"
fi

passed=0
failed=0
known_count=0
declare -A used grouped

# one target, met when its condition is true
check() {
  local key=$1 met=$2 text=$3
  if [ "$met" = 1 ]; then
    passed=$((passed + 1))
  elif [ -n "${known_reason[$key]:-}" ]; then
    known_count=$((known_count + 1))
    used["$key"]=1
    echo "KNOWN $text: ${known_reason[$key]}"
  else
    failed=$((failed + 1))
    echo "FAIL  $text"
  fi
}

percent() {
  local hits=$1 points=$2
  if [ "$points" -eq 0 ]; then
    echo "-"
  else
    awk -v h="$hits" -v p="$points" 'BEGIN { printf "%.1f%% (%d/%d)", 100 * h / p, h, p }'
  fi
}

# per file, per group and in total
declare -A line_hit line_total branch_hit branch_total
while IFS=$'\t' read -r kind file lh lp bh bp; do
  line_hit[$file]=$lh
  line_total[$file]=$lp
  branch_hit[$file]=$bh
  branch_total[$file]=$bp
done < <(grep '^file' "$summary")

row() {
  printf '%-36s %-22s %s\n' "$1" "$(percent "$2" "$3")" "$(percent "$4" "$5")"
}

misses=()
row_file() {
  local file=$1 metric h p
  if [ -n "${file_reason[$file]:-}" ]; then
    printf '%-36s %s\n' "$file" "excluded: ${file_reason[$file]}"
    return
  fi
  if [ -z "${line_total[$file]:-}" ]; then
    printf '%-36s %s\n' "$file" "no points"
    return
  fi
  row "$file" "${line_hit[$file]}" "${line_total[$file]}" "${branch_hit[$file]}" "${branch_total[$file]}"
  for metric in line branch; do
    if [ $metric = line ]; then
      h=${line_hit[$file]} p=${line_total[$file]}
    else
      h=${branch_hit[$file]} p=${branch_total[$file]}
    fi
    [ "$p" -eq 0 ] && continue
    misses+=("$metric $file|$((h * 100 >= target * p ? 1 : 0))|$metric coverage of $file $(percent "$h" "$p") below $target%")
  done
}

printf '%-36s %-22s %s\n' file line branch
for file in rtl/*.sv; do
  row_file "$file"
done
line_hits=0
line_points=0
branch_hits=0
branch_points=0
for file in "${!line_total[@]}"; do
  [ -f "$file" ] || errors+=("coverage points in $file, which is not in rtl/")
  line_hits=$((line_hits + line_hit[$file]))
  line_points=$((line_points + line_total[$file]))
  branch_hits=$((branch_hits + branch_hit[$file]))
  branch_points=$((branch_points + branch_total[$file]))
done
echo

printf '%-36s %-22s %s\n' group line branch
while IFS=$'\t' read -r group names; do
  [[ $group =~ ^# ]] && continue
  [ -z "$group" ] && continue
  lh=0 lp=0 bh=0 bp=0
  for name in $names; do
    file=rtl/$name
    [ -f "$file" ] || errors+=("group $group names $file, which does not exist")
    grouped[$file]=1
    lh=$((lh + ${line_hit[$file]:-0}))
    lp=$((lp + ${line_total[$file]:-0}))
    bh=$((bh + ${branch_hit[$file]:-0}))
    bp=$((bp + ${branch_total[$file]:-0}))
  done
  row "$group" $lh $lp $bh $bp
done < dv/coverage/groups.txt
for file in rtl/*.sv; do
  [ -n "${grouped[$file]:-}" ] || errors+=("$file is in no group of dv/coverage/groups.txt")
done
row total $line_hits $line_points $branch_hits $branch_points
echo

while IFS=$'\t' read -r kind file line name state count; do
  printf 'cover %-8s %s:%s %s (%d)\n' "$state" "$file" "$line" "$name" "$count"
done < <(grep '^cover' "$summary")
echo

for entry in "${misses[@]}"; do
  IFS='|' read -r key met text <<< "$entry"
  check "$key" "$met" "$text"
done
for metric in line branch; do
  if [ $metric = line ]; then h=$line_hits p=$line_points; else h=$branch_hits p=$branch_points; fi
  if [ "$p" -eq 0 ]; then
    failed=$((failed + 1))
    echo "FAIL  no $metric points in rtl/"
    continue
  fi
  check "$metric total" $((h * 100 >= target * p ? 1 : 0)) \
    "$metric coverage of rtl/ $(percent "$h" "$p") below $target%"
done
while IFS=$'\t' read -r kind file line name state count; do
  check "cover $name" $([ "$state" = hit ] && echo 1 || echo 0) "cover point $name ($file:$line) $state"
done < <(grep '^cover' "$summary")
for test in "${missing[@]}"; do
  check "data $test" 0 "no coverage data from $test"
done

for error in "${errors[@]}"; do
  failed=$((failed + 1))
  echo "FAIL  $error"
done
for key in "${!known_reason[@]}"; do
  [ -z "${used[$key]:-}" ] && echo "NOTE  known miss '$key' is met now and can be removed from $known"
done

echo "$known_count missed as listed in the known misses"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
