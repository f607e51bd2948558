#!/usr/bin/env bash
set -u
table=$1
out=$2
shift 2
: "${SIM_RUN:?simulator command template not set}"
export SIM_RUN OUT=$out UNITS=" $* " LIMIT=${MUTANT_TIMEOUT:-900} ROOT=$PWD
mkdir -p "$out"

# A copy of the tree with its own rtl/, so that the test's file lists find the copy
make_copy() {
  rm -rf "$1" && mkdir -p "$1" && cp -r "$ROOT/rtl" "$1/rtl"
  for entry in "$ROOT"/*; do
    case ${entry##*/} in rtl | build) ;; *) ln -s "$entry" "$1/${entry##*/}" ;; esac
  done
}

# Test lists and the testbench of their short lines (name seed options).
# MUTANT_LISTS replaces them for another block's table.
TEST_LISTS=${MUTANT_LISTS:-"dv/unit/units.list:- dv/tests/tests.list:${TB_FILES:-}:${TB_TOP:-}
  dv/tests/recovery.list:rtl/blt_rtl.f,dv/tb/tb_link.f:tb_link
  dv/tests/regs.list:rtl/blt_rtl.f,dv/tb/tb_link.f:tb_link"}
export TEST_LISTS

# Result of one test in one copy: pass, fail, no-verdict or timeout. A test is
# a name, which runs its first line, or name/seed for one line of that name.
# A short line is written out with its list's testbench.
run_test() {
  local dir=$1 name=${2%%/*} seed= line entry list bench status
  [[ $2 == */* ]] && seed=${2#*/}
  for entry in $TEST_LISTS; do
    list=${entry%%:*} bench=${entry#*:}
    line=$(awk -v name="$name" -v seed="$seed" -v bench="${bench/:/ }" '!/^[ \t]*(#|$)/ {
      n = ($1 == "xfail") ? 2 : 1
      short = ($(n + 1) ~ /^[0-9]+$/)
      s = short ? $(n + 1) : $(n + 3)
      if ($n == name && (seed == "" || s == seed)) {
        if (short && bench != "-") $n = $n " " bench
        print; exit } }' "$list")
    [ -n "$line" ] && break
  done
  [ -n "$line" ] || { echo no-test; return; }
  echo "$line" > "$dir/test.list"
  (cd "$dir" && timeout -k 10 "$LIMIT" bash dv/run_tests.sh test.list out > run.log 2>&1)
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then echo timeout
  elif grep -q '^pass ' "$dir/out/results.txt"; then echo pass
  elif grep -q 'PASSED\|FAILED' "$dir/$(awk '{ print $NF }' "$dir/out/results.txt")"; then echo fail
  else echo no-verdict; fi
}

# A row marked equivalent stands only while its proof, dv/mutants/proof/<id>_*.sby,
# passes. Any other note in that column is a waiver with its reason.
# The proof runs in the row's copy, where rtl/ holds the change and gold/ the
# unchanged RTL.
prove_row() {
  local dir=$OUT/$1 proof
  proof=$(cd "$ROOT" && ls dv/mutants/proof/"${1,,}"_*.sby 2>/dev/null | head -n 1)
  [ -n "$proof" ] || { echo "no proof for $1" > "$dir/proof.log"; return 1; }
  ln -sfn "$ROOT/rtl" "$dir/gold"
  (cd "$dir" && timeout -k 10 "$LIMIT" sby -f --prefix proof "$proof" > proof.log 2>&1) \
    && grep -q 'DONE (PASS' "$dir/proof.log"
}

run_row() {
  local id=$1 unit=$2 file=$3 line=$4 test=$9 waiver=${10} dir=$OUT/$1 base result target
  case $UNITS in "  " | *" $unit "*) ;; *) return ;; esac
  base=$(cat "$OUT/base/${test//\//-}/result" 2>/dev/null)
  make_copy "$dir"
  target=$(python3 "$ROOT/dv/mutants/draw.py" --locate "$id")
  if [ "$base" != pass ]; then result=no-baseline
  elif [ -z "$target" ]; then result=gone
  else
    OLD=$5 NEW=$6 awk -v line="$target" 'NR == line { at = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"])) } { print }' \
      "$ROOT/$file" > "$dir/$file"
    case $(run_test "$dir" "$test") in
      pass)
        if [ "$waiver" = - ]; then result=survived
        elif [[ $waiver != equivalent* ]]; then result=waived
        elif prove_row "$id"; then result=equivalent
        else result=unproved; fi ;;
      fail) result=killed ;;
      no-verdict) result=no-build ;;
      *) result=timeout ;;
    esac
  fi
  printf '%-11s %-4s %-10s %-15s %s:%s\n' "$result" "$id" "$unit" "$test" "$file" "${target:-$line}"
}

row_line() {
  local row
  IFS=$'\t' read -ra row <<< "$1"
  run_row "${row[@]}"
}
export -f make_copy run_test prove_row run_row row_line

# Every selected test must pass on the unchanged copy first
rows=$(grep -v '^#' "$table" | tail -n +2)
echo "$rows" | awk -F'\t' -v units="$UNITS" 'units == "  " || index(units, " " $2 " ") { found = 1 } END { exit !found }' \
  || { echo "no rows for units:$UNITS"; exit 1; }
echo "$rows" | awk -F'\t' -v units="$UNITS" 'units == "  " || index(units, " " $2 " ") { print $9 }' | sort -u \
  | xargs -P "${JOBS:-8}" -I{} bash -c 'base=$OUT/base/${1//\//-}
      make_copy "$base" && run_test "$base" "$1" > "$base/result"
      echo "baseline $(cat "$base/result") $1"' _ {}

echo "$rows" | xargs -P "${JOBS:-8}" -d '\n' -I{} bash -c 'row_line "$1"' _ {} | sort -b -k2,2 | tee "$out/results.txt"

# A row proved equivalent is not a waiver; a waiver is a row kept without a proof.
waived=$(echo "$rows" | awk -F'\t' '$10 != "-" && $10 !~ /^equivalent/' | wc -l)
[ "$waived" -le 2 ] || echo "$waived rows waived, at most 2 are allowed"
echo "$(grep -c '^killed' "$out/results.txt") killed, $(grep -c '^equivalent' "$out/results.txt") equivalent," \
  "$(grep -c '^waived' "$out/results.txt") waived, $(grep -vc '^killed\|^waived\|^equivalent' "$out/results.txt") not killed"
[ "$waived" -le 2 ] && [ -s "$out/results.txt" ] && ! grep -qv '^killed\|^waived\|^equivalent' "$out/results.txt"
