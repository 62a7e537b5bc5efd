#!/usr/bin/env bash
# Runs the mutants of the units listed in units.txt, see README.rst
set -uo pipefail
cd "$(dirname "$0")/../.."

root=$(pwd)
table=dv/mutants/mutants.tsv
units=${MUTANT_UNITS:-dv/mutants/units.txt}
rows=${MUTANT_ROWS:-}
waivers=dv/mutants/waivers.tsv
equivalents=dv/mutants/equivalent.tsv
work=build/mutants
base=build/tb/obj
cores=$(nproc)
jobs=${MUTANT_JOBS:-$cores}
test_jobs=${MUTANT_TEST_JOBS:-2}
wall=${MUTANT_WALL_SECONDS:-1200}

# The shared model of the top-level rows is verilated with the build's own options.
schemata_rule='schemata-verilate: ; $(VERILATOR) $(filter-out --build,$(TB_VFLAGS)) --Mdir $(MUTANT_GEN) $(abspath $(TB_SRCS))'

# The mutant is verilated on its own, with the harness sources and include path of the
# unmutated tree, into a folder three levels below the tree like the baseline's. It
# takes the baseline's file count, so that its files line up with the baseline's. The
# monitors are named by the relative path the baseline gives them, because Verilator
# writes their paths into the DPI header, and a different path there would recompile
# it in every row.
verilate_rule='mutant-verilate: ; $(VERILATOR) $(subst $(TB_DIR)/,dv/tb/,$(filter-out --build,$(TB_VFLAGS))) --verilate-jobs 1 --Mdir $(MUTANT_GEN) $(abspath $(TB_SRCS))'
flags_rule='mutant-flags: ; @echo $(filter-out -MAKEFLAGS,$(TB_OPT))'
lint_rule='mutant-lint: ; $(SLANG) -q --top lhn_top -f $(TB_FILELIST)'

# the user folders of a generated makefile are relative to its own folder and the
# working folder, so they are left out of the comparison
strip_user_dirs() {
  awk '/^VM_USER_DIR/ { skip = 1; next } skip && /^$/ { skip = 0 } !skip' "$1"
}

