#!/usr/bin/env bash
# Builds each testbench of dv/benches.list with Verilator and runs the tests of dv/tests.list.
# Prints one PASS, FAIL or XFAIL line per test with its run time. XFAIL marks a test listed as a
# known issue. JOBS tests run at a time while the next bench builds. STOP_AT_FAIL=1 starts no
# test after a failure. A test that runs past TEST_TIMEOUT seconds fails. COVERAGE=1 builds with
# line, branch and user coverage, and each test leaves its data in cov/ of the build folder.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${BUILD_DIR:-$root/build/sim}")
jobs=${JOBS:-2}
stop_at_fail=${STOP_AT_FAIL:-0}
test_timeout=${TEST_TIMEOUT:-600}
coverage=${COVERAGE:-0}
filter=${1:-}
mkdir -p "$build/cov"
rm -f "$build"/*.verdict "$build"/cov/*.dat
printf '%s\n' "$filter" >"$build/run.filter"
command -v ccache >/dev/null 2>&1 && export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Generated files past this many lines hold one function that Verilator cannot split (the
# top-level test program is one coroutine with every test task inlined). gcc needs ten minutes
# to optimize it and 76 s not to, so such files compile at -O0.
big_cpp_lines=50000

# Only generated files whose text changed are copied into the bench folder, so make recompiles
# just those. Files that Verilator no longer writes go, with their objects.
sync_generated() {
  local stage=$1 dir=$2 f name
  for f in "$stage"/*; do
    name=${f##*/}
    cmp -s "$f" "$dir/$name" || cp -p "$f" "$dir/$name"
  done
  for f in "$dir"/*.cpp "$dir"/*.h; do
    [ -e "$f" ] || continue
    name=${f##*/}
    [ -e "$stage/$name" ] || rm -f "$f" "${f%.*}.o" "${f%.*}.d"
  done
}

declare -A built
build_bench() {
  local bench=$1
  [ -n "${built[$bench]:-}" ] && return "${built[$bench]}"
  local line flist top opt extra dir stage cov_opts stamp big t0 t1 t2 f
  line=$(awk -v b="$bench" '$1 == b' "$root/dv/benches.list")
  if [ -z "$line" ]; then
    echo "FAIL build-$bench (not in dv/benches.list)"
    built[$bench]=1
    return 1
  fi
  read -r _ flist top opt extra <<<"$line"
  dir=$build/$bench
  stage=$build/$bench.stage
  cov_opts=""
  [ "$coverage" = 1 ] && cov_opts="--coverage-line --coverage-user dv/coverage.vlt"
  # A change of options or tool rebuilds the bench from nothing
  stamp="$(verilator --version) | $opt | $cov_opts | $extra"
  if [ "$(cat "$dir/build.stamp" 2>/dev/null)" != "$stamp" ]; then
    rm -rf "${dir:?}"
    mkdir -p "$dir"
    printf '%s\n' "$stamp" >"$dir/build.stamp"
  fi
  rm -rf "${stage:?}"
  t0=$(date +%s)
  if (cd "$root" && verilator --cc --exe --main --timing --assert -Wno-fatal -Werror-USERERROR \
      -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique $cov_opts \
      -f "$flist" --top-module "$top" $extra -Mdir "$stage" -o sim) >"$build/$bench.log" 2>&1; then
    t1=$(date +%s)
    sync_generated "$stage" "$dir"
    rm -rf "${stage:?}"
    # A reused archive keeps members of objects that are gone
    rm -f "$dir"/*__ALL.a
    big=""
    for f in "$dir"/*.cpp; do
      [ "$(wc -l <"$f")" -gt "$big_cpp_lines" ] && big+=" $(basename "${f%.cpp}").o"
    done
    # A big file takes the -O0 options and precompiled header of the slow files. OPT_FAST from
    # the command line wins over a target's own value unless that is an override, and private
    # keeps the value from the shared header that the file also needs.
    big_rules=()
    [ -n "$big" ] && big_rules=(--eval="$big: private override OPT_FAST = \$(OPT_SLOW)"
      --eval="$big: private VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)"
      --eval="$big: V${top}__pch.h.slow.gch")
    if make -C "$dir" -f "V$top.mk" -j "$jobs" OPT_FAST="$opt" OPT_SLOW=-O0 "${big_rules[@]}" \
        sim >>"$build/$bench.log" 2>&1; then
      t2=$(date +%s)
      echo "  build-$bench: Verilator $((t1 - t0)) s, C++ $((t2 - t1)) s at $opt${big:+ (-O0:$big)}"
      built[$bench]=0
      return 0
    fi
  fi
  echo "FAIL build-$bench (see $build/$bench.log)"
  tail -n 20 "$build/$bench.log" | sed 's/^/  /'
  built[$bench]=1
  echo FAIL >"$build/build-$bench.verdict"
  return 1
}

# One test: its verdict and measurements leave as a single write
run_test() {
  local bench=$1 name=$2 known=$3 rest=$4 log="$build/$1.$2.log" verdict out rc t0 secs
  t0=$(date +%s)
  (cd "$build" && timeout "$test_timeout" "$build/$bench/sim" +verilator+rand+reset+2 +verilator+seed+1 \
    +verilator+coverage+file+"$build/cov/$bench.$name.dat" +CASES="$root/dv/tests/cases" $rest) \
    </dev/null >"$log" 2>&1
  rc=$?
  secs=$(($(date +%s) - t0))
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
  # Coverage counts passing tests only
  [ "$verdict" = PASS ] || rm -f "$build/cov/$bench.$name.dat"
  echo "$verdict" >"$build/$bench.$name.verdict"
  out+=" [$secs s]"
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
