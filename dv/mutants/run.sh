#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD

BUILD=${BUILD:-build}
JOBS=${JOBS:-$(nproc)}
SIM_JOBS=${SIM_JOBS:-1}  # compile jobs of one row, since a cached row build is mostly Verilator itself
BUILD_LIMIT=${BUILD_LIMIT:-1200}  # seconds
RUN_LIMIT=${RUN_LIMIT:-300}  # seconds
PROOF_LIMIT=${PROOF_LIMIT:-600}  # seconds; the m34 proof alone took 274 s beside a layout
mkdir -p "$BUILD/mutants"
out=$(cd "$BUILD/mutants" && pwd)
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
failing='^TEST .* FAILED|^FAIL |ERROR|%Error|%Fatal|[Aa]ssert|time-out|watchdog| [1-9][0-9]* failed$'

# COMPILER CACHE
# Verilator writes one C++ file per piece of the model (--output-groups 0), so a one-line fault
# recompiles only the pieces it touches and ccache serves the rest from the unmutated build. Paths
# are taken relative to each build folder so that the copies share their entries. Under make the
# cache is the one that make test filled, so the baselines compile little or nothing.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
else
  echo "note: ccache not found, every row compiles in full"
fi

rows() {
  grep -P '^m[0-9]+\t' "$table"
}

# Same commands and run arguments as the unit-test target of the Makefile and dv/tests/tests.mk,
# printed by make itself so that their quoting survives.
make_value() {
  make -s --no-print-directory -C "$repo" "$@" JOBS="$SIM_JOBS" BUILD=obj \
    --eval='mutants-value: ; @: $(info $(VALUE))' mutants-value
}

# Unit when dv/unit has a file list of that name, top when dv/tests/test_list runs it.
suite() {
  if [ -f "$1/dv/unit/$2.f" ]; then
    echo unit
  elif [ -n "$(seeds "$1" "$2")" ]; then
    echo top
  else
    echo none
  fi
}

# Seeds of a top-level test, each as seed:max_cycles. A run marked known fails on the design as it
# is, so it is left out.
seeds() {
  awk -v name="$2" '$1 == name && $4 != "known" { print $2 ":" $3 }' "$1/dv/tests/test_list"
}

# BUILD AND RUN
# Each prints a status (passed, failed, not-built, timed-out, crashed) and a detail.
build() {
  local dir=$1 suite=$2 test=$3 list top status=0
  if [ "$suite" = unit ]; then
    list=dv/unit/$test.f
    top=$(grep -o 'erd_[a-z_]*_tb' "$dir/$list" | tail -1)
    # Same folder depth as make unit-test, whose build then serves this one from the cache
    mkdir -p "$dir/obj/unit"
    (cd "$dir" && eval "CCACHE_BASEDIR=$dir timeout $BUILD_LIMIT $VERILATOR_SIM +define+ERD_SIZE_SMALL \
      -Mdir obj/unit/$test -f $list --top-module $top -o simulator") > "$dir/build.log" 2>&1 \
      || status=$?
    [ "$status" -ne 0 ] || mv "$dir/obj/unit/$test/simulator" "$dir/obj/simulator"
  else
    mkdir -p "$dir/obj/tb"
    (cd "$dir" && eval "CCACHE_BASEDIR=$dir timeout $BUILD_LIMIT ${TB_BUILD_WIDE:-$TB_BUILD}") \
      > "$dir/build.log" 2>&1 || status=$?
    [ "$status" -ne 0 ] || mv "$dir/obj/tb/Verd_tb_top" "$dir/obj/simulator"
  fi
  if [ "$status" -eq 124 ]; then
    echo "timed-out	build time-out after ${BUILD_LIMIT} s"
  elif [ "$status" -ne 0 ]; then
    echo "not-built	$(grep -m 1 '%Error' "$dir/build.log" || echo "exit $status")"
  else
    echo "passed	built"
  fi
}

