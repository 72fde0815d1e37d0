#!/usr/bin/env bash
# Builds each testbench of dv/benches.list with Verilator and runs the tests of dv/tests.list.
# Prints one PASS, FAIL or XFAIL line per test. XFAIL marks a test listed as a known issue.
# JOBS tests run at a time while the next bench builds. STOP_AT_FAIL=1 starts no test after a
# failure. A test that runs past TEST_TIMEOUT seconds fails.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${BUILD_DIR:-$root/build/sim}")
jobs=${JOBS:-2}
stop_at_fail=${STOP_AT_FAIL:-0}
test_timeout=${TEST_TIMEOUT:-600}
filter=${1:-}
mkdir -p "$build"
rm -f "$build"/*.verdict
# ccache keeps rebuilds of mutated copies short
command -v ccache >/dev/null 2>&1 && export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

declare -A built
build_bench() {
  local bench=$1
  [ -n "${built[$bench]:-}" ] && return "${built[$bench]}"
  local line flist top extra
  line=$(awk -v b="$bench" '$1 == b' "$root/dv/benches.list")
  if [ -z "$line" ]; then
    echo "FAIL build-$bench (not in dv/benches.list)"
    built[$bench]=1
    return 1
  fi
  read -r _ flist top extra <<<"$line"
  # A reused object folder keeps stale archive members, so every build starts clean
  rm -rf "${build:?}/$bench"
  if (cd "$root" && verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style \
      -j "$jobs" -O2 --x-assign unique --x-initial unique \
      -f "$flist" --top-module "$top" $extra \
      -Mdir "$build/$bench" -o sim) >"$build/$bench.log" 2>&1; then
    built[$bench]=0
  else
    echo "FAIL build-$bench (see $build/$bench.log)"
    tail -n 20 "$build/$bench.log" | sed 's/^/  /'
    built[$bench]=1
    echo FAIL >"$build/build-$bench.verdict"
  fi
  return "${built[$bench]}"
}

# One test: its verdict and measurements leave as a single write
run_test() {
  local bench=$1 name=$2 known=$3 rest=$4 log="$build/$1.$2.log" verdict out rc
  (cd "$build" && timeout "$test_timeout" "$build/$bench/sim" +verilator+rand+reset+2 +verilator+seed+1 \
    +CASES="$root/dv/tests/cases" $rest) </dev/null >"$log" 2>&1
  rc=$?
  if [ $rc = 124 ]; then
    # A wall-clock time-out fails the test but is no verdict on the design
    verdict=FAIL; out="FAIL $bench/$name (wall-clock time-out after $test_timeout s)"
  elif [ $rc = 0 ] && grep -q '^PASS' "$log" && ! grep -q -E '^FAIL|%Error|Assertion failed' "$log"; then
    if [ "$known" = 1 ]; then
      verdict=FAIL; out="FAIL $bench/$name (listed as known issue but passes)"
    else
      verdict=PASS; out="PASS $bench/$name"
    fi
  else
    if [ "$known" = 1 ]; then
      verdict=XFAIL; out="XFAIL $bench/$name (known issue)"
    else
      verdict=FAIL; out="FAIL $bench/$name (see $log)"
    fi
  fi
  echo "$verdict" >"$build/$bench.$name.verdict"
  out+=$'\n'$(grep -h '^MEASURE' "$log" 2>/dev/null | sed "s|^|  $bench/$name |")
  printf '%s\n' "${out%$'\n'}"
}

failed() { grep -q -x FAIL "$build"/*.verdict 2>/dev/null; }

while read -r bench name rest; do
  case "$bench" in ''|\#*) continue ;; esac
  [ -n "$filter" ] && [[ "$bench $name" != *$filter* ]] && continue
  [ "$stop_at_fail" = 1 ] && failed && break
  known=0
  if [[ "$rest" == *"#known"* ]]; then known=1; rest=${rest%%#known*}; fi
  build_bench "$bench" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  [ "$stop_at_fail" = 1 ] && failed && break
  run_test "$bench" "$name" "$known" "$rest" &
done < "$root/dv/tests.list"
wait