build_top() {
  local copy=$1 gen=$1.gen obj=$1.obj times=$1.times file name start=$SECONDS
  mkdir -p "$gen"
  (cd "$copy" && timeout "$wall" make --no-print-directory TB_DIR="$root/dv/tb" \
    TB_GROUPS="$base_jobs" MUTANT_GEN="$root/$gen" --eval "$verilate_rule" mutant-verilate) ||
    return
  if ! cmp -s <(strip_user_dirs "$gen/Vlhn_top.mk") <(strip_user_dirs "$base/Vlhn_top.mk"); then
    echo "the generated makefile differs from the baseline's"
    return 1
  fi
  echo "verilate $((SECONDS - start))" >"$times"

  # Only the generated files that differ are newer than their objects. The compile
  # takes no -j of its own, so that it draws on the job slots of the rows' make and
  # spreads over the cores that other rows leave free.
  start=$SECONDS
  cp -a "$base" "$obj"
  local changed=0 flags=$make_flags
  for file in "$gen"/*; do
    name=${file##*/}
    if [ "$name" != Vlhn_top.mk ] && ! cmp -s "$file" "$obj/$name"; then
      cp "$file" "$obj/$name"
      changed=$((changed + 1))
      [[ $name == *.h ]] && flags="$make_flags OPT_SLOW=-O0"
    fi
  done
  rm -rf "$gen"

  # A changed header recompiles the whole model. The slow-path files (constructors and
  # initial values, run once) are then compiled without optimization, as in the coverage
  # build, which takes about 40% off each of them. Their precompiled header goes too,
  # so that it is built again with the same flags.
  [ "$flags" != "$make_flags" ] && rm -f "$obj"/*__pch.h.slow.gch
  timeout "$wall" make -C "$obj" -f Vlhn_top.mk $flags || return
  echo "compile $((SECONDS - start)) $changed" >>"$times"
}

# kill, pass, time-out or crash of one finished test
# A checker message in a test that passed came from the random start state before
# the first reset, which the harness drops by design, so it is no kill.
judge() {
  local name=$1 status=$2 log=$3
  if [ "$status" -eq 124 ]; then
    echo time-out
  elif grep -qxF "FAIL $name" "$log"; then
    echo kill
  elif [ "$status" -eq 0 ] && grep -qxF "PASS $name" "$log"; then
    echo pass
  elif grep -qE '(^|\] )%Error' "$log"; then
    echo kill
  else
    echo "crash $status"
  fi
}

# Runs the tests test_jobs at a time and stops them at the first kill. The seeds are
# those of run_tests.py, so each test runs as in the unmutated suite. The third
# argument is a plusarg for every test, or empty.
run_top_tests() {
  local binary=$1 logs=$2 extra=$3 name pid status seed
  local -A running=()
  shift 3
  mkdir -p "$logs"
  : >"$logs/verdicts"
  for name in "$@" ""; do
    while [ ${#running[@]} -ge "$test_jobs" ] || { [ -z "$name" ] && [ ${#running[@]} -gt 0 ]; }; do
      wait -n -p pid
      status=$?
      echo "${running[$pid]} $(judge "${running[$pid]}" "$status" "$logs/${running[$pid]}.log")"
      unset "running[$pid]"
      if grep -q ' kill$' "$logs/verdicts"; then
        [ ${#running[@]} -gt 0 ] && kill "${!running[@]}" && wait
        return
      fi
    done >>"$logs/verdicts"
    [ -z "$name" ] && break
    seed=$(python3 -c 'import sys, zlib; print(zlib.crc32(sys.argv[1].encode()) % 1000000 + 1)' "$name")
    timeout "$wall" "$binary" +test="$name" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      ${extra:+"$extra"} >"$logs/$name.log" 2>&1 &
    running[$!]=$name
  done
}

# Runs a unit target in the copy and stops it at the first failing test, which the unit
# targets write to a result file each before they print them.
run_make_tests() {
  local copy=$1 target=$2 pid status
  (cd "$copy" && exec timeout "$wall" make --no-print-directory -j "$test_jobs" \
    INGRESS_TESTS_JOBS="$test_jobs" HAZARD_TESTS_JOBS="$test_jobs" \
    AMO_ALU_TESTS_JOBS="$test_jobs" "$target") &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if grep -rlq --include='*.result' '^FAIL ' "$copy/build" 2>/dev/null; then
      kill "$pid" 2>/dev/null
      wait "$pid"
      echo "stopped at the first failing test:"
      grep -rh --include='*.result' '^FAIL ' "$copy/build"
      return 1
    fi
    sleep 5
  done
  wait "$pid"
  status=$?
  return $status
}

# Proves a mutated module equal to the unmutated one with its row's SymbiYosys miter.
# The miter instantiates the module and the module renamed with a _mutant suffix.
prove_equivalent() {
  local copy=$1 file=$2 proof=$3 dir=$1.proof module
  module=$(basename "$file" .sv)
  rm -rf "$dir"
  mkdir -p "$dir"
  cp rtl/pkg/*.sv rtl/*/*_pkg.sv rtl/common/*.sv "$(dirname "$file")"/*.sv dv/mutants/equiv/*.sv "$dir"/
  cp "$file" "$dir/gold.sv"
  sed "s/^module $module\b/module ${module}_mutant/" "$copy/$file" >"$dir/gate.sv"
  cp "$proof" "$dir"/
  # a miter proved by SymbiYosys, or the two modules matched by eqy
  case "$proof" in
    *.eqy) (cd "$dir" && timeout "$wall" eqy -f -d run "$(basename "$proof")") ;;
    *) (cd "$dir" && timeout "$wall" sby -f -d run "$(basename "$proof")") ;;
  esac
}

# The top-level rows share one model: a copy of the tree holds the fault of each row
# behind a run-time choice (schemata.py), and a row's tests run it with +mutant=ID. A
# row whose fault cannot be put behind a choice, because its line is gone, its change
# is not inside an expression, or the copy does not elaborate with it (a constant
# context), is left to the build of its own below. The copy is elaborated with slang
# until no error falls in a choice, then verilated and compiled, and the first test of
# every row's list must pass on it with no row chosen. If any of that fails, every row
# gets a build of its own.
build_schemata() {
  local ids=$1 copy=$work/schemata gen=$work/schemata.obj round start=$SECONDS
  rm -rf "$copy" "$gen"
  mkdir -p "$copy" "$gen"
  tar cf - --exclude=./build --exclude=./.git . | tar xf - -C "$copy"
  : >"$work/schemata.errors"
  : >"$work/schemata.time"
  for round in 1 2 3 4; do
    python3 dv/mutants/schemata.py --rows "$work/selected.tsv" --ids "$ids" --tree "$copy" \
      --original . --done "$work/schemata.tsv" --refuse-lines "$work/schemata.errors" \
      >"$work/schemata.refused" || return 1
    if (cd "$copy" && make --no-print-directory TB_FILELIST=dv/mutants/lhn_mutant.f \
        --eval "$lint_rule" mutant-lint) >"$work/schemata.lint" 2>&1; then
      break
    fi
    # the errors' file:line, which refuse the rows whose choice covers them
    local before
    before=$(wc -l <"$work/schemata.errors")
    sed -n 's/^\([^:]*\.sv\):\([0-9]*\):[0-9]*: error:.*/\1:\2/p' "$work/schemata.lint" |
      sort -u >>"$work/schemata.errors"
    [ "$(sort -u "$work/schemata.errors" | wc -l)" -gt "$before" ] || return 1
    sort -u -o "$work/schemata.errors" "$work/schemata.errors"
    [ "$round" -eq 4 ] && return 1
  done
  [ -s "$work/schemata.tsv" ] || return 0
  (cd "$copy" && timeout "$wall" make --no-print-directory TB_FILELIST=dv/mutants/lhn_mutant.f \
    TB_JOBS="$cores" MUTANT_GEN="$root/$gen" --eval "$schemata_rule" schemata-verilate) || return 1
  echo "verilate $((SECONDS - start))" >>"$work/schemata.time"
  # every file is new, so the slow-path files are compiled without optimization, as in
  # a row whose header changes
  start=$SECONDS
  timeout "$wall" make -C "$gen" -j "$cores" -f Vlhn_top.mk $make_flags OPT_SLOW=-O0 || return 1
  echo "compile $((SECONDS - start))" >>"$work/schemata.time"
  "$gen/Vlhn_top" +list >"$work/tests.txt" || return 1

  # no row chosen, the copy is the unmutated design
  local first
  first=$(awk -F'\t' 'NR == FNR { row[$1] = 1; next } $1 in row { sub(/^top:/, "", $8); split($8, t, ","); print t[1] }' \
    "$work/schemata.tsv" "$work/selected.tsv" | sort -u | grep -vxF -f "$work/known.txt")
  start=$SECONDS
  run_top_tests "$gen/Vlhn_top" "$work/schemata.logs" "+mutant=0" $first
  echo "unmutated $((SECONDS - start))" >>"$work/schemata.time"
  if grep -qv ' pass$' "$work/schemata.logs/verdicts"; then
    echo "the copy fails with no row chosen:"
    grep -v ' pass$' "$work/schemata.logs/verdicts"
    return 1
  fi
}

