#!/usr/bin/env bash
# Runs the rows of dv/mutants/mutants.tsv, each in its own copy of the tree
set -u

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
root=${MUTANT_BUILD:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
# Every copy links the one prebuilt Verilator run-time library
vlib_dir=$(realpath -m "${MUTANT_VLIB_DIR:-$root/vlib}")
limit=${MUTANT_TIMEOUT:-1800}
max_waived=2

field() {
  awk -F'\t' -v id="$1" -v col="$2" '$1 == id { print $col }' "$table"
}

# Unit test name of a row, from its make target
test_of() {
  field "$1" 8 | sed 's/^unit-//'
}

# Unmodified run of one unit test. MUTANT_BASELINE names the log folder of a
# make test run on the same tree, whose results are taken instead.
baseline() {
  local test=$1 rc
  mkdir -p "$root/base"
  if [ -n "${MUTANT_BASELINE:-}" ] && [ -f "$MUTANT_BASELINE/unit-$test.rc" ]; then
    rc=$(cat "$MUTANT_BASELINE/unit-$test.rc")
    cp "$MUTANT_BASELINE/unit-$test.log" "$root/base/$test.log"
  else
    timeout --kill-after=30 "$limit" make --no-print-directory "unit-$test" \
      BUILD="$root/base" VLIB_DIR="$vlib_dir" > "$root/base/$test.log" 2>&1
    rc=$?
  fi
  case $rc in
    0) echo pass ;;
    124 | 137) echo timeout ;;
    *) echo fail ;;
  esac > "$root/base/$test.result"
}

# Plants one mutant in a fresh copy and runs its test there
one() {
  local id=$1 file line old new test dir tree rc verdict detail
  file=$(field "$id" 3)
  line=$(field "$id" 4)
  old=$(field "$id" 6)
  new=$(field "$id" 7)
  test=$(test_of "$id")
  dir=$root/$id
  tree=$dir/tree
  rm -rf "$dir"
  mkdir -p "$tree"
  cp -r rtl dv Makefile "$tree/"

  if ! python3 - "$tree/$file" "$line" "$old" "$new" > "$dir/apply.log" 2>&1 << 'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
at = number - 1
if not (0 <= at < len(lines) and lines[at].strip() == old):
    # The line may have moved, but only an unambiguous match is taken
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        sys.exit(f"line gone: {old!r} not at line {number} and found {len(hits)} times")
    print(f"moved from line {number} to {hits[0] + 1}")
    at = hits[0]
indent = lines[at][:len(lines[at]) - len(lines[at].lstrip())]
lines[at] = indent + new
open(path, "w").write("\n".join(lines))
print(f"applied at line {at + 1}")
EOF
    verdict=NOBUILD
    detail="line gone"
  else
    ( cd "$tree" && timeout --kill-after=30 "$limit" make --no-print-directory "unit-$test" \
      BUILD=build VLIB_DIR="$vlib_dir" ) > "$dir/make.log" 2>&1
    rc=$?
    local run=$tree/build/unit/$test
    if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
      verdict=ERROR
      detail="wall-clock time-out after $limit s"
    elif [ ! -x "$run/Vtb" ]; then
      verdict=NOBUILD
      detail="build error, see $run/build.log"
    elif [ ! -f "$run/run.log" ]; then
      verdict=ERROR
      detail="$(tail -n 1 "$dir/make.log")"
    elif grep -q "^FAIL $test" "$run/run.log"; then
      verdict=KILLED
      detail="$(grep -m 1 "^FAIL $test" "$run/run.log")"
    elif grep -qE 'Assertion failed|^\[[0-9]+\] %(Error|Fatal)|^%(Error|Fatal)' "$run/run.log"; then
      verdict=KILLED
      detail="$(grep -m 1 -E 'Assertion failed|%(Error|Fatal)' "$run/run.log")"
    elif grep -q "^PASS $test\$" "$run/run.log" && [ "$rc" -eq 0 ]; then
      verdict=SURVIVED
      detail="PASS $test"
    else
      verdict=ERROR
      detail="no result line, exit code $rc"
    fi
  fi
  # Keep the logs, drop the objects
  if [ -d "$tree/build" ]; then
    find "$tree/build" -type f ! -name '*.log' -delete
  fi
  printf '%s\t%s\t%s\n' "$verdict" "$id" "$detail" > "$dir/result"
  echo "$verdict $id"
}

