#!/usr/bin/env bash
# Runs make targets in parallel and prints their result lines and a tally
jobs=${TEST_JOBS:-$(nproc)}
logs=${TEST_LOGS:-build/test-logs}
mkdir -p "$logs"
# Known failures count as failed but do not fail the run
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')

run() {
  printf '%s\n' "$@" | grep . | xargs -P "$jobs" -I{} sh -c \
    'make --no-print-directory {} > "$1/{}.log" 2>&1; echo $? > "$1/{}.rc"' _ "$logs"
}

# TEST_BUILD builds tb_top while the other targets run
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