run_one() {
  local id=$1 unit file number old new test
  IFS=$'\t' read -r id unit file number _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$work/selected.tsv")
  local copy=$work/$id log=$work/$id.log row_start=$SECONDS
  rm -rf "$copy" "$copy".gen "$copy".obj "$copy".logs "$copy".times "$log"

  # a row of the shared model runs it with its choice, in no copy of its own
  local found where="" shared
  shared=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$work/schemata.tsv" 2>/dev/null)
  if [ -n "$shared" ]; then
    found=$shared
  else
    mkdir -p "$copy"
    tar cf - --exclude=./build --exclude=./.git . | tar xf - -C "$copy"

    # the line at the row's number, or else the line of the file that holds exactly
    # the old text, the nearest one if several do
    found=$(OLD_TEXT=$old awk -v n="$number" '$0 == ENVIRON["OLD_TEXT"] {
        d = NR > n ? NR - n : n - NR
        if (!best || d < distance) { best = NR; distance = d } }
      END { print best + 0 }' "$copy/$file" 2>/dev/null)
    if [ "${found:-0}" -eq 0 ]; then
      echo "FAIL mutant_$id (line gone from $file)"
      return
    fi
    NEW_TEXT=$new awk -v n="$found" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$copy/$file" >"$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
  fi
  [ "$found" -ne "$number" ] && where=", line $found"

  # A row listed as proved equivalent runs its proof instead of its tests
  local proof status
  proof=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$equivalents")
  if [ -n "$proof" ]; then
    prove_equivalent "$copy" "$file" "$proof" >"$log" 2>&1
    status=$?
    echo "$id $((SECONDS - row_start)) proof" >"$work/$id.time"
    if [ "$status" -eq 0 ]; then
      echo "PASS mutant_$id (proved equivalent by $proof$where)"
      rm -rf "$copy" "$copy".proof
    else
      echo "FAIL mutant_$id (not proved equivalent by $proof$where, see $log)"
    fi
    return
  fi

  local kind=${test%%:*} names=${test#*:} verdict=survived name
  case "$kind" in
    make)
      # The unit targets print FAIL for a test whose bench does not build, so the mutated
      # RTL is elaborated first. Their own job counts are held to the mutant's share.
      if ! (cd "$copy" && make --no-print-directory --eval "$lint_rule" mutant-lint) >"$log" 2>&1; then
        verdict="not built"
      else
        run_make_tests "$copy" "$names" >>"$log" 2>&1
        status=$?
        if [ "$status" -eq 124 ]; then
          verdict="time-out"
        elif grep -qE '^FAIL ' "$log"; then
          verdict=killed
        elif ! grep -qE '^PASS ' "$log"; then
          verdict="not built"
        elif [ "$status" -ne 0 ]; then
          verdict="$names ended with status $status and no failing test"
        fi
      fi
      ;;
    top)
      for name in ${names//,/ }; do
        if ! grep -qxF "$name" "$work/tests.txt"; then
          echo "FAIL mutant_$id (no top-level test named $name)"
          return
        fi
      done

      # A test that fails on the unmutated design proves nothing, so the listed known
      # failures are left out of the row.
      local kept=""
      for name in ${names//,/ }; do
        if grep -qxF "$name" "$work/known.txt"; then
          echo "left out: $name is a known failure" >>"$log"
        else
          kept="$kept,$name"
        fi
      done
      names=${kept#,}
      if [ -z "$names" ]; then
        echo "FAIL mutant_$id (every test of the row is a known failure)"
        return
      fi
      local binary=$copy.obj/Vlhn_top extra=""
      if [ -n "$shared" ]; then
        binary=$work/schemata.obj/Vlhn_top
        extra=+mutant=$id
        echo "the shared model with +mutant=$id" >>"$log"
      elif [ -z "$base_jobs" ]; then
        binary=""
      elif ! build_top "$copy" >>"$log" 2>&1; then
        binary=""
      fi
      if [ -z "$binary" ]; then
        verdict="not built"
      else
        local tests_start=$SECONDS
        run_top_tests "$binary" "$copy.logs" "$extra" ${names//,/ }
        echo "tests $((SECONDS - tests_start))" >>"$copy.times"
        cat "$copy.logs/verdicts" >>"$log"
        for name in $(awk '$2 != "pass" { print $1 }' "$copy.logs/verdicts"); do
          tail -n 20 "$copy.logs/$name.log" >>"$log"
        done
        if grep -q ' kill$' "$copy.logs/verdicts"; then
          verdict=killed
          test="top:$(awk '$2 == "kill" { print $1; exit }' "$copy.logs/verdicts")"
        elif grep -q ' time-out$' "$copy.logs/verdicts"; then
          verdict=time-out
        elif grep -q ' crash ' "$copy.logs/verdicts"; then
          verdict=$(awk '$2 == "crash" { print $1 " crashed with status " $3; exit }' \
            "$copy.logs/verdicts")
        fi
      fi
      ;;
    *)
      echo "FAIL mutant_$id (unknown test kind $kind)"
      return
      ;;
  esac

  # seconds of the row and of its steps, for times.txt
  echo "$id $((SECONDS - row_start)) $(cat "$copy.times" 2>/dev/null | tr '\n' ' ')" >"$work/$id.time"

  local reason
  reason=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$waivers")
  case "$verdict" in
    killed)
      echo "PASS mutant_$id (killed by $test$where)"
      rm -rf "$copy" "$copy".gen "$copy".obj "$copy".logs "$copy".times
      ;;
    survived)
      if [ -n "$reason" ]; then
        echo "WAIVED mutant_$id ($reason)"
      else
        echo "FAIL mutant_$id (survived $test$where)"
      fi
      ;;
    "not built") echo "FAIL mutant_$id (not built$where, see $log)" ;;
    time-out) echo "FAIL mutant_$id (wall-clock time-out$where, not a kill)" ;;
    *) echo "FAIL mutant_$id ($verdict$where, not a kill)" ;;
  esac
}

