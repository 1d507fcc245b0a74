#!/usr/bin/env bash
# Runs the make targets named on the command line, several at a time, and
# prints each one's result line in order and then the tally. Targets listed
# in dv/known_failures.txt still run and count as failed, but do not fail the
# run; each is in the README's known issues.
#
# With TEST_BUILD set, that command builds the top-level binary in the
# background while the other targets run, and the top-* targets start once it
# is done. If it fails, every top-* target fails without a second build.
jobs=${TEST_JOBS:-$(nproc)}
logs=${TEST_LOGS:-build/test-logs}
mkdir -p "$logs"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')

run() {
  printf '%s\n' "$@" | grep . | xargs -P "$jobs" -I{} sh -c \
    'make --no-print-directory {} > "$1/{}.log" 2>&1; echo $? > "$1/{}.rc"' _ "$logs"
}

if [ -n "${TEST_BUILD:-}" ]; then
  others=()
  tops=()
  for target in "$@"; do
    case $target in
      top-*) tops+=("$target") ;;
      *) others+=("$target") ;;
    esac
  done
  $TEST_BUILD > "$logs/top-build.log" 2>&1 &
  build=$!
  run "${others[@]}"
  if wait "$build"; then
    run "${tops[@]}"
  else
    for target in "${tops[@]}"; do
      echo "FAIL ${target#top-}: build of tb_top (see $logs/top-build.log)" > "$logs/$target.log"
      echo 1 > "$logs/$target.rc"
    done
  fi
else
  run "$@"
fi

pass=0
fail=0
unexpected=0
for target in "$@"; do
  grep -E '^(PASS|FAIL) ' "$logs/$target.log" || echo "FAIL $target: no result line"
  if [ "$(cat "$logs/$target.rc" 2>/dev/null)" = "0" ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    if grep -qx "$target" <<< "$known"; then
      echo "known failure: $target"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "test: $pass passed, $fail failed"
[ "$unexpected" -eq 0 ]
