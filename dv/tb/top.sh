#!/usr/bin/env bash
# steps of make test-top: vectors DIR [OPTIONS], build CONFIG [-G...], run CONFIG TEST SEED [PLUSARGS]
# every step leaves a result or status file, so that a failed step never reads as a pass
set -uo pipefail

verilator=${VERILATOR:-verilator}
python=${PYTHON:-python3}
out=${TOPTB_BUILD:?}
timeout_s=${TOPTB_TIMEOUT:-1500}
coverage=${TOPTB_COVERAGE:-0}
coverage_configs=${TOPTB_COVERAGE_CONFIGS-default e1}
first_configs=${TOPTB_FIRST:-default e1}
read -r -a vflags <<<"${TOPTB_VFLAGS:-}"
read -r -a waivers <<<"${WAIVERS:-}"

elapsed() {
  echo $(($(date +%s) - $1))
}

listed() {
  [[ " $2 " == *" $1 "* ]]
}

# counters only in the builds whose runs the coverage step merges
counted() {
  [ "$coverage" = 1 ] && listed "$1" "$coverage_configs"
}

vectors() {
  local dir=$1
  shift
  local stamp=$dir/done
  local log=$dir.log
  local start
  start=$(date +%s)
  mkdir -p "$dir"

  # made again when the model, the generator or the options change
  if [ -f "$stamp" ] && [ "$(cat "$stamp")" = "$*" ] &&
    [ -z "$(find dv/tb/gen_top.py dv/model -name '*.py' -newer "$stamp")" ]; then
    return 0
  fi
  rm -f "$stamp"
  if "$python" dv/tb/gen_top.py --out "$dir" --seed 1 "$@" >"$log" 2>&1 </dev/null; then
    echo "$*" >"$stamp"
    echo "  DONE  vectors $dir ($(elapsed "$start") s)"
  else
    echo "  FAIL  vectors $dir (see $log)"
    tail -n 5 "$log" | sed 's/^/        /'
  fi
}

build() {
  local config=$1
  shift
  local dir=$out/$config
  local log=$dir/build.log
  local coverage_flags=() priority=()
  local jobs=${TOPTB_BUILD_JOBS:-2}
  local start
  start=$(date +%s)
  mkdir -p "$dir"
  rm -f "$dir/built"
  counted "$config" && coverage_flags=(--coverage-line --coverage-user)

  # The builds with the most runs get more compile jobs, and the others yield the cores to them.
  # The first of them heads the longest chain of the test step, so it gets the most.
  if [ "$config" = "${first_configs%% *}" ]; then
    jobs=${TOPTB_CHAIN_JOBS:-6}
  elif listed "$config" "$first_configs"; then
    jobs=${TOPTB_FIRST_JOBS:-3}
  else
    priority=(nice -n "${TOPTB_LATER_NICE:-5}")
  fi
  if "${priority[@]}" "$verilator" "${vflags[@]}" -j "$jobs" --build-jobs "$jobs" "${coverage_flags[@]}" \
    --top-module tb_top "$@" -Mdir "$dir/obj" \
    "${waivers[@]}" -f "${RTL_LIST:-rtl/fbp.f}" -f dv/tb/sources.f >"$log" 2>&1 </dev/null &&
    [ -x "$dir/obj/Vtb_top" ]; then
    touch "$dir/built"
    echo "  DONE  build $config ($(elapsed "$start") s$(counted "$config" && echo ', with coverage'))"
  else
    echo "  FAIL  build $config ($(elapsed "$start") s, see $log)"
    grep -m 10 -E '^%Error|error:' "$log" | sed 's/^/        /'
  fi
}

run() {
  local config=$1 test=$2 seed=$3 vectors=$4
  shift 4
  local name=top_$test
  [ "$config" = default ] || name=top_${config}_$test
  local result=$out/results/$config.$test.$seed.txt
  local log=$out/$config/$test.seed$seed.log
  local coverage_run=()
  local start rc=0 took
  mkdir -p "$out/results" "$out/$config"
  if [ ! -f "$out/$config/built" ]; then
    echo "$name $seed fail (configuration $config not built)" >"$result"
    echo "  FAIL  $name seed $seed (not built)"
    return 0
  fi
  if [ ! -f "$vectors/done" ]; then
    echo "$name $seed fail (no vectors in $vectors)" >"$result"
    echo "  FAIL  $name seed $seed (no vectors)"
    return 0
  fi
  rm -f "$out/coverage_${config}_${test}_$seed.dat"
  if counted "$config"; then
    coverage_run=("+verilator+coverage+file+$out/coverage_${config}_${test}_$seed.dat")
  fi

  start=$(date +%s)
  timeout --kill-after=10 "$timeout_s" "$out/$config/obj/Vtb_top" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +vectors="$vectors" "${coverage_run[@]}" "$@" </dev/null >"$log" 2>&1 || rc=$?
  took="$(elapsed "$start") s"

  if [ $rc -eq 0 ] && [ "$(grep -cx "PASS tb_top $test" "$log")" -eq 1 ]; then
    echo "$name $seed pass ($took)" >"$result"
    echo "  PASS  $name seed $seed ($took)"
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "$name $seed fail (wall-clock limit of $timeout_s s, see $log)" >"$result"
    echo "  FAIL  $name seed $seed (wall-clock limit of $timeout_s s)"
  else
    echo "$name $seed fail (exit $rc after $took, see $log)" >"$result"
    echo "  FAIL  $name seed $seed (exit $rc after $took)"
    grep -m 3 -E '%(Error|Fatal)|[Ff]atal' "$log" | sed 's/^/        /'
  fi
}

step=${1:?usage: top.sh vectors|build|run ...}
shift
case $step in
  vectors | build | run) "$step" "$@" ;;
  *)
    echo "top.sh: unknown step $step" >&2
    exit 2
    ;;
esac
