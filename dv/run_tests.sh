#!/usr/bin/env bash
# Runs every test suite, prints one PASS or FAIL line per test and the closing count.
# A failing test named in dv/tb/known_failures.txt (one name a line, then its reason)
# is counted as failed but does not fail the run.
# Usage: dv/run_tests.sh [-j JOBS] [SUITE...]
set -u
cd "$(dirname "$0")/.."

jobs=${TEST_JOBS:-$(nproc)}
while getopts "j:" option; do
  case "$option" in
    j) jobs=$OPTARG ;;
    *) echo "usage: $0 [-j JOBS] [SUITE...]"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

# The lhn36 and lhn128 suites run on their coverage builds, which count line and branch
# coverage while they test, and coverage-check then tabulates it against the target.
# The top-level suites come first, because make starts the goals in this order and
# their model builds and long tests set the length of the run. The unit suites fill
# the cores that are left.
suites=(test-top-cov test-top-cov-lhn128 test-top-xinit test-top-layout test-common
  test-dir test-ingress test-hazard test-amo-alu test-amo-lanes test-sync test-fp-cov coverage-check)
[ $# -gt 0 ] && suites=("$@")

log_dir=build/test_logs
mkdir -p "$log_dir"
rm -f "$log_dir"/*.log "$log_dir"/*.status "$log_dir"/*.txt

# The suites run in parallel in one make of JOBS jobs (TEST_JOBS, or every core), which
# builds each harness model once, before the suites that run it. -j 1 runs them one
# after another. The make's own output goes to schedule.txt.
echo "== ${#suites[@]} suites on $jobs jobs"
start=$(date +%s)
make --no-print-directory -k -j "$jobs" TB_JOBS="$jobs" TEST_LOGS="$log_dir" \
  "${suites[@]/#/test-suite-}" 2>&1 | tee "$log_dir/schedule.txt" | grep --line-buffered -E '^(suite|coverage units) '
echo "== all suites: $(( $(date +%s) - start )) s"

status=0
for suite in "${suites[@]}"; do
  log=$log_dir/$suite.log
  if [ ! -f "$log_dir/$suite.status" ]; then
    echo "== $suite (not run)"
    echo "FAIL $suite (not run, a build it needs failed, see $log_dir/schedule.txt)"
    echo "FAIL $suite" >>"$log"
    continue
  fi
  read -r suite_status seconds <"$log_dir/$suite.status"
  echo "== $suite ($seconds s)"
  grep -E '^(PASS|FAIL) ' "$log" || true
  if ! grep -qE '^(PASS|FAIL) ' "$log"; then
    # a suite that ran no test is a failure of its own
    echo "FAIL $suite (no test ran, see $log)"
    echo "FAIL $suite" >>"$log"
  elif [ "$suite_status" -ne 0 ] && ! grep -qE '^FAIL ' "$log"; then
    echo "FAIL $suite (suite exited non-zero, see $log)"
    echo "FAIL $suite" >>"$log"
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
