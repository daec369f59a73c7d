#!/usr/bin/env bash
# Runs every test in coverage builds (top-level tests at their first seed), then merges and reports.
set -u
build=$1
shift
mkdir -p "$build"
rm -f "$build"/*/*/cov.*.dat "$build/merged.dat"

# Tests named in COVERAGE_SKIP (as NAME@SIZE) are left out and reported. By default
# these are the full-size builds, which took about half the run's CPU time, except
# the delay generator's, whose branches for the full aperture the reduced build
# cannot reach.
full=$(for dir in dv/unit/*/; do
  name=$(basename "$dir")
  [ "$name" = delay_gen ] || printf '%s@full ' "$name"
done)
skip=${COVERAGE_SKIP-$full}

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
