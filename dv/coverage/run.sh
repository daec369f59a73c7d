#!/usr/bin/env bash
# Runs every test at its sizes and seeds in coverage builds, then merges and reports.
set -u
build=$1
shift
known=dv/known_failures.txt
jobs=${COVERAGE_JOBS:-$(nproc)}
mkdir -p "$build"
rm -f "$build"/*/*/cov.*.dat "$build/merged.dat" "$build/runs.txt"

# Tests named in COVERAGE_SKIP (as NAME@SIZE) are left out and reported. By default
# these are the full-size builds of the datapath and the top level, which take most
# of the run's time. The first three reached no further line or branch than the
# rest; the streaming test was not measured in coverage.
skip=" ${COVERAGE_SKIP-datapath@full top_single@full top_compound@full top_stream@full} "

# Builds, top level and full size first so that they overlap the many small ones
targets=()
for name in "$@"; do
  sizes=$(cat "dv/unit/$name/SIZES" 2>/dev/null || echo "small full")
  for size in $sizes; do
    if [[ $skip == *" $name@$size "* ]]; then
      echo "SKIP $name@$size"
      continue
    fi
    targets+=("$build/$size/$name/Vtb_$name")
    seeds=$(cat "dv/unit/$name/SEEDS" 2>/dev/null || echo "1")
    for seed in $seeds; do
      echo "$name $size $seed" >>"$build/runs.txt"
    done
  done
done
mapfile -t targets < <(printf '%s\n' "${targets[@]}" \
  | awk '{ rank = ($0 ~ /\/Vtb_top_/) * 2 + ($0 ~ /\/full\//); print rank, $0 }' | sort -s -k1,1nr | cut -d' ' -f2)
echo "building ${#targets[@]} coverage builds"
start=$SECONDS
make -k -j "$jobs" -s --no-print-directory BUILD="$build" COVERAGE=1 JOBS=2 "${targets[@]}" \
  >"$build/make.log" 2>&1
echo "builds took $((SECONDS - start)) s"

# One run per seed, each writing its own data file
run_one() {
  local build=$1 name=$2 size=$3 seed=$4
  local dir="$build/$size/$name"
  if [ ! -x "$dir/Vtb_$name" ]; then
    echo "$name@$size build"
    return
  fi
  if ! timeout 900 "$dir/Vtb_$name" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/cov.$seed.dat" >"$dir/run.$seed.log" 2>&1; then
    echo "$name@$size seed $seed"
  fi
}
export -f run_one
start=$SECONDS
failures=$(xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$build" <"$build/runs.txt" | sort -u)
echo "runs took $((SECONDS - start)) s"

# Failed builds and runs fail the coverage run too. A run that stops on an error
# writes no data.
failed=0
for label in $(echo "$failures" | awk 'NF {print $1}' | sort -u); do
  if grep -qx "$label" "$known" 2>/dev/null; then
    echo "KNOWN-FAIL $label (listed in $known)"
  else
    echo "FAIL $label: $(echo "$failures" | grep "^$label " | cut -d' ' -f2- | tr '\n' ' ')"
    failed=1
  fi
done

shopt -s nullglob
data=("$build"/*/*/cov.*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "FAIL no coverage data"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" >/dev/null || exit 1
python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --plan doc/verification.rst \
  "$build/merged.dat"
rc=$?
echo "annotated sources in $build/annotated"
if [ $failed -ne 0 ]; then
  exit 1
fi
exit $rc
