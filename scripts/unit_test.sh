#!/usr/bin/env bash
# exit 0 when every run passed, 1 when a run failed, 2 when the build failed,
# 3 when a run hit the wall-clock limit and none failed otherwise
set -uo pipefail

mode=all
case "${1:-}" in
  --build) mode=build; shift ;;
  --run) mode=run; shift ;;
  --collect) mode=collect; shift ;;
esac

name=${1:?usage: unit_test.sh [--build|--run|--collect] NAME [SEED]}
test_dir=dv/unit/$name
out=${TEST_BUILD:-build/test}/$name
top=tb_$name
verilator=${VERILATOR:-verilator}
timeout_s=${TEST_TIMEOUT:-300}
coverage=${COVERAGE:-0}

# a run writes its own result file, so that seeds can run side by side
result=$out/result.txt
case $mode in
  run) result=$out/seed${2:?usage: unit_test.sh --run NAME SEED}.result ;;
  collect) ;;
  *) rm -rf "$out" ;;
esac
mkdir -p "$out"
if [ $mode = collect ]; then
  [ -s "$result" ] && exit 0
else
  : >"$result"
fi

record() {
  # seed status detail
  printf '%s %s %s %s\n' "$name" "$1" "$2" "$3" >>"$result"
  printf '  %-5s %s seed %s %s\n' "$(echo "$2" | tr a-z A-Z)" "$name" "$1" "$3"
}

if [ ! -f "$test_dir/sources.f" ]; then
  record - fail "($test_dir/sources.f is missing)"
  exit 2
fi

seeds=1\ 2\ 3
if [ -f "$test_dir/seeds" ]; then
  seeds=$(sed 's/#.*//' "$test_dir/seeds" | tr -s '[:space:]' ' ')
fi
# UNIT_SEEDS runs some of the listed seeds, as the mutant step does at a row's killing seed
if [ -n "${UNIT_SEEDS:-}" ]; then
  for seed in $UNIT_SEEDS; do
    if [[ " $seeds " != *" $seed "* ]]; then
      record "$seed" fail "(seed $seed is not listed for $name)"
      exit 2
    fi
  done
  seeds=$UNIT_SEEDS
fi
[ $mode = run ] && seeds=$2
for seed in $seeds; do
  if ! [[ $seed =~ ^[1-9][0-9]*$ ]]; then
    record "$seed" fail "(seeds must be positive integers: $test_dir/seeds)"
    exit 2
  fi
done
if [ -z "${seeds// /}" ]; then
  record - fail "($test_dir/seeds lists no seed)"
  exit 2
fi

# the seed results of a build that passed, in seed order
if [ $mode = collect ]; then
  for seed in $seeds; do
    if [ -f "$out/seed$seed.result" ]; then
      cat "$out/seed$seed.result" >>"$result"
    else
      printf '%s %s fail (did not run)\n' "$name" "$seed" >>"$result"
    fi
  done
  exit 0
fi

plusargs=()
if [ -f "$test_dir/plusargs" ]; then
  read -r -a plusargs < <(sed 's/#.*//' "$test_dir/plusargs" | tr -s '[:space:]' ' ')
fi

# build
build() {
  local coverage_flags=() extra_flags=() waivers=(rtl/lint/*.vlt) cache_flags=() opt_flags=() flag
  [ "$coverage" = 1 ] && coverage_flags=(--coverage-line --coverage-user)
  read -r -a extra_flags <<<"${UNIT_VFLAGS:-}"

  # -O1 compiles the large generated models faster than the default -Os, and the code run once at -O0
  # value numbering is held to 100 alias queries an access, the limit of the top-level builds
  for flag in ${UNIT_OPT-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 OPT=--param=sccvn-max-alias-queries-per-access=100}; do
    opt_flags+=(-MAKEFLAGS "$flag")
  done
  [ -e "${waivers[0]}" ] || waivers=()

  # a compiler cache shared by every test build and mutant copy
  if command -v ccache >/dev/null; then
    export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
    export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
    export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
    cache_flags=(-MAKEFLAGS OBJCACHE=ccache)
  fi

  # Verilator joins the C++ files into one file a compile job unless told not to, and a mutant
  # copy then misses the compiler cache in every joined file. Kept apart, only the files of the
  # changed module compile again (17 of 89 for a bank row of the engine test).
  local build_log=$out/build.log start
  start=$(date +%s)
  if ! "$verilator" --binary --timing --assert -Wall \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -j "${UNIT_BUILD_JOBS:-2}" --build-jobs "${UNIT_BUILD_JOBS:-2}" --output-groups 0 \
    "${coverage_flags[@]}" "${cache_flags[@]}" "${opt_flags[@]}" "${extra_flags[@]}" \
    -Irtl -I"$test_dir" \
    --top-module "$top" -Mdir "$out/obj" \
    "${waivers[@]}" -f "$test_dir/sources.f" >"$build_log" 2>&1; then
    record - fail "(build failed after $(($(date +%s) - start)) s, see $build_log)"
    grep -m 10 -E '^%(Error|Warning)' "$build_log" | sed 's/^/        /'
    return 1
  fi
  echo "  DONE  build $name ($(($(date +%s) - start)) s)"
}

# one seed
run() {
  local seed=$1 log=$out/seed$1.log coverage_run=() start rc took passes
  [ "$coverage" = 1 ] && coverage_run=("+verilator+coverage+file+$out/coverage_$seed.dat")
  rm -f "$out/coverage_$seed.dat"
  start=$(date +%s.%N)
  timeout --kill-after=10 "$timeout_s" "$out/obj/V$top" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    "${coverage_run[@]}" \
    "${plusargs[@]}" </dev/null >"$log" 2>&1
  rc=$?
  took=$(echo "$start $(date +%s.%N)" | awk '{printf "%.1f s", $2 - $1}')
  passes=$(grep -cx "PASS $top" "$log" 2>/dev/null) || true
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    record "$seed" fail "(wall-clock limit of $timeout_s s, see $log)"
    return 3
  elif [ $rc -ne 0 ]; then
    record "$seed" fail "(exit $rc, see $log)"
    grep -m 3 -E '%(Error|Fatal)|[Ff]atal|[Ee]rror' "$log" | sed 's/^/        /'
    return 1
  elif [ "$passes" != 1 ]; then
    record "$seed" fail "(exit 0 but ${passes:-no} lines 'PASS $top', see $log)"
    return 1
  fi
  record "$seed" pass "($took)"
}

if [ $mode != run ]; then
  build || exit 2
  [ $mode = build ] && exit 0
fi
if [ ! -x "$out/obj/V$top" ]; then
  record "$seeds" fail "(no build in $out/obj)"
  exit 2
fi

status=0
for seed in $seeds; do
  rc=0
  run "$seed" || rc=$?
  if [ $rc -eq 1 ]; then
    status=1
  elif [ $rc -eq 3 ] && [ $status -eq 0 ]; then
    status=3
  fi
  if [ $status -eq 1 ] && [ "${STOP_AT_FIRST_FAIL:-0}" = 1 ]; then
    break
  fi
done
exit $status
