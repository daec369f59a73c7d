#!/usr/bin/env bash
# Runs the mutants of dv/mutants/mutants.csv against their unit tests at the small size,
# or at full size where the row's test is written NAME@full.
# Usage: run.sh [-j JOBS] [-b BUILD] [-r] [ID...]
#   -j  mutants built and run at once (default 4)
#   -b  build folder; the clean tests are built in it as by "make test", each mutant in
#       BUILD/mutant/ID with its own copy of the RTL (default build)
#   -r  write the results into the result column of the table
# Every mutant is a deliberate test bug and only ever touches its copy of the RTL.
set -u
cd "$(dirname "$0")/../.."
jobs=4
build=build
record=0
while getopts "j:b:r" option; do
  case $option in
    j) jobs=$OPTARG ;;
    b) build=$OPTARG ;;
    r) record=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
mkdir -p "$build/mutant"
build=$(cd "$build" && pwd)
seconds=${MUTANT_TIMEOUT:-120}
make_jobs=$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))
export build seconds make_jobs

rows=$(python3 dv/mutants/table.py rows "$@") || exit 2

# Runs every seed of a test binary; prints pass, killed, timeout or crash
run_seeds() {
  local bin=$1 test=$2 log_dir=$3 size=${4:-small} seed rc
  for seed in $(cat "dv/unit/$test/SEEDS.$size" 2>/dev/null || cat "dv/unit/$test/SEEDS" 2>/dev/null || echo 1); do
    timeout "$seconds" "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      >"$log_dir/run.$seed.log" 2>&1
    rc=$?
    if [ $rc -eq 124 ]; then
      echo "timeout (seed $seed, no kill)"
      return
    elif [ $rc -ge 128 ]; then
      echo "crash (seed $seed, signal $((rc - 128)))"
      return
    elif [ $rc -ne 0 ]; then
      # An RTL assertion names its cbf_ file; the testbench's own checks name tb_
      if grep -m1 -E "%(Error|Fatal)" "$log_dir/run.$seed.log" | grep -qE "cbf_\w+\.sv:[0-9]+: Assertion failed"; then
        echo "killed (seed $seed, assertion)"
      elif grep -qiE "timeout|no progress|watchdog" "$log_dir/run.$seed.log"; then
        echo "killed (seed $seed, watchdog)"
      else
        echo "killed (seed $seed, check)"
      fi
      return
    fi
  done
  echo pass
}
export -f run_seeds

# Clean test: it must build and pass, or its mutants prove nothing
baseline() {
  local label=$1 test=${1%@*} size=small
  [ "$label" != "$test" ] && size=${label#*@}
  local bin="$build/$size/$test/Vtb_$test"
  if ! make -s --no-print-directory BUILD="$build" JOBS="$make_jobs" "$bin" >/dev/null 2>&1; then
    echo "$label build error"
    return
  fi
  echo "$label $(run_seeds "$bin" "$test" "$build/$size/$test" "$size")"
}
export -f baseline

mutant() {
  local id=$1 test=${2%@*} size=small dir="$build/mutant/$1" place result list
  [ "$2" != "$test" ] && size=${2#*@}
  list=$([ "$size" = full ] && echo cbf.f || echo cbf_small.f)
  rm -rf "$dir"
  mkdir -p "$dir"
  place=$(python3 dv/mutants/table.py apply "$id" "$dir")
  if [ "$place" = gone ]; then
    result="line gone"
  elif ! slang --top cbf_top -F "$dir/rtl/$list" -F dv/sim_models.f --error-limit 5 \
    >"$dir/slang.log" 2>&1; then
    # The simulator accepts some designs that the language refuses, such as a
    # constant index past an array's end, so slang judges the build as well
    result="build error (slang)"
  elif ! make -s --no-print-directory BUILD="$dir" JOBS="$make_jobs" RTL_SMALL="$dir/rtl/cbf_small.f" \
    RTL_FULL="$dir/rtl/cbf.f" "$dir/$size/$test/Vtb_$test" >"$dir/make.log" 2>&1; then
    result="build error"
  else
    result=$(run_seeds "$dir/$size/$test/Vtb_$test" "$test" "$dir/$size/$test" "$size")
    if [ "$result" = pass ] && [ -f "dv/mutants/equiv/$id.eqy" ]; then
      result="survived, $(EQY_JOBS=$make_jobs bash dv/mutants/equiv.sh "$build" "$id")"
      [ "$result" = "survived, proved equivalent by eqy" ] && result="equivalent (eqy)"
    elif [ "$result" = pass ]; then
      result=survived
    fi
    if [ "${place%% *}" = moved ]; then
      result="$result, line ${place#moved }"
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" >"$dir/result"
  printf '%s %-15s %s\n' "$id" "$2" "$result"
}
export -f mutant

start=$(date +%s)
echo "clean tests"
baselines=$(echo "$rows" | awk '{print $2}' | sort -u | xargs -P "$jobs" -I{} bash -c 'baseline {}')
echo "$baselines" | sed 's/^/  /'
broken=$(echo "$baselines" | awk '$2 != "pass" {print $1}')

echo "mutants"
echo "$rows" | while read -r id test waiver; do
  if echo "$broken" | grep -qx "$test"; then
    mkdir -p "$build/mutant/$id"
    printf '%s\tnot run (clean test fails)\n' "$id" >"$build/mutant/$id/result"
    echo "$id $test not run (clean test fails)" >&2
  else
    echo "$id $test"
  fi
done | xargs -P "$jobs" -L1 bash -c 'mutant "$0" "$1"'

results="$build/mutant/results.tsv"
echo "$rows" | while read -r id test waiver; do
  if [ -f "$build/mutant/$id/result" ]; then
    cat "$build/mutant/$id/result"
  else
    printf '%s\tnot run\n' "$id"
  fi
done >"$results"

killed=0
survived=0
waived=0
equivalent=0
known=0
bad=0
while IFS=$'\t' read -r id result; do
  waiver=$(echo "$rows" | awk -v id="$id" '$1 == id {print $3}')
  case $result in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) equivalent=$((equivalent + 1)) ;;
    survived*)
      survived=$((survived + 1))
      if [ "$waiver" = waived ]; then
        waived=$((waived + 1))
      elif grep -qx "mutant $id" dv/known_failures.txt 2>/dev/null; then
        # A survivor still without its test or proof, listed as a known issue
        known=$((known + 1))
        echo "KNOWN-FAIL mutant $id survived (listed in dv/known_failures.txt)"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
done <"$results"
[ $record -eq 1 ] && python3 dv/mutants/table.py record "$results"

# Every row must have its result, or the run proves nothing
total=$(wc -l <"$results" 2>/dev/null || echo 0)
expected=$(echo "$rows" | grep -c .)
if [ "$total" -ne "$expected" ] || [ "$expected" -eq 0 ]; then
  echo "FAIL: $total results for $expected mutants"
  exit 1
fi
echo "$killed killed, $survived survived ($waived waived, $known listed as known), $equivalent proved equivalent," \
  "$((total - killed - survived - equivalent)) not run or failed to run, $(( $(date +%s) - start )) s"
if [ $bad -ne 0 ]; then
  echo "FAIL: $bad mutants neither killed nor waived"
  exit 1
fi
echo "PASS"
