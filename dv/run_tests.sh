#!/usr/bin/env bash
# Builds and runs every unit and top-level test at the sizes it lists.
set -u
full_seeds=0
coverage=0
skip=" "
while getopts "fcx:" option; do
  case $option in
    f) full_seeds=1 ;;       # the full-size top-level seeds after the first
    c) coverage=1 ;;         # coverage builds, each run writing its own data
    x) skip=" $OPTARG " ;;   # NAME@SIZE list to leave out
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
build=$1
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
known=dv/known_failures.txt
cores=${TEST_CORES:-$(nproc)}
memory=${TEST_MEMORY_GB:-20}
started=$SECONDS

# Seeds of one test at one size. A top-level test at full size runs its first seed
# here and the rest only under -f, because each full-size run takes minutes.
seeds_of() {
  local name=$1 size=$2 seeds
  seeds=$(cat "dv/unit/$name/SEEDS.$size" 2>/dev/null || cat "dv/unit/$name/SEEDS" 2>/dev/null || echo 1)
  if [[ $name == top_* && $size == full ]]; then
    if [ $full_seeds -eq 1 ]; then
      echo "$seeds" | tr -s ' \n' '\n' | sed -n '2,$p'
    else
      echo "$seeds" | tr -s ' \n' '\n' | sed -n 1p
    fi
  elif [ $full_seeds -eq 0 ]; then
    echo "$seeds"
  fi
}

bench_of() {
  if [[ $1 == top_* ]]; then
    echo "$build/$2/top/Vtb_top"
  else
    echo "$build/$2/$1/Vtb_$1"
  fi
}

# Work list: each test at each size with its seeds, and the benches they need
labels=()
declare -A label_seeds=() bench_runs=() bench_seeds=()
for name in "$@"; do
  for size in $(cat "dv/unit/$name/SIZES" 2>/dev/null || echo "small full"); do
    label="$name@$size"
    if [[ $skip == *" $label "* ]]; then
      echo "SKIP $label"
      continue
    fi
    seeds=$(seeds_of "$name" "$size" | xargs)
    [ -n "$seeds" ] || continue
    labels+=("$label")
    label_seeds[$label]=$seeds
    bench=$(bench_of "$name" "$size")
    mkdir -p "$build/$size/$name"
    for seed in $seeds; do
      rm -f "$build/$size/$name/run.$seed.rc"
      bench_runs[$bench]+="$name $size $seed"$'\n'
      bench_seeds[$bench]=$(( ${bench_seeds[$bench]:-0} + 1 ))
    done
  done
done

# Benches longest first: full size, then the top level, then by number of runs
mapfile -t benches < <(for bench in "${!bench_runs[@]}"; do
  rank=${bench_seeds[$bench]}
  [[ $bench == */full/* ]] && rank=$((rank + 2000))
  [[ $bench == */top/Vtb_top ]] && rank=$((rank + 1000))
  echo "$rank $bench"
done | sort -k1,1nr -k2 | cut -d' ' -f2)

