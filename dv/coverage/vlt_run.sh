#!/usr/bin/env bash
# Verilator command for dv/run_tests.sh: vlt_run.sh WORK TOP SEED -f LIST... [-GNAME=VALUE...] [+ARGS...]
# Each bench and parameter set is built once under $VLT_BIN and shared by every test that uses it.
# With VLT_BUILD_ONLY set it only builds.
set -u
work=$1 top=$2 seed=$3
shift 3

files=() params=() args=()
while [ $# -gt 0 ]; do
  case $1 in
    -f) files+=(-f "$2"); shift 2 ;;
    -G*) params+=("$1"); shift ;;
    *) args+=("$1"); shift ;;
  esac
done

# BUILD NAME
option=default
for p in "${params[@]}"; do
  case $p in
    -GBG_MONITOR=0) option=no_bg ;;
    -GCM2_SEARCH=0) option=no_cm2 ;;
  esac
done
key=$top$(printf '%s' "${params[@]}" | tr -c 'A-Za-z0-9=_' '_')
bin_dir=${VLT_BIN:?build folder not set}/$key
mkdir -p "$bin_dir" "$work"

# COMPILE ONCE
# The first test of a build compiles it under the lock; the others wait and reuse it.
# A failed build leaves its log behind, so every later test fails at once.
# The wait is logged, so that the job times of the pool leave it out.
(
  start=$SECONDS
  flock 9
  [ $((SECONDS - start)) -gt 0 ] && echo "waited $((SECONDS - start)) s for build $key"
  if [ ! -x "$bin_dir/V$top" ] && [ ! -f "$bin_dir/failed" ]; then
    ${VERILATOR:-verilator} --binary --timing --assert --coverage-line --coverage-user \
      --timescale 1ps/1fs --x-initial unique --output-split-cfuncs 2000 \
      -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-ZERODLY \
      -j "${VLT_MAKE_JOBS:-2}" -MAKEFLAGS OPT_FAST=-O1 \
      --Mdir "$bin_dir/obj" -o "../V$top" --top-module "$top" \
      "${files[@]}" "${params[@]}" > "$bin_dir/build.log" 2>&1 \
      || touch "$bin_dir/failed"
  fi
) 9> "$bin_dir/lock"
if [ ! -x "$bin_dir/V$top" ]; then
  echo "Verilator build $key FAILED, see $bin_dir/build.log"
  exit 1
fi
if [ -n "${VLT_BUILD_ONLY:-}" ]; then
  echo "Verilator build $key PASSED"
  exit 0
fi

# BUILDS THE RUN COUNTS TOWARDS
# A default run of a bench without a build parameter counts towards the reduced
# build too, because its logic is the same there.
sources() {
  local list=$1 line
  while read -r line; do
    case $line in
      -f\ *) sources "${line#-f }" ;;
      *.v|*.sv) echo "$line" ;;
    esac
  done < "$list"
}
builds=$option
if [ "$option" = default ]; then
  bench=$(for ((i = 1; i < ${#files[@]}; i += 2)); do sources "${files[i]}"; done)
  grep -q BG_MONITOR $bench || builds+=" no_bg"
  grep -q CM2_SEARCH $bench || builds+=" no_cm2"
fi

# RUN
echo "$builds" > "$work/build"
"$bin_dir/V$top" +verilator+seed+"$seed" +verilator+coverage+file+"$work/coverage.dat" "${args[@]}"
