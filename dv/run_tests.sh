#!/usr/bin/env bash
# Builds and runs every unit and top-level test at the sizes it lists.
set -u
build=$1
shift
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0
mkdir -p "$build"

# Reference model self-test
if make -s --no-print-directory -C dv/model/test BUILD="$(cd "$build" && pwd)/model" >"$build/model.log" 2>&1; then
  echo "PASS model"
  passed=$((passed + 1))
else
  echo "FAIL model (log $build/model.log)"
  tail -20 "$build/model.log"
  failed=$((failed + 1))
fi

# Build every binary first, several at a time
bins=()
for name in "$@"; do
  for size in $(cat "dv/unit/$name/SIZES" 2>/dev/null || echo "small full"); do
    bins+=("$build/$size/$name/Vtb_$name")
  done
done
parallel=${TEST_PARALLEL:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}
make -s -k --no-print-directory -j "$parallel" JOBS=2 BUILD="$build" "${bins[@]}" >"$build/build.log" 2>&1

for name in "$@"; do
  sizes=$(cat "dv/unit/$name/SIZES" 2>/dev/null || echo "small full")
  for size in $sizes; do
    seeds=$(cat "dv/unit/$name/SEEDS.$size" 2>/dev/null || cat "dv/unit/$name/SEEDS" 2>/dev/null || echo "1")
    bin="$build/$size/$name/Vtb_$name"
    if ! make -s --no-print-directory BUILD="$build" "$bin" >/dev/null 2>"$build/$name.$size.err"; then
      result=1
      log="$build/$size/$name/build.log"
    else
      result=0
      for seed in $seeds; do
        log="$build/$size/$name/run.$seed.log"
        if ! timeout 900 "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1; then
          result=1
          break
        fi
      done
    fi
    label="$name@$size"
    if [ $result -eq 0 ]; then
      echo "PASS $label"
      # Measured figures that a test reports
      grep -h "per angle\|bias\|busy" "$build/$size/$name"/run.*.log 2>/dev/null | grep -v "^\[" | head -8 | sed 's/^/    /'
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
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
