#!/usr/bin/env bash
# apply each mutant in the table to a copy of rtl/ and run its test; every test must fail
# usage: run.sh [out] [id...]   (no ids runs the whole table)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/mutants}
shift $(($# > 0 ? 1 : 0))
jobs=${MUTANT_JOBS:-$(nproc)}
# the unmutated runs share the coverage builds of make coverage when they are given
export base_build=${MUTANT_BASE_BUILD:-$out/base/build}
export root out
export python=${PYTHON:-python3}
export limit=${MUTANT_TIMEOUT:-1800}
table=$root/dv/mutants/mutants.tsv
mkdir -p "$out"
rm -f "$out/summary.txt" "$out/baseline.txt" "$out/base/times.txt"

if [ $# -gt 0 ]; then
  ids=$(printf '%s\n' "$@")
else
  ids=$(awk -F'\t' '$1 ~ /^M/ {print $1}' "$table")
fi

# a test that fails on the unmutated design kills nothing, so each test first runs on rtl/ as it is
run_base() {
  local test=$1 name
  name=$(echo "$test" | tr '/:.' '___')
  local start=$SECONDS status=2
  # the coverage stage's results stand for a run when they are newer than every source
  if [ -n "${MUTANT_BASE_RESULTS:-}" ]; then
    "$python" "$root/dv/mutants/mutate.py" passed "$MUTANT_BASE_RESULTS" "$test"
    status=$?
  fi
  if [ "$status" -eq 0 ]; then
    echo "pass $test"
  elif [ "$status" -eq 1 ]; then
    echo "fail $test"
  elif (cd "$root" && timeout "$limit" env ONX_BUILD="$base_build" ONX_COVERAGE=1 \
      ONX_COVERAGE_DATA="$out/base/coverage_data" "$python" -m pytest -q -x -p no:cacheprovider "$root/$test" \
      > "$out/base/$name.log" 2>&1); then
    echo "pass $test"
  else
    echo "fail $test"
  fi
  echo "$test $((SECONDS - start))" >> "$out/base/times.txt"
}
export -f run_base

mkdir -p "$out/base"
echo "$ids" | awk -F'\t' 'NR == FNR {want[$1] = 1; next} ($1 in want) && $7 !~ /^(waived|eqy):/ {print $7}' \
  - "$table" | sort -u | xargs -r -P "$jobs" -I{} bash -c 'run_base "$0"' {} > "$out/baseline.txt"

run_one() {
  local id=$1 copy="$out/$1" test status build
  test=$(awk -F'\t' -v id="$id" '$1 == id {print $7}' "$root/dv/mutants/mutants.tsv")
  case $test in
    "") echo "$id: FAIL (no such row)"; return 1 ;;
    waived:*) echo "$id: waived (${test#waived: })"; return 0 ;;
    eqy:*)
      if [ "${MUTANT_EQY:-0}" != 1 ]; then
        echo "$id: equivalent by ${test#eqy:} (proof not rerun; MUTANT_EQY=1 reruns it)"
        return 0
      fi
      "$python" "$root/dv/mutants/mutate.py" apply "$id" "$root/build/mutants_eq/$id"
      case $? in
        0) ;;
        3) echo "$id: line gone"; return 0 ;;
        *) echo "$id: FAIL (apply)"; return 1 ;;
      esac
      if (cd "$root" && timeout "$limit" eqy -f -d "$copy/eqy" "${test#eqy:}" > "$copy.eqy.log" 2>&1); then
        echo "$id: proved equivalent (${test#eqy:})"
        return 0
      fi
      echo "$id: FAIL (equivalence not proved, ${test#eqy:})"
      return 1 ;;
  esac
  if ! grep -qxF "pass $test" "$out/baseline.txt"; then
    echo "$id: FAIL ($test fails without the mutant)"
    return 1
  fi
  "$python" "$root/dv/mutants/mutate.py" apply "$id" "$copy"
  case $? in
    0) ;;
    3) echo "$id: line gone"; return 0 ;;
    *) echo "$id: FAIL (apply)"; return 1 ;;
  esac
  # built as the coverage stage builds, so the compiler cache holds every object the change did not touch,
  # and stopped at the first failing test
  (cd "$root" && timeout "$limit" env ONX_RTL="$copy/rtl" ONX_RTL_ORIGINAL="$root/rtl" ONX_BUILD="$copy/build" \
    ONX_COVERAGE=1 ONX_COVERAGE_DATA="$copy/coverage_data" COCOTB_MAX_FAILURES=1 "$python" -m pytest -q -x \
    -p no:cacheprovider "$root/$test" > "$copy/test.log" 2>&1)
  status=$?
  if [ "$status" -eq 0 ]; then
    echo "$id: SURVIVED ($test)"
    return 1
  fi
  if [ "$status" -eq 124 ]; then
    echo "$id: FAIL (wall-clock limit of ${limit} s reached, which is no kill)"
    return 1
  fi

  # the simulator build writes build.stamp only once it succeeds
  if ! compgen -G "$copy/build/*/" > /dev/null; then
    echo "$id: FAIL (no simulator build started, see $copy/test.log)"
    return 1
  fi
  for build in "$copy"/build/*/; do
    # the top-level tests keep their run folders apart from the coverage build they use
    ls "$build" | grep -qv '^run_' || continue
    if [ ! -e "$build/build.stamp" ]; then
      echo "$id: does not build"
      return 0
    fi
  done

  # a kill is a failed test check, a cycle watchdog or an rtl assertion, never a crash without one
  if ! grep -qE '^\s*\*\* \S+ +FAIL |Assertion failed in' "$copy/test.log"; then
    echo "$id: FAIL (test ended without a failing check, see $copy/test.log)"
    return 1
  fi
  echo "$id: killed ($test)"
}
export -f run_one

run_timed() {
  local start=$SECONDS line status
  line=$(run_one "$1")
  status=$?
  echo "$line [$((SECONDS - start)) s]"
  return $status
}
export -f run_timed

echo "$ids" | xargs -P "$jobs" -n 1 bash -c 'run_timed "$0"' > "$out/summary.txt"
sort "$out/baseline.txt"
sort "$out/summary.txt"
count() { grep -c "$1" "$out/summary.txt"; }
survived=$(count 'SURVIVED\|FAIL')
echo "mutants: $(count ': killed') killed, $survived survived or failed, $(count ': proved equivalent\|: equivalent by')" \
  "equivalent, $(count ': waived') waived, $(count ': line gone') line gone, $(count ': does not build') do not build"
[ "$survived" -eq 0 ]
