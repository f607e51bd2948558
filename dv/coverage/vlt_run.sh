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
# A Bataan-EQ run at any lane count other than 16 counts towards the build
# whose other options it has, so the default build is measured at the lane
# count of its coverage list.
option=default
case $top in
  beq_*) reduced="no_mlsd:MLSD lanes16:LANES post2:FFE_POST post8:FFE_POST" ;;
  *) reduced="no_bg:BG_MONITOR no_cm2:CM2_SEARCH" ;;
esac
for ((i = 1; i < ${#files[@]}; i += 2)); do
  case ${files[i]} in
    */beq_no_mlsd.f) option=no_mlsd ;;
    */beq_lanes16.f) option=lanes16 ;;
  esac
done
for p in "${params[@]}"; do
  case $p in
    -GBG_MONITOR=0) option=no_bg ;;
    -GCM2_SEARCH=0) option=no_cm2 ;;
    -GMLSD=0) option=no_mlsd ;;
    -GLANES=16) option=lanes16 ;;
    -GFFE_POST=2) option=post2 ;;
    -GFFE_POST=8) option=post8 ;;
  esac
done
key=$top$(printf '%s' "${files[@]}" "${params[@]}" | tr -c 'A-Za-z0-9=_' '_')
bin_dir=${VLT_BIN:?build folder not set}/$key
mkdir -p "$bin_dir" "$work"

# COMPILE
# Bench files carry no line coverage, which the report would drop anyway.
# The Bataan-EQ bench inlines every test into one coroutine of many megabytes,
# which takes the C++ compiler longer at -O1 than the whole design. Its runs
# last seconds, so that bench is compiled without optimization.
compile() {
  local optimize=-O1
  [ "$top" = beq_tb ] && optimize=-O0
  ${VERILATOR:-verilator} --binary --timing --assert --coverage-line --coverage-user \
    --timescale 1ps/1fs --x-initial unique --output-split-cfuncs 2000 \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-ZERODLY \
    -j "${VLT_MAKE_JOBS:-2}" -MAKEFLAGS "OPT_FAST=$optimize" \
    --Mdir "$bin_dir/obj" -o "../V$top" --top-module "$top" \
    "$(dirname "$0")/bench.vlt" "${files[@]}" "${params[@]}" > "$bin_dir/build.log" 2>&1
}

# COMPILE ONCE
# The first test of a build compiles it under the lock; the others wait and reuse it.
# A failed build leaves its log behind, so every later test fails at once.
# The wait is logged, so that the job times of the pool leave it out.
(
  start=$SECONDS
  flock 9
  [ $((SECONDS - start)) -gt 0 ] && echo "waited $((SECONDS - start)) s for build $key"
  if [ ! -x "$bin_dir/V$top" ] && [ ! -f "$bin_dir/failed" ]; then
    compile || touch "$bin_dir/failed"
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
  for build in $reduced; do
    grep -q "${build#*:}" $bench || builds+=" ${build%%:*}"
  done
fi

# RUN
# Registers behind the Bataan-EQ clock gates clear only on the falling edge
# of the synchronized reset, and a synchronizer that starts at 0 gives none.
# Every variable without an initializer therefore starts at all ones, unless
# the run asks for a random start.
if [[ $top == beq_* ]] && [[ " ${args[*]} " != *" +verilator+rand+reset+"* ]]; then
  args=(+verilator+rand+reset+1 "${args[@]}")
fi
echo "$builds" > "$work/build"
"$bin_dir/V$top" +verilator+seed+"$seed" +verilator+coverage+file+"$work/coverage.dat" "${args[@]}"