# A top-level run takes its cycle bound from the list, and a row without one is not run, so that
# it can never count as a kill.
run() {
  local dir=$1 suite=$2 test=$3 seed=${4%%:*} bound=${4#*:} log pass status=0
  log=$dir/$test.$seed.log
  pass="^TEST $test PASSED"
  if [ "$suite" = unit ]; then
    pass=' 0 failed'
    (cd "$dir" && timeout "$RUN_LIMIT" obj/simulator +verilator+rand+reset+2 +verilator+seed+"$seed") \
      > "$log" 2>&1 || status=$?
  elif ! [[ $bound =~ ^[1-9][0-9]*$ ]]; then
    echo "crashed	$test $seed: no cycle bound in dv/tests/test_list"
    return
  else
    (cd "$dir" && eval "timeout $RUN_LIMIT obj/simulator +TEST=$test $RUN_ARGS \
      +verilator+seed+$seed +TIMEOUT=$bound") > "$log" 2>&1 || status=$?
  fi
  if [ "$status" -eq 124 ]; then
    echo "timed-out	$test $seed: run time-out after ${RUN_LIMIT} s"
  elif [ "$status" -eq 0 ] && grep -q -E "$pass" "$log"; then
    echo "passed	$test $seed"
  elif grep -q -m 1 -E "$failing" "$log"; then
    echo "failed	$test $seed: $(grep -m 1 -E "$failing" "$log")"
  else
    echo "crashed	$test $seed: no failing line (exit $status)"
  fi
}

# Every seed of the test. A failing run ends the list, and a time-out is kept only if nothing fails.
run_all() {
  local dir=$1 suite=$2 test=$3 seed result worst="" passed=""
  for seed in $([ "$suite" = unit ] && echo 1 || seeds "$dir" "$test"); do
    result=$(run "$dir" "$suite" "$test" "$seed")
    case $result in
      failed*)
        worst=$result
        break
        ;;
      passed*) passed+=" ${seed%%:*}" ;;
      *) [ -n "$worst" ] || worst=$result ;;
    esac
  done
  echo "${worst:-passed	$test, seeds$passed}"
}

# JOBS
# The unmutated tests, so that a failing test is never read as a kill. Unit suites build one each
# and the top-level tests share one build, which is made before any row to fill the compiler cache.
baseline_build() {
  local suite=$1 dir result test
  shift
  if [ "$suite" = top ]; then
    dir=$out/build-top
  else
    dir=$out/build-unit-$1
  fi
  rm -rf "$dir"
  mkdir -p "$dir" "$out/baseline"
  cp -r "$out/source/rtl" "$out/source/dv" "$dir/"
  result=$(build "$dir" "$suite" "$1")
  for test in "$@"; do
    printf '%s\n' "$result" > "$out/baseline/$suite.$test"
  done
}

baseline() {
  local suite=$1 dir
  baseline_build "$@"
  shift
  dir=$out/build-unit-$1
  if [ "$(cut -f 1 "$out/baseline/$suite.$1")" = passed ]; then
    printf '%s\n' "$@" | xargs -P "$SIM_JOBS" -I {} "$0" --baseline-run "$dir" "$suite" {}
  fi
  rm -rf "$dir/obj"
}

# A top-level test runs only if the shared build passed.
baseline_run() {
  [ "$(cut -f 1 "$out/baseline/$2.$3")" = passed ] || return 0
  run_all "$1" "$2" "$3" > "$out/baseline/$2.$3"
}

# EQUIVALENCE PROOFS
# The proof of a listed survivor reads gold/rtl and gate/rtl from the row folder, on one core.
proof() {
  awk -F '\t' -v id="$1" '$1 == id { print $2 }' "$equivalent" 2> /dev/null
}

prove() {
  local dir=$1 id=$2 file status=0
  file=$(proof "$id")
  rm -rf "$dir/gold" "$dir/gate"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r "$out/source/rtl" "$dir/gold/"
  cp -r "$dir/rtl" "$dir/gate/"
  (cd "$dir" && EQY_ROW=$dir timeout "$PROOF_LIMIT" eqy -f -d eqy "$repo/$file") > "$dir/proof.log" 2>&1 \
    || status=$?
  if [ "$status" -eq 0 ] && [ -f "$dir/eqy/PASS" ]; then
    echo "equivalent	$file passed"
  elif [ "$status" -eq 124 ]; then
    echo "survived	$file timed out after ${PROOF_LIMIT} s"
  else
    echo "survived	$file did not pass (exit $status)"
  fi
}

