#!/usr/bin/env bash
# ============================================================================
# run_test.sh : build and run one unit or top-level test
# ============================================================================
# Usage: run_test.sh unit|top NAME RESULT [ROOT]
#
# NAME is <unit dir>/tb_<name> for a unit testbench and the test name for a
# top-level test. The log goes beside RESULT, and RESULT gets one line:
# pass, fail, build or timeout, then the reason. The exit status is always 0.

set -uo pipefail

kind=$1
name=$2
result=$(realpath -m "$3")
root=$(realpath "${4:-.}")
log=${result%.result}.log

: "${SIM_UNIT_CMD:?must come from the tool settings}"
: "${SIM_BUILD_CMD:?must come from the tool settings}"
seed=${TEST_SEED:-1}
limit=${TEST_TIMEOUT:-600}
make_cmd=${MAKE:-make}

mkdir -p "$(dirname "$result")"
: >"$log"

finish() {
  echo "$1" >"$result"
  exit 0
}

fill() {
  local text=$1
  text=${text//@LIST@/$list}
  text=${text//@TOP@/$top}
  text=${text//@SEED@/$seed}
  echo "$text"
}

verdict() {
  local status=$1
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    finish "timeout after ${limit} s"
  elif [ "$status" -ne 0 ]; then
    finish "fail $(grep -m 1 '^TEST FAILED' "$log" || echo "exit status $status")"
  elif grep -q '^TEST FAILED' "$log"; then
    finish "fail $(grep -m 1 '^TEST FAILED' "$log")"
  elif ! grep -q '^TEST PASSED' "$log"; then
    finish "fail no TEST PASSED line"
  fi
  finish "pass"
}

cd "$root" || finish "build no tree at $root"

case $kind in
  unit)
    dir=dv/unit/${name%/*}
    top=${name##*/}
    list=$dir/$top.f
    [ -f "$list" ] || list=$dir/tb.f
    [ -f "$list" ] || finish "build no file list for $top"

    # shellcheck disable=SC2046
    timeout -k 10 "$limit" $(fill "$SIM_BUILD_CMD") >>"$log" 2>&1 ||
      finish "build does not compile"
    # shellcheck disable=SC2046
    timeout -k 10 "$limit" $(fill "$SIM_UNIT_CMD") >>"$log" 2>&1
    verdict $?
    ;;

  top)
    harness=dv/harness/harness.mk
    [ -f "$harness" ] || finish "build no top-level testbench"
    if [ -n "${TOP_BUILD_TARGET:-}" ]; then
      timeout -k 10 "$limit" "$make_cmd" --no-print-directory -f "$harness" \
        "$TOP_BUILD_TARGET" >>"$log" 2>&1 || finish "build top-level testbench does not build"
    fi
    timeout -k 10 "$limit" "$make_cmd" --no-print-directory -f "$harness" \
      "run-top-test-$name" >>"$log" 2>&1
    verdict $?
    ;;

  *)
    finish "build unknown kind $kind"
    ;;
esac