# Cost of a job in cores and gigabytes. The full-size top level is the longest
# build, so it gets more cores. A full-size build holds about 3 GB, and one with the
# whole interpolation array (the top level, the datapath and the array's own test)
# up to 14 GB, with compiler processes of nearly 5 GB each.
full_memory=${TEST_FULL_BUILD_GB:-3}
array_memory=${TEST_ARRAY_BUILD_GB:-14}
jobs_of() {
  if [[ $1 == */full/top/* ]]; then
    echo $((cores > 4 ? cores / 2 : 2))
  else
    echo "${TEST_BUILD_JOBS:-2}"
  fi
}
build_cost() {
  case $1 in
    */full/top/* | */full/datapath/* | */full/interp_slice/*) echo "$(jobs_of "$1") $array_memory" ;;
    */full/*) echo "$(jobs_of "$1") $full_memory" ;;
    *) echo "$(jobs_of "$1") 1" ;;
  esac
}
run_cost() {
  if [ "$1" = full ]; then echo "1 1"; else echo "1 0"; fi
}

build_one() {
  local bench=$1 options=()
  [ $coverage -eq 1 ] && options+=(COVERAGE=1)
  make -s --no-print-directory BUILD="$build" JOBS="$(jobs_of "$bench")" "${options[@]}" "$bench"
}

run_one() {
  local name=$1 size=$2 seed=$3 bench dir args=()
  bench=$(bench_of "$name" "$size")
  dir="$build/$size/$name"
  [[ $name == top_* ]] && args+=("+test=$name")
  [ $coverage -eq 1 ] && args+=("+verilator+coverage+file+$dir/cov.$seed.dat")
  local start=$SECONDS rc
  timeout 900 "$bench" "${args[@]}" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    >"$dir/run.$seed.log" 2>&1
  rc=$?
  echo "$rc $((SECONDS - start))" >"$dir/run.$seed.rc"
}

model_one() {
  make -s --no-print-directory -C dv/model/test BUILD="$build/model" >"$build/model.log" 2>&1
  echo $? >"$build/model.rc"
}

# Scheduler: runs of a built bench go first, then the next build, as long as the
# cores and the memory budget allow. A job that fits nowhere starts alone. Other
# work on the machine counts too, so a job also waits until the memory it needs is
# available.
declare -A job_cost=() job_bench=() bench_failed=()
used_cores=0
used_memory=0
ready=()
pending=("${benches[@]}")
runs_started=0
start_job() {
  local cost=$1 bench=$2
  shift 2
  "$@" &
  job_cost[$!]=$cost
  job_bench[$!]=$bench
  used_cores=$((used_cores + ${cost% *}))
  used_memory=$((used_memory + ${cost#* }))
}
# Returns 1 when the cores are short and 2 when the memory is
fits() {
  local cost=$1 available
  [ ${#job_cost[@]} -eq 0 ] && return 0
  [ $((used_cores + ${cost% *})) -le "$cores" ] || return 1
  available=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
  [ $((used_memory + ${cost#* })) -le "$memory" ] && [ "$available" -ge "${cost#* }" ] || return 2
}

rm -f "$build/model.rc" "$build/make.log"
[ $full_seeds -eq 0 ] && [ $coverage -eq 0 ] && start_job "1 1" "" model_one
while :; do
  while :; do
    if [ ${#ready[@]} -gt 0 ]; then
      read -r name size seed <<<"${ready[0]}"
      cost=$(run_cost "$size")
      fits "$cost" || break
      ready=("${ready[@]:1}")
      start_job "$cost" "" run_one "$name" "$size" "$seed"
      runs_started=$((runs_started + 1))
    else
      # Benches start in order. One that waits for memory lets the next ones by, but
      # one that waits for cores holds them up, or smaller builds would starve it.
      index=
      for candidate in "${!pending[@]}"; do
        fits "$(build_cost "${pending[$candidate]}")"
        status=$?
        [ $status -eq 0 ] && index=$candidate
        [ $status -ne 2 ] && break
      done
      [ -n "$index" ] || break
      bench=${pending[$index]}
      unset "pending[$index]"
      start_job "$(build_cost "$bench")" "$bench" build_one "$bench" >>"$build/make.log" 2>&1
    fi
  done
  [ ${#job_cost[@]} -eq 0 ] && break
  wait -n -p done_pid
  rc=$?
  cost=${job_cost[$done_pid]}
  used_cores=$((used_cores - ${cost% *}))
  used_memory=$((used_memory - ${cost#* }))
  bench=${job_bench[$done_pid]}
  unset "job_cost[$done_pid]" "job_bench[$done_pid]"
  if [ -n "$bench" ]; then
    if [ $rc -eq 0 ]; then
      mapfile -t -O ${#ready[@]} ready < <(printf '%s' "${bench_runs[$bench]}")
    else
      bench_failed[$bench]=1
    fi
  fi
done

# Report in test order, as the seeds of each ran
passed=0
failed=0
known_failed=0
if [ -f "$build/model.rc" ]; then
  if [ "$(cat "$build/model.rc")" = 0 ]; then
    echo "PASS model"
    passed=$((passed + 1))
  else
    echo "FAIL model (log $build/model.log)"
    tail -20 "$build/model.log"
    failed=$((failed + 1))
  fi
fi
for label in "${labels[@]}"; do
  name=${label%@*}
  size=${label#*@}
  dir="$build/$size/$name"
  bench=$(bench_of "$name" "$size")
  result=0
  logs=()
  if [ -n "${bench_failed[$bench]:-}" ] || [ ! -x "$bench" ]; then
    result=1
    log="$(dirname "$bench")/build.log"
    [ -f "$log" ] || log="$build/make.log"
  else
    for seed in ${label_seeds[$label]}; do
      log="$dir/run.$seed.log"
      logs+=("$log")
      if [ "$(cut -d' ' -f1 "$dir/run.$seed.rc" 2>/dev/null)" != 0 ]; then
        result=1
        break
      fi
    done
  fi
  if [ $result -eq 0 ]; then
    echo "PASS $label"
    # Measured figures that a test reports
    grep -h "per angle\|bias\|busy" "${logs[@]}" 2>/dev/null | grep -v "^\[" | head -8 | sed 's/^/    /'
    passed=$((passed + 1))
  elif grep -qx "$label" "$known" 2>/dev/null; then
    echo "KNOWN-FAIL $label (listed in $known)"
    known_failed=$((known_failed + 1))
  else
    echo "FAIL $label (log $log)"
    tail -20 "$log" 2>/dev/null
    failed=$((failed + 1))
  fi
done
echo "${#benches[@]} builds and $runs_started runs on $cores cores in $((SECONDS - started)) s"
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