# a row, run by the rows' make below with the baseline's settings in its environment
if [ "${1:-}" = --row ]; then
  run_one "$2"
  exit 0
fi

rm -rf "$work"
mkdir -p "$work"

if [ ! -s "$units" ]; then
  echo "FAIL mutants (no unit listed in $units)"
  exit 1
fi

# at most two waivers, each with an id of the table and a reason
if ! awk -F'\t' 'NR == FNR { if (FNR > 1) row[$1] = 1; next }
    FNR > 1 && (NF != 2 || !($1 in row) || $2 == "" || ++count > 2) { exit 1 }' \
    "$table" "$waivers"; then
  echo "FAIL mutants ($waivers needs at most two lines of id and reason, for rows of the table)"
  exit 1
fi

awk -F'\t' -v rows=",$rows," 'NR == FNR { keep[$1] = 1; next }
    FNR > 1 && keep[$2] && (rows == ",," || index(rows, "," $1 ",")) { print }' \
  "$units" "$table" >"$work/selected.tsv"
if [ ! -s "$work/selected.tsv" ]; then
  echo "FAIL mutants (no row selected)"
  exit 1
fi

grep -v '^#' dv/tb/known_failures.txt | awk 'NF { print $1 }' >"$work/known.txt"
make_flags=$(make -s --no-print-directory --eval "$flags_rule" mutant-flags)