mutant() {
  local id=$1 file line operator old new kind test dir suite at count result proved="" detail=""
  IFS=$'\t' read -r id file line operator old new kind test < <(grep -P "^$id\t" "$table")
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/source/rtl" "$out/source/dv" "$dir/"
  suite=$(suite "$dir" "$test")
  at=$line
  if [ "$(sed -n "${line}p" "$dir/$file" 2> /dev/null)" != "$old" ]; then
    count=$(grep -c -x -F -- "$old" "$dir/$file" 2> /dev/null || true)
    at=$(grep -n -x -F -- "$old" "$dir/$file" 2> /dev/null | head -1 | cut -d : -f 1 || true)
    [ "${count:-0}" -ne 1 ] || detail=" (line $line moved to $at)"
  fi

  if [ "$suite" = none ]; then
    result="not-run	no unit or top-level test named $test"
  elif [ "${count:-1}" = 0 ]; then
    result="line-gone	$file:$line no longer holds the old text"
  elif [ "${count:-1}" -gt 1 ]; then
    result="not-run	$file:$line moved and its old text is on $count lines"
  else
    OLD="$old" NEW="$new" awk -v line="$at" \
      'NR == line { if ($0 != ENVIRON["OLD"]) exit 1; $0 = ENVIRON["NEW"] } { print }' \
      "$dir/$file" > "$dir/mutated.sv"
    mv "$dir/mutated.sv" "$dir/$file"

    # A row with a proof is proved first, because a proved fault cannot fail its test, so the
    # build and the runs are needed only when the proof does not pass.
    [ -z "$(proof "$id")" ] || proved=$(prove "$dir" "$id")
    case $proved in
      equivalent*) result=$proved ;;
      *)
        result=$(build "$dir" "$suite" "$test")
        case $result in passed*) result=$(run_all "$dir" "$suite" "$test") ;; esac
        case $result in
          passed*) result=${proved:-"survived	${result#passed	}"} ;;
          failed*) result="killed	${result#failed	}" ;;
          crashed*) result="not-run	${result#crashed	}" ;;
        esac
        ;;
    esac
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$result$detail" "$test" "$suite" > "$dir/result"
  rm -rf "$dir/obj"
}

VERILATOR_SIM=${VERILATOR_SIM:-$(make_value VALUE='$(VERILATOR_SIM)')}
TB_BUILD=${TB_BUILD:-$(make_value -f dv/tests/tests.mk VALUE='$(TB_BUILD)')}
RUN_ARGS=${RUN_ARGS:-$(make_value -f dv/tests/tests.mk VALUE='$(RUN_ARGS)')}
export VERILATOR_SIM TB_BUILD RUN_ARGS

case ${1:-} in
  --baseline)
    shift
    baseline "$@"
    exit
    ;;
  --baseline-run)
    baseline_run "$2" "$3" "$4"
    exit
    ;;
  --mutant)
    mutant "$2"

    # CPU time of the row, read from this shell because a pipeline would run times in a subshell
    times > "$out/$2/cpu"
    awk 'NR == 2 { split($1, user, /[ms]/); split($2, sys, /[ms]/)
      printf "%d\n", 60 * (user[1] + sys[1]) + user[2] + sys[2] + 0.5 }' "$out/$2/cpu" > "$out/$2/cpu.s"
    mv "$out/$2/cpu.s" "$out/$2/cpu"
    exit
    ;;
esac

if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(rows | cut -f 1)
fi
for id in "${ids[@]}"; do
  grep -q -P "^$id\t" "$table" || { echo "error: no row $id in $table" >&2; exit 1; }
done
parallel=$(((JOBS + SIM_JOBS - 1) / SIM_JOBS))
started=$SECONDS

# One snapshot for the baselines and every row, since the working tree may change during the run.
rm -rf "$out/source" "$out/baseline"
mkdir -p "$out/source"
cp -r rtl dv "$out/source/"

