#!/usr/bin/env bash
# Runs the mutants of mutants.tsv whose unit is listed in units.txt (the units whose
# own tests pass). Each mutant is applied to a copy of the tree and run against its
# test. A mutant is killed when its test fails; a failing build, a wall-clock
# time-out or a line that no longer matches is not a kill.
# Prints "PASS mutant_<id>" for a killed mutant and "FAIL mutant_<id>" otherwise.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-dv/mutants/units.txt}
work=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
wall=${MUTANT_WALL_SECONDS:-1200}

mkdir -p "$work"

run_one() {
  local id=$1 unit=$2 file=$3 number=$4 old=$5 new=$6 test=$7
  local copy=$work/$id log=$work/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"
  tar cf - --exclude=./build --exclude=./.git . | tar xf - -C "$copy"

  if [ "$(sed -n "${number}p" "$copy/$file")" != "$old" ]; then
    echo "FAIL mutant_$id (line $file:$number no longer matches)"
    return
  fi
  NEW_TEXT=$new awk -v n="$number" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
    "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"

  local kind=${test%%:*} names=${test#*:} status
  case "$kind" in
    make)
      (cd "$copy" && timeout "$wall" make --no-print-directory "$names") >"$log" 2>&1
      status=$?
      built=$(grep -cE '^(PASS|FAIL) ' "$log")
      ;;
    top)
      (cd "$copy" && timeout "$wall" make --no-print-directory build/tb/obj/Vlhn_top) >"$log" 2>&1
      status=$?
      if [ $status -ne 0 ]; then
        built=0
      else
        built=1
        (cd "$copy" && timeout "$wall" python3 dv/tb/run_tests.py --bin build/tb/obj/Vlhn_top \
          --logs build/tb/logs --known /dev/null --jobs 1 --only "$names") >>"$log" 2>&1
        status=$?
      fi
      ;;
    *)
      echo "FAIL mutant_$id (unknown test kind $kind)"
      return
      ;;
  esac

  if [ "$status" -eq 124 ]; then
    echo "FAIL mutant_$id (wall-clock time-out, not a kill)"
  elif [ "$built" -eq 0 ]; then
    echo "FAIL mutant_$id (does not build)"
  elif [ "$status" -ne 0 ]; then
    echo "PASS mutant_$id (killed by $test)"
    rm -rf "$copy"
  else
    echo "FAIL mutant_$id (survived $test)"
  fi
}
export -f run_one
export work wall

if [ ! -s "$units" ]; then
  echo "FAIL mutants (no unit listed in $units)"
  exit 1
fi

awk -F'\t' 'NR == FNR { keep[$1] = 1; next } FNR > 1 && keep[$2] { print }' \
  "$units" "$table" >"$work/selected.tsv"
if [ ! -s "$work/selected.tsv" ]; then
  echo "FAIL mutants (no row selected)"
  exit 1
fi

while IFS=$'\t' read -r id unit file number _ old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$number" "$old" "$new" "$test"
done <"$work/selected.tsv" |
  xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _ | sort -t_ -k2 -n | tee "$work/results.txt"

killed=$(grep -c '^PASS ' "$work/results.txt")
alive=$(grep -c '^FAIL ' "$work/results.txt")
echo "$killed passed, $alive failed"
[ "$alive" -eq 0 ]
