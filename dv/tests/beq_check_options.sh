#!/usr/bin/env bash
# Elaborates beq_top with the simulator for every illegal and every legal
# value of each build option. SIM_RUN is the command template of the test
# runner ({files}, {top}, {seed}); the first argument is the output folder.
set -u
out=${1:-build/beq/options}
template=${SIM_RUN:-}
[ -n "$template" ] || { echo "no command template in SIM_RUN"; exit 1; }
mkdir -p "$out"

ILLEGAL="LANES=24 LANES=128 LANES=0 MLSD=2 FFE_POST=1 FFE_POST=9"
LEGAL="LANES=16 LANES=32 LANES=48 LANES=64 LANES=80 LANES=96 LANES=112 MLSD=0 MLSD=1
FFE_POST=2 FFE_POST=3 FFE_POST=4 FFE_POST=5 FFE_POST=6 FFE_POST=7 FFE_POST=8"

elaborate() {
  local option=$1 log=$2 cmd
  cmd=${template//\{files\}/-f rtl/beq_rtl.f}
  cmd=${cmd//\{top\}/beq_top}
  cmd=${cmd//\{seed\}/1}
  cmd=${cmd//\{work\}/$out/work}
  $cmd -G"$option" > "$log" 2>&1
}

failures=0

# ILLEGAL VALUES
for option in $ILLEGAL; do
  name=${option%%=*}
  log=$out/$(echo "$option" | tr = _).log
  if elaborate "$option" "$log"; then
    echo "FAIL   illegal $option elaborated"
    failures=$((failures + 1))
  elif ! grep -q "beq_param_error_${name}_must_be" "$log"; then
    echo "FAIL   illegal $option stopped without an error naming $name (see $log)"
    failures=$((failures + 1))
  else
    echo "pass   illegal $option refused"
  fi
done

# LEGAL VALUES
for option in $LEGAL; do
  log=$out/$(echo "$option" | tr = _).log
  if elaborate "$option" "$log" && ! grep -q "beq_param_error_" "$log"; then
    echo "pass   legal $option"
  else
    echo "FAIL   legal $option did not elaborate (see $log)"
    failures=$((failures + 1))
  fi
done

echo "$failures failures"
[ $failures -eq 0 ]
