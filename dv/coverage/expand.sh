#!/usr/bin/env bash
# Writes a test list with files and top on every line: expand.sh LIST FILES TOP.
# Lines that already name their files are kept as they are.
set -eu
awk -v files="$2" -v top="$3" '
  /^[[:space:]]*(#|$)/ { next }
  {
    known = ""
    if ($1 == "xfail") { known = "xfail "; sub(/^[[:space:]]*xfail[[:space:]]+/, "") }
    if ($2 ~ /^[0-9]+$/) { name = $1; sub(/^[[:space:]]*[^[:space:]]+/, ""); print known name " " files " " top $0 }
    else print known $0
  }' "$1"