# BASELINES AND ROWS
# The unit baselines build on one job each beside the shared top-level build, which takes every job.
# Then one pool runs the rest, longest first: rows with a proof, top-level rows, then unit rows,
# which by then find their baseline in the cache. A row does not wait for its baseline, which is
# checked below.
mapfile -t tests < <(for id in "${ids[@]}"; do grep -P "^$id\t" "$table" | cut -f 8; done | sort -u)
top_tests=()
unit_tests=()
for test in "${tests[@]}"; do
  case $(suite "$out/source" "$test") in
    top) top_tests+=("$test") ;;
    unit) unit_tests+=("$test") ;;
  esac
done
for test in "${unit_tests[@]}"; do
  "$0" --baseline unit "$test" &
done
if [ ${#top_tests[@]} -gt 0 ]; then
  TB_BUILD_WIDE=$(SIM_JOBS=$JOBS make_value -f dv/tests/tests.mk VALUE='$(TB_BUILD)')
  TB_BUILD_WIDE=$TB_BUILD_WIDE baseline_build top "${top_tests[@]}"
fi
{
  for test in "${top_tests[@]}"; do
    echo "--baseline-run $out/build-top top $test"
  done
  for id in "${ids[@]}"; do
    test=$(grep -P "^$id\t" "$table" | cut -f 8)
    if [ -n "$(proof "$id")" ]; then
      echo "0 $id"
    elif [ "$(suite "$out/source" "$test")" = top ]; then
      echo "1 $id"
    else
      echo "2 $id"
    fi
  done | sort -s -n -k 1,1 | while read -r _ id; do echo "--mutant $id"; done
} | xargs -P "$parallel" -L 1 "$0"
wait
rm -rf "$out/build-top/obj"

# SUMMARY
waivers_listed=$(grep -c -P '^m[0-9]+\t' "$waivers" || true)
cpu=0
killed=0
equivalent_rows=0
waived=0
survived=0
not_run=0
broken=0
declare -A reasons
for result in "$out"/baseline/*; do
  [ "$(cut -f 1 "$result")" = passed ] || echo "baseline $(basename "$result"): $(cat "$result")"
done
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ status detail test suite < "$out/$id/result"
  row_cpu=$(cat "$out/$id/cpu" 2> /dev/null || echo 0)
  cpu=$((cpu + row_cpu))
  case $status in
    killed | survived | equivalent)
      if [ "$(cut -f 1 "$out/baseline/$suite.$test" 2> /dev/null)" != passed ]; then
        status=not-run
        detail="$test fails without the fault"
      fi
      ;;
  esac
  note=""
  case $status in
    killed) killed=$((killed + 1)) ;;
    equivalent)
      equivalent_rows=$((equivalent_rows + 1))
      note=" (proved)"
      ;;
    survived)
      # A row with a proof is judged by it alone, whether or not it is also waived.
      if [ -z "$(proof "$id")" ] && grep -q -P "^$id\t" "$waivers"; then
        waived=$((waived + 1))
        note=" (waived)"
      else
        survived=$((survived + 1))
      fi
      ;;
    *)
      not_run=$((not_run + 1))
      reasons[$status]=$((${reasons[$status]:-0} + 1))
      [ "$status" = line-gone ] || broken=$((broken + 1))
      ;;
  esac
  printf '%-4s %-20s %-14s %5s s  %s\n' "$id" "$status$note" "$test" "$row_cpu" "$detail"
done

# A row that could not be judged fails the run as a survivor does. A row whose line is gone is
# retired from the table by dv/mutants/draw.sh and does not fail it.
status=0
if [ "$not_run" -gt 0 ]; then
  summary=""
  for reason in "${!reasons[@]}"; do
    summary+="${summary:+, }${reasons[$reason]} $reason"
  done
  echo "not run: $summary"
fi
if [ "$waivers_listed" -gt 2 ]; then
  echo "error: $waivers waives $waivers_listed rows, at most two are allowed"
  status=1
fi
if [ "$survived" -gt 0 ]; then
  echo "error: $survived survivors are neither waived nor proved equivalent"
  status=1
fi
if [ "$broken" -gt 0 ]; then
  echo "error: $broken rows could not be judged"
  status=1
fi
echo "run time: $((SECONDS - started)) s with $parallel rows at a time, $cpu s of CPU in the rows"
echo "mutants: $killed killed, $equivalent_rows equivalent, $waived waived, $survived survived, $not_run not run"
exit $status
