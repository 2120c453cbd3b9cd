#!/usr/bin/env bash
# run every line of the given test lists in parallel and print one tally line
# list line: <name> <known|long|-> <command ...>; a known issue runs for at most KNOWN_TIMEOUT
# seconds, and a long test starts early, so that it does not end the run alone, with LONG_TIMEOUT
set -u
jobs=${JOBS:-2}
logdir=${LOGDIR:-build/test/logs}
limit=${TEST_TIMEOUT:-1800}
known_limit=${KNOWN_TIMEOUT:-600}
long_limit=${LONG_TIMEOUT:-2700}
mkdir -p "$logdir"
rm -f "$logdir"/*.log "$logdir"/*.status

run_one() {
  local name=$1 known=$2
  shift 2
  local log="$LOGDIR/$name.log"
  local start=$SECONDS
  local seconds=$TEST_TIMEOUT
  [ "$known" = known ] && seconds=$KNOWN_TIMEOUT
  [ "$known" = long ] && seconds=$LONG_TIMEOUT
  timeout "$seconds" bash -c "$*" >"$log" 2>&1
  local rc=$?
  local verdict=pass
  if [ $rc -ne 0 ]; then
    verdict=fail
  elif grep -Eq '(^FAIL|[0-9]+ passed, [1-9][0-9]* failed|[1-9][0-9]* failed checks)' "$log"; then
    verdict=fail
  elif ! grep -Eq '(^PASS|^[0-9]+ passed, 0 failed)' "$log"; then
    verdict=fail
    echo "no pass line in output" >>"$log"
  fi
  local took=$((SECONDS - start))
  echo "$verdict $known rc=$rc ${took}s" >"$LOGDIR/$name.status"
  printf '%-40s %-5s %6ss%s\n' "$name" "$verdict" "$took" "$([ "$known" = known ] && echo ' (known issue)')"
}
export -f run_one
export LOGDIR="$logdir" TEST_TIMEOUT="$limit" KNOWN_TIMEOUT="$known_limit" LONG_TIMEOUT="$long_limit"

# known issues and long tests start first, because they run longest
grep -hEv '^\s*(#|$)' "$@" | awk '$2 == "known" { print; next } $2 == "long" { long[l++] = $0; next }
  { rest[n++] = $0 } END { for (i = 0; i < l; i++) print long[i]; for (i = 0; i < n; i++) print rest[i] }' |
  while read -r name known cmd; do
  printf '%s\0%s\0%s\0' "$name" "$known" "$cmd"
done | xargs -0 -n 3 -P "$jobs" bash -c 'run_one "$@"' _

passed=0
failed=0
known_failed=0
known_passed=""
failures=""
for status in "$logdir"/*.status; do
  [ -e "$status" ] || continue
  name=$(basename "$status" .status)
  read -r verdict known _ <"$status"
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    [ "$known" = known ] && known_passed="$known_passed $name"
  elif [ "$known" = known ]; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
    failures="$failures $name"
  fi
done
[ -n "$failures" ] && echo "failed:$failures (logs in $logdir)"
[ -n "$known_passed" ] && echo "listed as known issues but passed:$known_passed"
echo "known issues: $known_failed listed tests failed as expected"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
