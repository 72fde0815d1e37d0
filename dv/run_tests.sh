#!/usr/bin/env bash
# Builds each testbench of dv/benches.list with Verilator and runs the tests of dv/tests.list.
# Prints one PASS, FAIL or XFAIL line per test. XFAIL marks a test listed as a known issue.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/sim}
jobs=${JOBS:-2}
filter=${1:-}
mkdir -p "$build"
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
  fi
  return "${built[$bench]}"
}

while read -r bench name rest; do
  case "$bench" in ''|\#*) continue ;; esac
  [ -n "$filter" ] && [[ "$bench $name" != *$filter* ]] && continue
  known=0
  if [[ "$rest" == *"#known"* ]]; then known=1; rest=${rest%%#known*}; fi
  build_bench "$bench" || continue
  log="$build/$bench.$name.log"
  if (cd "$build" && timeout 600 "$build/$bench/sim" +verilator+rand+reset+2 +verilator+seed+1 +CASES="$root/dv/tests/cases" $rest) \
      >"$log" 2>&1 && grep -q '^PASS' "$log" && ! grep -q -E '^FAIL|%Error|Assertion failed' "$log"; then
    if [ $known = 1 ]; then echo "FAIL $bench/$name (listed as known issue but passes)"; else echo "PASS $bench/$name"; fi
  else
    if [ $known = 1 ]; then echo "XFAIL $bench/$name (known issue)"; else echo "FAIL $bench/$name (see $log)"; fi
  fi
  grep -h '^MEASURE' "$log" 2>/dev/null | sed "s|^|  $bench/$name |"
done < "$root/dv/tests.list"
