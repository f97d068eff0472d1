#!/usr/bin/env bash
# usage: make_case_set.sh PYTHON LIST OUT_DIR
set -eu

python=$1
list=$2
out=$3

while read -r name options; do
  case "$name" in '' | '#'*) continue ;; esac
  # shellcheck disable=SC2086
  "$python" dv/gen/make_cases.py $options --out "$out/$name.case"
done < "$list"
