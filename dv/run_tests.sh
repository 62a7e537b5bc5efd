#!/usr/bin/env bash
# Runs every test suite, prints one PASS or FAIL line per test and the closing count.
# A failing test named in dv/tb/known_failures.txt (one name a line, then its reason)
# is counted as failed but does not fail the run.
set -u
cd "$(dirname "$0")/.."

# The lhn36 and lhn128 suites run on their coverage builds, which count line and branch
# coverage while they test, and coverage-check then tabulates it against the target.
suites=(test-common test-dir test-ingress test-hazard test-amo-alu test-top-cov
  test-top-xinit test-top-cov-lhn128 test-top-layout test-fp-cov coverage-check)
log_dir=build/test_logs
mkdir -p "$log_dir"
rm -f "$log_dir"/*.log

status=0
for suite in "${suites[@]}"; do
  echo "== $suite"
  if ! make --no-print-directory "$suite" >"$log_dir/$suite.log" 2>&1; then
    suite_failed=1
  else
    suite_failed=0
  fi
  grep -E '^(PASS|FAIL) ' "$log_dir/$suite.log" || true
  if ! grep -qE '^(PASS|FAIL) ' "$log_dir/$suite.log"; then
    # a suite that ran no test is a failure of its own
    echo "FAIL $suite (no test ran, see $log_dir/$suite.log)"
    echo "FAIL $suite" >>"$log_dir/$suite.log"
  elif [ "$suite_failed" -eq 1 ] && ! grep -qE '^FAIL ' "$log_dir/$suite.log"; then
    echo "FAIL $suite (suite exited non-zero, see $log_dir/$suite.log)"
    echo "FAIL $suite" >>"$log_dir/$suite.log"
  fi
done

passed=$(cat "$log_dir"/*.log | grep -cE '^PASS ' || true)
failed=$(cat "$log_dir"/*.log | grep -cE '^FAIL ' || true)

known_names=$(grep -v '^#' dv/tb/known_failures.txt | awk 'NF { print $1 }')
while read -r name; do
  [ -z "$name" ] && continue
  if grep -qxF "$name" <<<"$known_names"; then
    echo "known failure: $name"
  else
    status=1
  fi
done < <(cat "$log_dir"/*.log | grep -E '^FAIL ' | awk '{print $2}' | sort -u)

echo "$passed passed, $failed failed"
exit $status
