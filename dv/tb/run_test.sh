#!/usr/bin/env bash
# Usage: dv/tb/run_test.sh TESTNAME [SEED]
set -u

test_name=${1:?usage: run_test.sh TESTNAME [SEED]}
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

build=build/tb
if [[ ! -f rtl/cz_top.f ]]; then
  echo "run_test.sh: rtl/cz_top.f not found, cannot build the design" >&2
  exit 2
fi
rtl_list=(-f rtl/cz_top.f)
binary=$build/Vtb_top

# Rebuild when any source is newer than the binary; the lock keeps parallel
# runs from building at the same time
mkdir -p "$build"
exec 9>"$build/.build.lock"
flock 9
stale=1
if [[ -x $binary ]]; then
  if [[ -z $(find rtl dv/tb dv/tests dv/model -newer "$binary" \( -name '*.sv' -o -name '*.svh' -o -name '*.f' \) -print -quit 2>/dev/null) ]]; then
    stale=0
  fi
fi
if [[ $stale == 1 ]]; then
  echo "building $binary"
  if ! verilator --binary --timing --assert -Wno-fatal \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    --build-jobs 2 -j 2 \
    -Irtl/common -Irtl/pkg -Idv/tb -Idv/tests \
    --top-module tb_top --Mdir "$build" -o Vtb_top \
    "${rtl_list[@]}" -f dv/tb/tb.f >"$build/build.log" 2>&1; then
    grep -E '%Error' "$build/build.log" | head -20 >&2
    echo "run_test.sh: build failed, see $build/build.log" >&2
    exit 2
  fi
fi
flock -u 9

mkdir -p "$build/logs"
log=$build/logs/${test_name}_${seed}.log
"$binary" +TEST="$test_name" +SEED="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+error+limit+100 >"$log" 2>&1
status=$?

verdict=fail
if [[ $status == 0 ]] && grep -q '^TEST PASSED' "$log" &&
  ! grep -qE '%Error|%Fatal|Assertion failed|^TEST FAILED' "$log"; then
  verdict=pass
fi
if [[ $verdict == pass ]]; then
  echo "$test_name seed $seed: PASSED"
  exit 0
fi
grep -E '%Error|%Fatal|%Warning|Assertion|^TEST' "$log" | head -30
echo "$test_name seed $seed: FAILED (exit $status, log $log)"
exit 1
