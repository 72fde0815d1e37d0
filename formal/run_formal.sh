#!/usr/bin/env bash
# Runs SymbiYosys tasks given as file:task, JOBS at a time, and prints one PASS or FAIL line per
# task in the order given: the depth of a bounded check, the kind of proof, or why it failed.
# A task that spends more than FORMAL_CPU seconds of CPU in one process, or ends undecided,
# fails. The limit counts CPU, not wall-clock time, so a loaded machine cannot end a proof early;
# three times the limit in wall-clock time is the backstop.
set -u
build=$(realpath -m "$1")
shift
jobs=${JOBS:-2}
limit=${FORMAL_CPU:-600}
cd "$(dirname "$0")"
mkdir -p "$build"
rm -f "$build"/*.verdict

config() { sby --dumpcfg "$1.sby" ${2:+"$2"} 2>/dev/null | awk -v k="$3" '$1 == k { print $2; exit }'; }

run_one() {
  local sby=${1%%:*} task= name log mode depth secs cpu result
  [[ "$1" == *:* ]] && task=${1#*:}
  name=$sby${task:+_$task}
  log=$build/$name.log
  if [ ! -f "$sby.sby" ]; then
    echo "FAIL formal/$name (no formal/$sby.sby)" >"$build/$name.verdict"
    return
  fi
  (ulimit -t "$limit"; timeout $((3 * limit)) sby -f "$sby.sby" $task -d "$build/$name") \
    >"$log" 2>&1
  mode=$(config "$sby" "$task" mode)
  depth=$(config "$sby" "$task" depth)
  depth=${depth:-20}
  secs=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\))$/\1/p' "$log" | tail -n 1)
  cpu=$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\))$/\1/p' "$log" | tail -n 1)
  if grep -q 'DONE (PASS' "$log"; then
    case "$mode" in
      bmc) result="no assertion fails in $depth steps (bounded)" ;;
      cover) result="$(grep -c 'Reached cover statement in step' "$log") cover statements reached in at most $depth steps" ;;
      prove)
        if grep -q 'successful proof by k-induction' "$log"; then
          result="proved by k-induction, depth $depth"
        else
          result="proved unbounded ($(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned [Pp][Aa][Ss][Ss].*/\1/p' "$log" | head -n 1))"
        fi ;;
      *) result="passed, mode $mode" ;;
    esac
    echo "PASS formal/$name $result [${secs:-?} s, CPU ${cpu:-?} s]" >"$build/$name.verdict"
  else
    result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -n 1)
    case "$result" in
      UNKNOWN) result="undecided" ;;
      TIMEOUT) result="timed out" ;;
      "") result="stopped at the CPU or wall-clock limit of $limit s" ;;
      *) result=$(echo "$result" | tr 'A-Z' 'a-z') ;;
    esac
    echo "FAIL formal/$name ($mode, $result; see $log)" >"$build/$name.verdict"
  fi
}

for run in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$run" &
done
wait
status=0
for run in "$@"; do
  sby=${run%%:*}
  task=
  [[ "$run" == *:* ]] && task=${run#*:}
  verdict=$build/$sby${task:+_$task}.verdict
  cat "$verdict" 2>/dev/null || echo "FAIL formal/$sby${task:+_$task} (no result)"
  grep -q '^PASS' "$verdict" 2>/dev/null || status=1
done
exit $status