# the top-level rows that are not proved equivalent, first in the shared model
: >"$work/schemata.tsv"
top_ids=$(awk -F'\t' 'NR == FNR { if (FNR > 1) proved[$1] = 1; next }
    $8 ~ /^top:/ && !($1 in proved) { print $1 }' "$equivalents" "$work/selected.tsv" | paste -sd,)
if [ -n "$top_ids" ]; then
  start=$SECONDS
  if build_schemata "$top_ids" >"$work/schemata.log" 2>&1; then
    times=$(tr '\n' ' ' <"$work/schemata.time")
    echo "shared model: $(wc -l <"$work/schemata.tsv") top-level rows in $((SECONDS - start)) s${times:+ (${times}s)}"
    [ -s "$work/schemata.refused" ] && sed 's/^/  built alone: /' "$work/schemata.refused"
  else
    echo "note: the shared model of the top-level rows failed, every row is built alone, see $work/schemata.log"
    : >"$work/schemata.tsv"
  fi
fi

# the unmutated build, through its own make rule, for the top-level rows built alone
base_jobs=
if [ -n "$(comm -23 <(tr ',' '\n' <<<"$top_ids" | sort) <(cut -f1 "$work/schemata.tsv" | sort))" ]; then
  if make --no-print-directory -j "$cores" "$base/Vlhn_top" >"$work/baseline.log" 2>&1 &&
    "$base/Vlhn_top" +list >"$work/tests.txt"; then
    base_jobs=$(sed -n 's/^C ".* -j \([0-9]*\) .*/\1/p' "$base/Vlhn_top__verFiles.dat")
  else
    echo "note: the unmutated top-level testbench does not build, see $work/baseline.log"
  fi
fi
export base_jobs make_flags

# Longest first: the proofs, of which one takes minutes, the waived rows, which run
# every test of their row, then the other top-level rows, and the unit rows, which stop
# within seconds at their first failing test.
awk -F'\t' 'NR == FNR { if (FNR > 1) waived[$1] = 1; next }
    FNR == 1 { file++ }
    file == 1 { if (FNR > 1) proved[$1] = 1; next }
    { rank = $1 in proved ? 0 : $1 in waived ? 1 : $8 ~ /^top:/ ? 2 : 3
      print rank "\t" FNR "\t" $1 }' \
  "$waivers" "$equivalents" "$work/selected.tsv" |
  sort -k1,1n -k2,2n | cut -f3 >"$work/order.txt"

# The rows run as targets of one make, so that a row's compile can take the job slots
# that the others leave free. A row whose recipe ends without a verdict fails below.
{
  printf 'all:'
  printf ' row-%s' $(cat "$work/order.txt")
  printf '\n.PHONY: all\nrow-%%:\n\t+@bash %s --row $*\n' "$root/dv/mutants/run.sh"
} >"$work/rows.mk"
start=$SECONDS
make --no-print-directory -k -O -j "$jobs" -f "$work/rows.mk" >"$work/rows.txt" 2>&1
seconds=$((SECONDS - start))

for id in $(cat "$work/order.txt"); do
  grep -E "^(PASS|FAIL|WAIVED) mutant_$id " "$work/rows.txt" | head -n 1 |
    grep . || echo "FAIL mutant_$id (the row ended without a verdict, see $work/rows.txt)"
done | sort -t_ -k2 -n >"$work/results.txt"

# row, seconds of the row, then of each step it ran
sort -n "$work"/*.time >"$work/times.txt" 2>/dev/null
echo "rows: $seconds s on $jobs jobs, times of each row in $work/times.txt"

grep -E '^(PASS|FAIL) ' "$work/results.txt"
grep '^WAIVED ' "$work/results.txt"
killed=$(grep -c '^PASS ' "$work/results.txt")
alive=$(grep -c '^FAIL ' "$work/results.txt")
echo "$killed passed, $alive failed"
[ "$alive" -eq 0 ]