case "${1:-}" in
  --baseline) baseline "$2"; exit 0 ;;
  --one) one "$2"; exit 0 ;;
esac

record=0
if [ "${1:-}" = "--record" ]; then
  record=1
  shift
fi
if [ ! -f "$table" ]; then
  echo "mutants: no table $table"
  exit 1
fi
ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $1 }' "$table")
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: the table has no rows"
  exit 1
fi
mkdir -p "$root"
rm -rf "$root/base"

# Rows join only once their unit test passes unmodified
tests=$(for id in "${ids[@]}"; do test_of "$id"; done | sort -u)
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash "$0" --baseline {}
ready=()
notrun=()
for id in "${ids[@]}"; do
  test=$(test_of "$id")
  if [ -z "$test" ]; then
    echo "mutants: no row $id"
    exit 1
  fi
  if [ ! -f "dv/unit/$test/$test.f" ]; then
    mkdir -p "$root/$id"
    printf 'ERROR\t%s\tno unit test %s\n' "$id" "$test" > "$root/$id/result"
  elif [ "$(cat "$root/base/$test.result" 2>/dev/null)" = pass ]; then
    ready+=("$id")
  elif [ "$(cat "$root/base/$test.result" 2>/dev/null)" = timeout ]; then
    mkdir -p "$root/$id"
    printf 'ERROR\t%s\tunit-%s hit the wall-clock limit unmodified\n' "$id" "$test" > "$root/$id/result"
  else
    notrun+=("$id")
    rm -rf "${root:?}/$id"
  fi
done

printf '%s\n' "${ready[@]}" | grep . | xargs -P "$jobs" -I{} bash "$0" --one {} > /dev/null

killed=0 survived=0 waived=0 nobuild=0 errors=0
: > "$root/results.tsv"
for id in "${ids[@]}"; do
  if printf '%s\n' "${notrun[@]}" | grep -qx "$id"; then
    echo "NOTRUN $id ($(field "$id" 8) fails unmodified)"
    printf 'NOTRUN\t%s\t%s fails unmodified\n' "$id" "$(field "$id" 8)" >> "$root/results.tsv"
    continue
  fi
  if [ ! -f "$root/$id/result" ]; then
    printf 'ERROR\t%s\tno result\n' "$id" > "$root/$id/result"
  fi
  IFS=$'\t' read -r verdict _ detail < "$root/$id/result"
  cat "$root/$id/result" >> "$root/results.tsv"
  status=$(field "$id" 9)
  case $verdict in
    KILLED) killed=$((killed + 1)); echo "KILLED $id" ;;
    NOBUILD) nobuild=$((nobuild + 1)); echo "NOBUILD $id ($detail)" ;;
    SURVIVED)
      if [[ $status == waived* || $status == equivalent* ]]; then
        waived=$((waived + 1))
        echo "SURVIVED $id ($status)"
      else
        survived=$((survived + 1))
        echo "SURVIVED $id"
      fi
      ;;
    *) errors=$((errors + 1)); echo "ERROR $id ($detail)" ;;
  esac
done

if [ "$record" -eq 1 ]; then
  python3 - "$table" "$root/results.tsv" << 'EOF'
import sys
table, results = sys.argv[1], sys.argv[2]
names = {"KILLED": "killed", "SURVIVED": "survived", "NOBUILD": "nobuild",
         "NOTRUN": "not run", "ERROR": "error"}
found = {}
for line in open(results):
    verdict, row_id, detail = line.rstrip("\n").split("\t", 2)
    found[row_id] = names[verdict] if detail != "line gone" else "line gone"
out = []
for line in open(table).read().splitlines():
    cols = line.split("\t")
    if len(cols) == 9 and cols[0] in found:
        kept = cols[8].startswith(("waived", "equivalent")) and found[cols[0]] == "survived"
        cols[8] = cols[8] if kept else found[cols[0]]
    out.append("\t".join(cols))
open(table, "w").write("\n".join(out) + "\n")
EOF
fi

echo "mutants: $killed killed, $survived survived, $waived survived but waived or equivalent," \
  "$nobuild not built, $errors errors, ${#notrun[@]} not run"
all_waived=$(awk -F'\t' '$9 ~ /^waived/' "$table" | wc -l)
if [ "$all_waived" -gt "$max_waived" ]; then
  echo "mutants: $all_waived rows waived, at most $max_waived allowed"
  exit 1
fi
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
