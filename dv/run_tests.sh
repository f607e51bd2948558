#!/usr/bin/env bash
# Runs test lists and make targets in one pool of JOBS processes, longest first,
# and prints one result line per job.
#
#   run_tests.sh LIST OUT                    one list, with TB_FILES and TB_TOP
#   run_tests.sh SUITE... [@TARGET[:AFTER]...]
#
# A suite is LIST:OUT[:FILES:TOP[:KIND]]. FILES (a comma-separated list of file
# lists) and TOP are the bench of short lines (name seed options); "-" or empty
# means every line names its own. KIND picks the command templates ${KIND}_RUN
# and ${KIND}_RANDOM_INIT (default SIM). A target runs "make TARGET" and passes
# on exit 0; with AFTER, the output folder of a suite, it starts once every test
# of that suite has ended. Its log is in $POOL_OUT (default build/ci).
#
# List lines: [xfail] name [files top] seed [options...]. An xfail line is a
# known failure listed in doc/known_issues.rst and does not fail the run. The
# option @random_init asks for a random initial state of the design.
#
# Jobs start in order of their time in $POOL_TIMES (seconds and the log path
# under $POOL_ROOT, one job a line); a job not found there counts as
# POOL_DEFAULT_TIME seconds. Targets with AFTER start last.
set -u
jobs=${JOBS:-4}
POOL_OUT=${POOL_OUT:-build/ci}
POOL_ROOT=${POOL_ROOT:-build}
POOL_TIMES=${POOL_TIMES:-}
POOL_DEFAULT_TIME=${POOL_DEFAULT_TIME:-60}
MAKE=${MAKE:-make}

