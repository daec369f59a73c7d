#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the clean RTL with eqy, at the sizes in EQY_SIZES
# (small by default, as the unit tests run; "small full" takes about ten minutes more).
# Usage: equiv.sh BUILD ID; the mutant's copy of the RTL must be in BUILD/mutant/ID.
set -u
cd "$(dirname "$0")/../.."
build=$(cd "$1" && pwd)
id=$2
config=dv/mutants/equiv/$id.eqy
dir=$build/mutant/$id/eqy
[ -f "$config" ] || { echo "no proof for $id"; exit 1; }
[ -d "$build/mutant/$id/rtl" ] || { echo "no mutant copy for $id"; exit 1; }
mkdir -p "$dir"
for size in ${EQY_SIZES:-small}; do
  defines=""
  [ $size = small ] && defines="-D CBF_SMALL"
  sed -e "s#@GOLD@#$PWD/rtl#g" -e "s#@GATE@#$build/mutant/$id/rtl#g" -e "s#@DEFINES@#$defines#g" \
    "$config" >"$dir/$size.eqy"
  if ! (cd "$dir" && timeout 1200 eqy -f -j "${EQY_JOBS:-4}" $size.eqy >$size.log 2>&1) ||
    ! grep -q "DONE (PASS" "$dir/$size.log"; then
    echo "not proved at the $size size (log $dir/$size.log)"
    exit 1
  fi
done
echo "proved equivalent by eqy"
