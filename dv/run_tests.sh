#!/usr/bin/env bash
# Runs every line of a test list in parallel and prints one result line per test.
# List lines: [xfail] name [files top] seed [options...], files being a comma-separated
# list of file lists. Without files and top the
# list's defaults TB_FILES and TB_TOP apply. An xfail line is a known failure listed
# in doc/known_issues.rst and does not fail the run. The option @random_init asks
# for a random initial state of the design (SIM_RANDOM_INIT).
set -u
list=$1
out=$2
jobs=${JOBS:-4}
TB_FILES=${TB_FILES:-}
TB_TOP=${TB_TOP:-}
SIM_RANDOM_INIT=${SIM_RANDOM_INIT:-}
: "${SIM_RUN:?simulator command template not set}"
mkdir -p "$out"

run_one() {
  local line=$1 out=$2 known=0
  set -- $line
  if [ "$1" = xfail ]; then known=1; shift; fi
  local name=$1 files top seed
  if [[ $2 =~ ^[0-9]+$ ]]; then
    files=$TB_FILES top=$TB_TOP seed=$2
    shift 2
  else
    files=$2 top=$3 seed=$4
    shift 4
  fi
  local args=(+TEST=$name) arg
  for arg in "$@"; do
    if [ "$arg" = @random_init ]; then
      args+=(${SIM_RANDOM_INIT//\{seed\}/$seed})
    else
      args+=("$arg")
    fi
  done
  name=${name}_$seed
  local file_args=""
  for f in ${files//,/ }; do file_args+=" -f $f"; done
  local cmd=${SIM_RUN//\{files\}/$file_args}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{work\}/$out/$name.work}
  local start=$SECONDS status
  $cmd "${args[@]}" > "$out/$name.log" 2>&1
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
export SIM_RUN SIM_RANDOM_INIT TB_FILES TB_TOP

grep -v '^\s*#' "$list" | grep -v '^\s*$' \
  | xargs -P "$jobs" -I{} bash -c 'run_one "$1" "$2"' _ {} "$out" | tee "$out/results.txt"

passed=$(grep -c '^pass' "$out/results.txt")
failed=$(grep -c '^fail' "$out/results.txt")
known=$(grep -c '^xfail' "$out/results.txt")
echo "$passed passed, $failed failed"
[ "$known" -gt 0 ] && echo "$known known failures (doc/known_issues.rst)"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