if [ $# -eq 2 ] && [[ $1 != *:* && $1 != @* && $2 != *:* && $2 != @* ]]; then
  set -- "$1:$2:${TB_FILES:-}:${TB_TOP:-}"
fi
[ $# -gt 0 ] || { echo "usage: run_tests.sh SUITE... [@TARGET[:AFTER]...]"; exit 2; }

# ONE TEST
run_one() {
  local out=$1 files=$2 top=$3 kind=$4 line=$5 known=0
  local template=${kind}_RUN init=${kind}_RANDOM_INIT
  template=${!template:-} init=${!init:-}
  set -- $line
  if [ "$1" = xfail ]; then known=1; shift; fi
  local name=$1 seed
  if [[ $2 =~ ^[0-9]+$ ]]; then
    seed=$2
    shift 2
  else
    files=$2 top=$3 seed=$4
    shift 4
  fi
  local args=(+TEST=$name) arg result
  for arg in "$@"; do
    if [ "$arg" = @random_init ]; then
      args+=(${init//\{seed\}/$seed})
    else
      args+=("$arg")
    fi
  done
  name=${name}_$seed
  local file_args=""
  for f in ${files//,/ }; do file_args+=" -f $f"; done
  local cmd=${template//\{files\}/$file_args}
  cmd=${cmd//\{top\}/$top}
  cmd=${cmd//\{seed\}/$seed}
  cmd=${cmd//\{work\}/$out/$name.work}
  local start=$SECONDS
  if [ -z "$template" ]; then
    echo "no command template ${kind}_RUN" > "$out/$name.log"
    result=fail
  elif [ "$files" = - ] || [ -z "$files" ]; then
    echo "no bench for a short line: $line" > "$out/$name.log"
    result=fail
  elif $cmd "${args[@]}" > "$out/$name.log" 2>&1 && grep -q "PASSED" "$out/$name.log" \
      && ! grep -q "FAILED" "$out/$name.log"; then
    result=pass
  else
    result=fail
  fi
  if [ $known -eq 1 ]; then
    [ $result = pass ] && result=xpass || result=xfail
  fi
  report "$out" "$(printf '%-6s %-40s %4ds  %s' "$result" "$name" $((SECONDS - start)) "$out/$name.log")"
}

# ONE MAKE TARGET
run_target() {
  local target=$1 after=$2 result start
  if [ -n "$after" ]; then
    while [ "$(wc -l < "$after/results.txt")" -lt "$(cat "$after/jobs")" ]; do sleep 2; done
  fi
  start=$SECONDS
  if $MAKE --no-print-directory "$target" > "$POOL_OUT/$target.log" 2>&1; then result=pass; else result=fail; fi
  report "$POOL_OUT" "$(printf '%-6s %-40s %4ds  %s' "$result" "$target" $((SECONDS - start)) "$POOL_OUT/$target.log")"
}

# Result lines go to the screen and to the results of their folder. Appends of
# one short line are atomic, so the parallel jobs need no lock.
report() {
  echo "$2"
  echo "$2" >> "$1/results.txt"
}

run_job() {
  local cost list out files top kind line
  IFS=$'\t' read -r cost list out files top kind line <<< "$1"
  if [ "$list" = @ ]; then
    JOBS=$files run_target "$top" "$kind"
  else
    run_one "$out" "$files" "$top" "$kind" "$line"
  fi
}
export -f run_one run_target report run_job
export POOL_OUT MAKE

# JOBS
# Each line: time, then list, folder, files, top and kind of a test, or "@",
# folder, job count, target and AFTER of a target.
declare -A times=()
if [ -n "$POOL_TIMES" ] && [ -f "$POOL_TIMES" ]; then
  while read -r seconds path; do
    [[ $seconds =~ ^[0-9]+$ ]] && times[$path]=$seconds
  done < "$POOL_TIMES"
fi
cost() {
  echo "${times[${1#"$POOL_ROOT"/}]:-$POOL_DEFAULT_TIME}"
}

queue=$(mktemp)
trap 'rm -f "$queue" "$queue.targets" "$queue.kept"' EXIT
outs=()
for spec in "$@"; do
  if [[ $spec == @* ]]; then
    mkdir -p "$POOL_OUT"
    touch "$POOL_OUT/results.txt"
    target=${spec#@} after=
    [[ $target == *:* ]] && { after=${target#*:}; target=${target%%:*}; }
    echo "$target" >> "$queue.targets"
    if [ -n "$after" ]; then
      printf -- '-1\t@\t%s\t%s\t%s\t%s\t\n' "$POOL_OUT" "$jobs" "$target" "$after"
    else
      printf '%s\t@\t%s\t1\t%s\t\t\n' "$(cost "$POOL_OUT/$target")" "$POOL_OUT" "$target"
    fi
    continue
  fi
  IFS=: read -r list out files top kind <<< "$spec"
  [ -f "$list" ] || { echo "no test list $list"; exit 2; }
  mkdir -p "$out"
  : > "$out/results.txt"
  outs+=("$out")
  count=0
  while read -r line; do
    read -ra words <<< "$line"
    [ "${words[0]}" = xfail ] && words=("${words[@]:1}")
    if [[ ${words[1]} =~ ^[0-9]+$ ]]; then name=${words[0]}_${words[1]}; else name=${words[0]}_${words[3]}; fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(cost "$out/$name")" "$list" "$out" "${files:--}" "${top:--}" \
      "${kind:-SIM}" "$line"
    count=$((count + 1))
  done < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
  echo $count > "$out/jobs"
done > "$queue" || exit 2

# Targets of this run replace their lines of an earlier run.
if [ -f "$queue.targets" ]; then
  awk 'NR == FNR { target[$1] = 1; next } !($2 in target)' "$queue.targets" "$POOL_OUT/results.txt" > "$queue.kept"
  cat "$queue.kept" > "$POOL_OUT/results.txt"
fi

# RUN
sort -t $'\t' -k1,1nr -s "$queue" | xargs -P "$jobs" -d '\n' -I{} bash -c 'run_job "$1"' _ {}

# SUMMARY
status=0
total_passed=0
total_failed=0
for out in "${outs[@]}"; do
  passed=$(grep -c '^pass' "$out/results.txt")
  failed=$(grep -c '^fail' "$out/results.txt")
  known=$(grep -c '^xfail' "$out/results.txt")
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  line="$out: $passed passed, $failed failed"
  [ "$known" -gt 0 ] && line+=", $known known failures (doc/known_issues.rst)"
  echo "$line"
  [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ] || status=1
done
if [ -f "$queue.targets" ]; then
  awk 'NR == FNR { target[$1] = 1; next } $2 in target' "$queue.targets" "$POOL_OUT/results.txt" > "$queue.kept"
  passed=$(grep -c '^pass' "$queue.kept")
  failed=$(grep -c '^fail' "$queue.kept")
  echo "$POOL_OUT: $passed targets passed, $failed failed"
  [ "$failed" -eq 0 ] && [ "$passed" -eq "$(wc -l < "$queue.targets")" ] || status=1
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
fi
[ "${#outs[@]}" -gt 1 ] || [ -f "$queue.targets" ] && echo "total: $total_passed passed, $total_failed failed"
exit $status
