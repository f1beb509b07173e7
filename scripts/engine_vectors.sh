#!/usr/bin/env bash
# steps of the engine vector test: build WIDTH, vectors WIDTH, run WIDTH CASE, collect
# every step leaves a status or result file, so that a failed step never reads as a pass
set -uo pipefail

verilator=${VERILATOR:-verilator}
python=${PYTHON:-python3}
out=${ENGINE_VECTORS:?}
timeout_s=${TEST_TIMEOUT:-300}
coverage=${COVERAGE:-0}
unit_width=${ENGINE_UNIT_WIDTH:-6}
unit_build=${ENGINE_UNIT_BUILD:-}
read -r -a waivers <<<"${WAIVERS:-}"
read -r -a opt_flags <<<"${ENGINE_OPT:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OPT=--param=sccvn-max-alias-queries-per-access=100}"

elapsed() {
  echo $(($(date +%s) - $1))
}

# The unit test's build serves for its own width, with the counters of the coverage step.
# The other widths are built without counters, because their runs are not merged.
build() {
  local width=$1 dir=$out/m$1 start make_flags=() coverage_flags=()
  start=$(date +%s)
  mkdir -p "$dir"
  rm -rf "$dir/obj"
  if [ "$width" = "$unit_width" ] && [ -n "$unit_build" ]; then
    if [ -x "$unit_build/Vtb_engine" ]; then
      ln -s "$(cd "$unit_build" && pwd)" "$dir/obj"
      echo "  DONE  engine build m$width (the unit test's build)"
    else
      echo "  FAIL  engine build m$width (no unit test build in $unit_build)"
    fi
    return 0
  fi
  [ "$width" = "$unit_width" ] && [ "$coverage" = 1 ] && coverage_flags=(--coverage-line --coverage-user)
  for flag in "${opt_flags[@]}" ${OBJCACHE:+OBJCACHE=$OBJCACHE}; do
    make_flags+=(-MAKEFLAGS "$flag")
  done
  if "$verilator" --binary --timing --assert -Wall --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -j 2 --build-jobs 2 "${make_flags[@]}" "${coverage_flags[@]}" -GMSG_WIDTH="$width" \
    -Irtl -Idv/unit/engine --top-module tb_engine -Mdir "$dir/obj" "${waivers[@]}" -f dv/unit/engine/sources.f \
    >"$dir/build.log" 2>&1 </dev/null; then
    echo "  DONE  engine build m$width ($(elapsed "$start") s)"
  else
    echo "  FAIL  engine build m$width (see $dir/build.log)"
    grep -m 5 -E '^%(Error|Warning)' "$dir/build.log" | sed 's/^/        /'
  fi
}

vectors() {
  local width=$1 dir=$out/m$1 code status=0
  mkdir -p "$dir"
  rm -f "$dir/vectors.failed"
  for code in honeycomb color; do
    if ! "$python" dv/model/gen_vectors.py engine --code "$code" --msg-width "$width" --out "$dir/cases" --seed 1 \
      >"$dir/$code.gen.log" 2>&1 </dev/null; then
      touch "$dir/vectors.failed"
      echo "  FAIL  engine vectors m$width $code (see $dir/$code.gen.log)"
      status=1
    fi
  done
  if ! "$python" dv/model/gen_vectors.py splits --msg-width "$width" --out "$dir/cases" --seed 1 \
    >"$dir/splits.gen.log" 2>&1 </dev/null; then
    touch "$dir/vectors.failed"
    echo "  FAIL  engine vectors m$width splits (see $dir/splits.gen.log)"
    status=1
  fi
  return $status
}

# the cases of a width, or one line naming the width when it has none
cases() {
  local width=$1 dir=$out/m$1 found
  found=$(ls -d "$dir"/cases/*/ 2>/dev/null)
  if [ -e "$dir/vectors.failed" ] || [ -z "$found" ] || [ ! -x "$dir/obj/Vtb_engine" ]; then
    echo "$width -"
    return 0
  fi
  for found in $found; do
    echo "$width $(basename "$found")"
  done
}

run() {
  local width=$1 case=$2 dir=$out/m$1 name rc=0 log start coverage_run=()
  name=m${width}_$case
  [ "$case" = - ] && name=m$width
  mkdir -p "$out/results"
  local result=$out/results/$name.txt
  if [ "$case" = - ]; then
    echo "engine_vectors m$width fail (no vectors or no engine build, see $dir)" >"$result"
    echo "  FAIL  engine vectors m$width (no vectors or no engine build, see $dir)"
    return 0
  fi
  log=$dir/$case.log
  rm -f "$out/coverage_$name.dat"
  if [ "$coverage" = 1 ] && [ "$width" = "$unit_width" ]; then
    coverage_run=("+verilator+coverage+file+$out/coverage_$name.dat")
  fi
  start=$(date +%s)
  timeout --kill-after=10 "$timeout_s" "$dir/obj/Vtb_engine" +test=none +vectors="$dir/cases/$case" +seed=1 \
    +verilator+seed+1 "${coverage_run[@]}" </dev/null >"$log" 2>&1 || rc=$?
  if [ $rc -eq 0 ] && [ "$(grep -cx 'PASS tb_engine' "$log")" -eq 1 ] && grep -q 'jobs matched' "$log"; then
    echo "engine_vectors $name pass" >"$result"
    echo "  PASS  engine vectors $name ($(elapsed "$start") s)"
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "engine_vectors $name fail (wall-clock limit, see $log)" >"$result"
    echo "  FAIL  engine vectors $name (wall-clock limit)"
  else
    echo "engine_vectors $name fail (exit $rc, see $log)" >"$result"
    echo "  FAIL  engine vectors $name (exit $rc)"
    grep -m 3 -E '%(Error|Fatal)' "$log" | sed 's/^/        /'
  fi
}

# one result line for every case listed by the cases step, in that order
collect() {
  local list=$1 width case name result=$out/result.txt
  : >"$result"
  while read -r width case; do
    name=m${width}_$case
    [ "$case" = - ] && name=m$width
    if [ -f "$out/results/$name.txt" ]; then
      cat "$out/results/$name.txt" >>"$result"
    else
      echo "engine_vectors $name fail (no result, see $out/m$width)" >>"$result"
    fi
  done <"$list"
  [ -s "$result" ] || echo "engine_vectors - fail (no case listed in $list)" >>"$result"
  ! grep -q ' fail ' "$result"
}

step=${1:?usage: engine_vectors.sh build|vectors|cases|run|collect ...}
shift
case $step in
  build | vectors | cases | run | collect) "$step" "$@" ;;
  *)
    echo "engine_vectors.sh: unknown step $step" >&2
    exit 2
    ;;
esac
