#!/usr/bin/env bash
# Builds and runs every unit and top-level test at the sizes it lists.
set -u
full_seeds=0 coverage=0 skip=" "
while getopts "fcx:" option; do
  case $option in
    f) full_seeds=1 ;;       # the full-size runs that the per-landing list leaves out
    c) coverage=1 ;;         # coverage builds, each run writing its own data
    x) skip=" $OPTARG " ;;   # NAME@SIZE list to leave out
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
cores=${TEST_CORES:-$(nproc)}
memory=${TEST_MEMORY_GB:-20}
started=$SECONDS

# The full-size top-level model runs on this many threads, each taking a core
top_threads=${TEST_TOP_THREADS:-$(make -s --no-print-directory print-TOP_THREADS)}

# Work list. At full size only the tests of dv/ci_full.txt run, their first seed,
# because full-size runs take minutes to hours; -f runs every other full-size seed
# and nothing at the reduced size. Coverage runs every size and seed of the unit
# tests and the first seed of each top-level test, whose other seeds repeat the same
# scenario with other random traffic. Every job is queued with the cores and
# gigabytes it takes.
ci_full=" $(grep -v '^#' dv/ci_full.txt | tr '\n' ' ') "
labels=()
declare -A label_seeds=() label_bench=() bench_runs=()
for name in "$@"; do
  for size in $(cat "dv/unit/$name/SIZES" 2>/dev/null || echo "small full"); do
    label="$name@$size"
    [[ $skip == *" $label "* ]] && { echo "SKIP $label"; continue; }
    seeds=($(cat "dv/unit/$name/SEEDS.$size" 2>/dev/null || cat "dv/unit/$name/SEEDS" 2>/dev/null || echo 1))
    if [ $coverage -eq 1 ]; then
      [[ $name == top_* ]] && seeds=("${seeds[0]}")
    elif [ $size = full ] && [[ $ci_full == *" $name "* ]]; then
      [ $full_seeds -eq 1 ] && seeds=("${seeds[@]:1}") || seeds=("${seeds[0]}")
    elif [ $size = full ]; then
      [ $full_seeds -eq 1 ] || seeds=()
    elif [ $full_seeds -eq 1 ]; then
      seeds=()
    fi
    [ ${#seeds[@]} -gt 0 ] || continue
    bench=$build/$size/$name/Vtb_$name
    [[ $name == top_* ]] && bench=$build/$size/top/Vtb_top
    labels+=("$label")
    label_seeds[$label]=${seeds[*]}
    label_bench[$label]=$bench
    mkdir -p "$build/$size/$name"
    run_gb=$([ "$size" = full ] && echo 1 || echo 0)
    run_cores=1
    [[ $bench == */full/top/* ]] && run_cores=$top_threads
    for seed in "${seeds[@]}"; do
      rm -f "$build/$size/$name/run.$seed.rc"
      bench_runs[$bench]+="$run_cores $run_gb run_seed $bench $name $size $seed"$'\n'
    done
  done
done

# Builds longest first: full size, then the top level, then by number of runs. The
# full-size top level gets half the cores. A full-size build holds about 3 GB. The
# full-size top level peaks at 5 GB in Verilator, since its files are compiled one
# at a time once Verilator has exited. The datapath and slice builds, which hold
# the whole interpolation array, are still given the 14 GB measured when their
# files were compiled in a few large groups.
mapfile -t queue < <(for bench in "${!bench_runs[@]}"; do
  rank=$(grep -c . <<<"${bench_runs[$bench]}")
  jobs=${TEST_BUILD_JOBS:-2}
  gb=1
  case $bench in
    */full/top/*) rank=$((rank + 3000)) jobs=$((cores > 4 ? cores / 2 : 2)) gb=${TEST_TOP_BUILD_GB:-6} ;;
    */full/datapath/* | */full/interp_slice/*) rank=$((rank + 2000)) gb=${TEST_ARRAY_BUILD_GB:-14} ;;
    */full/*) rank=$((rank + 2000)) gb=${TEST_FULL_BUILD_GB:-3} ;;
    */top/*) rank=$((rank + 1000)) ;;
  esac
  echo "$rank $jobs $gb build_bench $bench"
done | sort -k1,1nr -k5 | cut -d' ' -f2-)

build_bench() {
  make -s --no-print-directory BUILD="$build" JOBS="$job_cores" TOP_THREADS="$top_threads" \
    $([ $coverage -eq 1 ] && echo COVERAGE=1) "$1" >>"$build/make.log" 2>&1
}
# The wall-clock limit is only a backstop for a simulator that stops advancing, because
# the testbenches' cycle watchdogs find hangs. It allows three times a run's cycle
# count, from its test's CYCLES file, at 200 cycles a second at full size and 2,000 at
# the reduced size, and never less than 900 s.
run_seed() {
  local log="$build/$3/$2/run.$4.log" args=() start=$SECONDS cycles rate limit
  cycles=$(awk -v size="$3" '$1 == size { print $2 }' "dv/unit/$2/CYCLES" 2>/dev/null)
  rate=$([ "$3" = full ] && echo 200 || echo 2000)
  limit=$((3 * ${cycles:-0} / rate))
  [ $limit -ge 900 ] || limit=900
  [[ $2 == top_* ]] && args+=("+test=$2")
  [ $coverage -eq 1 ] && args+=("+verilator+coverage+file+$build/$3/$2/cov.$4.dat")
  timeout "$limit" "$1" "${args[@]}" +seed="$4" +verilator+seed+"$4" +verilator+rand+reset+2 >"$log" 2>&1
  echo "$? $((SECONDS - start))" >"${log%.log}.rc"
}
model_test() {
  make -s --no-print-directory -C dv/model/test BUILD="$build/model" >"$build/model.log" 2>&1
  echo $? >"$build/model.rc"
}

# Jobs start in queue order within the cores and the memory budget, and the runs of
# a built bench go to the front. A job short of memory lets the next ones by, one
# short of cores holds them up so that large builds are not starved, and a job that
# fits nowhere starts alone. Memory that other work on the machine holds counts too.
declare -A running=() bench_failed=()
used=(0 0)
runs_started=0
rm -f "$build/model.rc" "$build/make.log"
[ $full_seeds -eq 0 ] && [ $coverage -eq 0 ] && queue=("1 1 model_test" "${queue[@]}")
while :; do
  i=0
  while [ $i -lt ${#queue[@]} ]; do
    read -ra job <<<"${queue[$i]}"
    busy=${#running[@]}
    [ "$busy" -eq 0 ] || [ $((used[0] + job[0])) -le "$cores" ] || break
    available=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
    if [ "$busy" -gt 0 ] && { [ $((used[1] + job[1])) -gt "$memory" ] || [ "$available" -lt "${job[1]}" ]; }; then
      i=$((i + 1))
      continue
    fi
    queue=("${queue[@]:0:i}" "${queue[@]:i+1}")
    [ "${job[2]}" = run_seed ] && runs_started=$((runs_started + 1))
    job_cores=${job[0]}
    "${job[@]:2}" &
    running[$!]=${job[*]}
    used=($((used[0] + job[0])) $((used[1] + job[1])))
  done
  [ ${#running[@]} -eq 0 ] && break
  wait -n -p done_pid
  rc=$?
  read -ra job <<<"${running[$done_pid]}"
  unset "running[$done_pid]"
  used=($((used[0] - job[0])) $((used[1] - job[1])))
  [ "${job[2]}" = build_bench ] || continue
  [ $rc -eq 0 ] || bench_failed[${job[3]}]=1
  mapfile -t runs < <([ $rc -eq 0 ] && printf '%s' "${bench_runs[${job[3]}]}")
  queue=("${runs[@]}" "${queue[@]}")
done

# Report in test order, as the seeds of each ran
passed=0 failed=0 known_failed=0
report() {
  if [ "$2" = 0 ]; then
    echo "PASS $1"
    # Measured figures that a test reports
    [ $# -lt 4 ] || grep -h "per angle\|bias\|busy" "${@:4}" | grep -v "^\[" | head -8 | sed 's/^/    /'
    passed=$((passed + 1))
  elif [[ $1 == *@* ]] && grep -qx "$1" dv/known_failures.txt 2>/dev/null; then
    echo "KNOWN-FAIL $1 (listed in dv/known_failures.txt)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $1 (log $3)"
    tail -20 "$3" 2>/dev/null
    failed=$((failed + 1))
  fi
}
[ -f "$build/model.rc" ] && report model "$(cat "$build/model.rc")" "$build/model.log"
for label in "${labels[@]}"; do
  bench=${label_bench[$label]}
  log="$(dirname "$bench")/build.log"
  [ -f "$log" ] || log="$build/make.log"
  result=$([ -z "${bench_failed[$bench]:-}" ] && [ -x "$bench" ] && echo 0)
  logs=()
  for seed in ${label_seeds[$label]}; do
    [ "$result" = 0 ] || break
    log="$build/${label#*@}/${label%@*}/run.$seed.log"
    logs+=("$log")
    result=$(cut -d' ' -f1 "${log%.log}.rc" 2>/dev/null)
  done
  report "$label" "$result" "$log" "${logs[@]}"
done
echo "${#bench_runs[@]} builds and $runs_started runs on $cores cores in $((SECONDS - started)) s"
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
