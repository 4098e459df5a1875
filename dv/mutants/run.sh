#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD

BUILD=${BUILD:-build}
JOBS=${JOBS:-$(nproc)}
SIM_JOBS=${SIM_JOBS:-2}
BUILD_LIMIT=${BUILD_LIMIT:-1200}  # seconds
RUN_LIMIT=${RUN_LIMIT:-300}  # seconds
mkdir -p "$BUILD/mutants"
out=$(cd "$BUILD/mutants" && pwd)
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv

rows() {
  grep -P '^m[0-9]+\t' "$table"
}

# Same simulator command, define and run arguments as the unit-test target of the Makefile.
sim_command() {
  make -s --no-print-directory -C "$repo" JOBS="$SIM_JOBS" \
    --eval='mutants-sim-command: ; @echo $(VERILATOR_SIM)' mutants-sim-command
}

# Builds and runs one unit test in a copy. Prints a status and a detail.
run_test() {
  local dir=$1 test=$2 list top status
  list=dv/unit/$test.f
  top=$(grep -o 'erd_[a-z_]*_tb' "$dir/$list" | tail -1)
  status=0
  (cd "$dir" && timeout "$BUILD_LIMIT" $VERILATOR_SIM +define+ERD_SIZE_SMALL -Mdir obj -f "$list" \
    --top-module "$top") > "$dir/build.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo "not-run	build time-out after ${BUILD_LIMIT} s"
    return
  elif [ "$status" -ne 0 ]; then
    echo "not-run	build error: $(grep -m 1 '%Error' "$dir/build.log" || echo "exit $status")"
    return
  fi
  status=0
  (cd "$dir" && timeout "$RUN_LIMIT" "obj/V$top" +verilator+rand+reset+2 +verilator+seed+1) \
    > "$dir/run.log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo "not-run	run time-out after ${RUN_LIMIT} s"
  elif [ "$status" -eq 0 ] && grep -q ' 0 failed' "$dir/run.log"; then
    echo "passed	$(grep -m 1 ' 0 failed' "$dir/run.log")"
  elif grep -q -m 1 -E '^(FAIL|ERROR)|%Error|%Fatal|[Aa]ssert|time-out|watchdog' "$dir/run.log"; then
    echo "failed	$(grep -m 1 -E '^(FAIL|ERROR)|%Error|%Fatal|[Aa]ssert|time-out|watchdog' "$dir/run.log")"
  else
    echo "not-run	crash without a failing line (exit $status)"
  fi
  rm -rf "$dir/obj"
}

# The unmutated test of a unit, so that a failing test is never read as a kill.
baseline() {
  local test=$1 dir=$out/baseline-$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$out/source/rtl" "$out/source/dv" "$dir/"
  run_test "$dir" "$test" > "$dir/result"
  echo "baseline $test: $(cut -f 1 "$dir/result")"
}

mutant() {
  local id=$1 file line operator old new kind test dir current result
  IFS=$'\t' read -r id file line operator old new kind test < <(grep -P "^$id\t" "$table")
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if [ "$test" = top ] || [ ! -f "$out/source/dv/unit/$test.f" ]; then
    result="not-run	this runner does not run the $test suite yet"
  elif [ "$(cut -f 1 "$out/baseline-$test/result")" != passed ]; then
    result="not-run	$test test fails without the fault"
  else
    cp -r "$out/source/rtl" "$out/source/dv" "$dir/"
    current=$(sed -n "${line}p" "$dir/$file")
    if [ "$current" != "$old" ]; then
      echo "error: $id is stale, $file:$line reads '$current'" >&2
      result="stale	$file:$line no longer holds the old text"
    else
      OLD="$old" NEW="$new" awk -v line="$line" \
        'NR == line { if ($0 != ENVIRON["OLD"]) exit 1; $0 = ENVIRON["NEW"] } { print }' \
        "$dir/$file" > "$dir/mutated.sv"
      mv "$dir/mutated.sv" "$dir/$file"
      result=$(run_test "$dir" "$test")
      case $result in
        passed*) result="survived	${result#passed	}" ;;
        failed*) result="killed	${result#failed	}" ;;
      esac
    fi
  fi
  printf '%s\t%s\n' "$id" "$result" > "$dir/result"
  printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "${result%%	*}" "$file" "$line" "$operator" "$kind" "$test"
}

VERILATOR_SIM=${VERILATOR_SIM:-$(sim_command)}
export VERILATOR_SIM

case ${1:-} in
  --baseline) baseline "$2"; exit ;;
  --mutant) mutant "$2"; exit ;;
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

# One snapshot for the baselines and every row, since the working tree may change during the run.
rm -rf "$out/source"
mkdir -p "$out/source"
cp -r rtl dv "$out/source/"

# BASELINES, THEN ROWS
mapfile -t tests < <(for id in "${ids[@]}"; do grep -P "^$id\t" "$table" | cut -f 8; done \
  | sort -u | while read -r test; do [ -f "$out/source/dv/unit/$test.f" ] && echo "$test"; done)
if [ ${#tests[@]} -gt 0 ]; then
  printf '%s\n' "${tests[@]}" | xargs -P "$parallel" -I {} "$0" --baseline {}
fi
printf '%s\n' "${ids[@]}" | xargs -P "$parallel" -I {} "$0" --mutant {} > /dev/null

# SUMMARY
waived=$(grep -c -P '^m[0-9]+\t' "$waivers" || true)
killed=0
survived=0
unwaived=0
broken=0
declare -A reasons
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ status detail < "$out/$id/result"
  note=""
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if grep -q -P "^$id\t" "$waivers"; then
        note=" (waived)"
      else
        unwaived=$((unwaived + 1))
      fi
      ;;
    not-run)
      reason=${detail%%:*}
      reason=${reason% after *}
      reasons[$reason]=$((${reasons[$reason]:-0} + 1))
      case $detail in "this runner does not run the "*" suite yet") ;; *) broken=$((broken + 1)) ;; esac
      ;;
    *) broken=$((broken + 1)) ;;
  esac
  printf '%-4s %-9s %s\n' "$id" "$status$note" "$detail"
done
echo "mutants: $killed killed, $survived survived"
not_run=""
for reason in "${!reasons[@]}"; do
  not_run+="${not_run:+, }${reasons[$reason]} $reason"
done
echo "not-run: ${not_run:-none}"

# A row that could not be judged fails the run as a survivor does, except for a suite not run yet.
status=0
if [ "$waived" -gt 2 ]; then
  echo "error: $waivers waives $waived rows, at most two are allowed"
  status=1
fi
if [ "$unwaived" -gt 0 ]; then
  echo "error: $unwaived survivors are not waived"
  status=1
fi
if [ "$broken" -gt 0 ]; then
  echo "error: $broken rows could not be judged"
  status=1
fi
exit $status
