#!/usr/bin/env bash
# Runs every test at its sizes and seeds in coverage builds, then merges and reports.
set -u
build=$1
shift
mkdir -p "$build"
rm -f "$build"/*/*/cov.*.dat "$build/merged.dat"

# Tests named in COVERAGE_SKIP (as NAME@SIZE) are left out and reported. By default
# these are the full-size builds of the datapath, the interpolation slice and every
# top-level test, which take most of the run's time. The datapath and the first two
# top-level tests reached no further line or branch than the rest before the 8-tap
# array; the other full-size runs were not measured in coverage.
top_full=$(for dir in dv/unit/top_*/; do
  grep -qw full "$dir/SIZES" 2>/dev/null && printf '%s@full ' "$(basename "$dir")"
done)
skip=${COVERAGE_SKIP-datapath@full interp_slice@full $top_full}

# Builds and runs share the machine as in make test. A failed build or run fails the
# coverage run, but the data of the others is still merged and reported.
bash dv/run_tests.sh -c -x "$skip" "$build" "$@"
failed=$?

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
