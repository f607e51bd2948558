#!/usr/bin/env bash
# Runs every line of a test list in parallel and prints one result line per test.
# List lines: [xfail] name files.f top seed [plusargs...]; an xfail line is a known
# failure listed in doc/known_issues.rst and does not fail the run.
set -u
list=$1
out=$2
jobs=${JOBS:-4}
: "${SIM_RUN:?simulator command template not set}"
mkdir -p "$out"

run_one() {
  local line=$1 out=$2 known=0
  set -- $line
  if [ "$1" = xfail ]; then known=1; shift; fi
  local name=$1 files=$2 top=$3 seed=$4
  shift 4
  local cmd=${SIM_RUN//\{files\}/$files}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{work\}/$out/$name.work}
  local start=$SECONDS status
  $cmd "$@" > "$out/$name.log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "PASSED" "$out/$name.log" && ! grep -q "FAILED" "$out/$name.log"; then
    result=pass
  else
    result=fail
  fi
  if [ $known -eq 1 ]; then
    [ $result = pass ] && result=xpass || result=xfail
  fi
  printf '%-6s %-40s %4ds  %s\n' "$result" "$name" $((SECONDS - start)) "$out/$name.log"
}
export -f run_one
export SIM_RUN

grep -v '^\s*#' "$list" | grep -v '^\s*$' \
  | xargs -P "$jobs" -I{} bash -c 'run_one "$1" "$2"' _ {} "$out" | tee "$out/results.txt"

passed=$(grep -c '^pass' "$out/results.txt")
failed=$(grep -c '^fail' "$out/results.txt")
known=$(grep -c '^xfail' "$out/results.txt")
echo "$passed passed, $failed failed"
[ "$known" -gt 0 ] && echo "$known known failures (doc/known_issues.rst)"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
