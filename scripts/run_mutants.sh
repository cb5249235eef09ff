#!/usr/bin/env bash
# Run mutants
#
# Usage: make mutants             every row of the table
#        make mutants-UNIT        the rows of one unit
#        make mutants MUTANT_ROWS='m14 m22'
#                                 the rows named
#
# The make fragment passes in the make command (MUTANT_MAKE), the declared
# tests (MUTANT_TESTS) and the folders below. When make test runs in the same
# make call, MUTANT_BASE_FROM names its results folder and MUTANT_BASE_SINCE the
# call's start, and each test's result on the unmodified design is taken from
# there instead of being run twice.
# Each row gets its own tree in MUTANT_DIR/ID: a copy of rtl/ with the
# one-line fault, and links to the rest of the work tree. Make then runs
# there, so the row's test is built and run exactly as make test runs it, from
# the copied file lists.
#
# A row is killed when its test fails with a check's message in its log (the
# testbench's cycle watchdog is one), survived when it passes, no-build when
# the mutated design is refused before it runs, timeout when the wall clock
# runs out, and error when the test fails without a check's message (none of
# these is a kill). A row is applied at its stated line when its old text is
# there, else at the one line of the file that holds exactly that text, and
# is line gone when no line or more than one does. A row whose test does not
# exist or fails on the unmodified design does not run. A survivor whose
# waiver cites an eqy job is equivalent once that job passes in the row's
# tree. A survivor listed in the open list (MUTANT_OPEN) is still run and
# reported, as open, because it still needs a test or a proof, and it does not
# fail the run. Every other outcome than killed, equivalent, open or a survivor
# waived for a written reason fails the run.
set -euo pipefail

cd "$(dirname "$0")/.."
root=$PWD

unit=
declare -A wanted=()
while [ $# -gt 0 ]; do
  case $1 in
    --unit) unit=${2:?--unit needs a unit name}; shift 2 ;;
    --row) wanted[${2:?--row needs a row id}]=1; shift 2 ;;
    *) echo "mutants: unknown argument $1" >&2; exit 2 ;;
  esac
done

: "${MUTANT_MAKE:?mutants: MUTANT_MAKE is not set, so run make mutants}"
: "${MUTANT_TESTS?mutants: MUTANT_TESTS is not set, so run make mutants}"
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
open_list=${MUTANT_OPEN:-dv/mutants/open.tsv}
out=${MUTANT_DIR:-build/mut}
jobs=${MUTANT_JOBS:-$(nproc)}
base_limit=${MUTANT_BASE_TIMEOUT:-1800}
base_from=${MUTANT_BASE_FROM:-}
base_since=${MUTANT_BASE_SINCE:-}
if [ -n "$base_from" ] && ! [[ $base_since =~ ^[0-9]+$ ]]; then
  echo "mutants: MUTANT_BASE_FROM is set without a start time in MUTANT_BASE_SINCE" >&2
  exit 1
fi
proof_limit=${MUTANT_PROOF_TIMEOUT:-3600}
proof_jobs=${MUTANT_PROOF_JOBS:-$jobs}
: "${MUTANT_CHECK_FAILED:?mutants: MUTANT_CHECK_FAILED is not set, so run make mutants}"
results=$out/results.tsv

mkdir -p "$out"
out=$(cd "$out" && pwd)

# Read the waivers, each with a reason. A reason that starts with the path of
# an eqy job, or of a SymbiYosys job on a miter of both designs, is a proof of
# equivalence, and the job runs again on every run.
# At most two waivers may rest on a reason alone.
declare -A waived=() proof=()
plain=0
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case $id in '' | '#'*) continue ;; esac
    if [ -z "${reason// /}" ]; then
      echo "mutants: waiver $id in $waivers has no reason" >&2
      exit 1
    fi
    waived[$id]=$reason
    job=${reason%%[: ]*}
    if [[ $job == *.eqy || $job == *.sby ]]; then
      if [ ! -f "$job" ]; then
        echo "mutants: waiver $id cites $job, which does not exist" >&2
        exit 1
      fi
      proof[$id]=$job
    else
      plain=$((plain + 1))
    fi
  done <"$waivers"
fi
if [ "$plain" -gt 2 ]; then
  echo "mutants: $waivers waives $plain rows without a proof, and at most two may be" >&2
  exit 1
fi

# Read the rows
ids=()
declare -A row_file=() row_line=() row_unit=() row_old=() row_new=() row_test=()
while IFS=$'\t' read -r id file line row_unit_name kind fault old new test; do
  case $id in '' | '#'* | id) continue ;; esac
  if [ -z "$test" ]; then
    echo "mutants: row $id of $table has too few fields" >&2
    exit 1
  fi
  case $file in
    rtl/*) ;;
    *) echo "mutants: row $id names $file, outside rtl/" >&2; exit 1 ;;
  esac
  [ -n "$unit" ] && [ "$row_unit_name" != "$unit" ] && continue
  [ "${#wanted[@]}" -gt 0 ] && [ -z "${wanted[$id]:-}" ] && continue
  ids+=("$id")
  row_file[$id]=$file row_line[$id]=$line row_unit[$id]=$row_unit_name
  row_old[$id]=$old row_new[$id]=$new row_test[$id]=$test
done <"$table"
if [ "${#ids[@]}" -eq 0 ]; then
  echo "mutants: no rows${unit:+ of unit $unit} in $table" >&2
  exit 1
fi
for id in "${!wanted[@]}"; do
  if [[ " ${ids[*]} " != *" $id "* ]]; then
    echo "mutants: row $id is not in $table${unit:+ under unit $unit}" >&2
    exit 1
  fi
done

# Tell whether the table holds a row
in_table() {
  grep -q "^$1"$'\t' "$table"
}

# Read the open survivors, each with what it still needs
declare -A open=()
if [ -f "$open_list" ]; then
  while IFS=$'\t' read -r id need; do
    case $id in '' | '#'*) continue ;; esac
    if [ -z "${need// /}" ]; then
      echo "mutants: open row $id in $open_list says nothing of what it needs" >&2
      exit 1
    fi
    if [ -n "${waived[$id]:-}" ]; then
      echo "mutants: row $id is both waived and open" >&2
      exit 1
    fi
    if ! in_table "$id"; then
      echo "mutants: open row $id names no row of $table" >&2
      exit 1
    fi
    open[$id]=$need
  done <"$open_list"
fi

for id in "${!waived[@]}"; do
  if ! in_table "$id"; then
    echo "mutants: waiver $id names no row of $table" >&2
    exit 1
  fi
done
echo "mutants: ${#ids[@]} rows${unit:+ of unit $unit}, $jobs at a time"

# Lay out a tree with its own copy of rtl/
make_tree() {
  local tree=$1 entry
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$tree/rtl"
  for entry in "$root"/* "$root"/.[!.]*; do
    case ${entry##*/} in rtl | build | .git | '.[!.]*') continue ;; esac
    ln -s "$entry" "$tree/${entry##*/}"
  done
}

# Build a test in a tree, then run it under the wall clock limit
#   prints killed, survived, no-build, timeout or error, then the seconds taken
run_test() {
  local tree=$1 test=$2 limit=$3 log=$4 start status rc=0
  start=$SECONDS
  if ! $MUTANT_MAKE -C "$tree" BUILD=build "mutant-build-$test" >"$log" 2>&1; then
    echo "no-build $((SECONDS - start))"
    return
  fi
  timeout --kill-after=30 "$limit" $MUTANT_MAKE -C "$tree" BUILD=build "test-$test" \
    >>"$log" 2>&1 || rc=$?
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo "timeout $((SECONDS - start))"
    return
  fi
  status=$(cat "$tree/build/test/$test.status" 2>/dev/null || true)

  # A failure counts only when a check reported it, so that a crash is no kill
  if [ "$rc:$status" = 0:failed ] &&
    ! grep -Eq -e "$MUTANT_CHECK_FAILED" "$tree/build/test/$test.log" 2>/dev/null; then
    status=crashed
  fi
  case $rc:$status in
    0:passed) echo "survived $((SECONDS - start))" ;;
    0:failed) echo "killed $((SECONDS - start))" ;;
    *) echo "error $((SECONDS - start))" ;;
  esac
}

# Wait while the job slots are full
wait_slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
}

# A row's test is the declared test of that name, or else every run of the
# top-level test of that name, declared as top_NAME_SEED
declare -A runs=()
for name in $(for id in "${ids[@]}"; do echo "${row_test[$id]}"; done | sort -u); do
  runs[$name]=
  for test in $MUTANT_TESTS; do
    if [ "$test" = "$name" ]; then runs[$name]=$test; fi
  done
  if [ -z "${runs[$name]}" ]; then
    for test in $MUTANT_TESTS; do
      if [[ $test =~ ^top_${name}_[0-9]+$ ]]; then runs[$name]+=" $test"; fi
    done
  fi
done

# Take a test's result on the unmodified design from make test in the same make
# call. Only a result written after that make call started (MUTANT_BASE_SINCE,
# in nanoseconds) counts, and the test is run here after all if none comes
# within the base limit.
#   writes survived or error and the seconds taken, as run_test does
take_base() {
  local test=$1 status seconds written waited=0
  while [ "$waited" -lt "$base_limit" ]; do
    written=$(date -r "$base_from/$test.status" +%s%N 2>/dev/null || echo 0)
    if [ "$written" -ge "$base_since" ] && [ -f "$base_from/$test.seconds" ]; then
      status=$(cat "$base_from/$test.status")
      read -r seconds <"$base_from/$test.seconds" || seconds=
      case $status:$seconds in
        passed:[0-9]*) echo "survived $seconds from make test"; return ;;
        failed:*) echo "error ${seconds:-0} from make test"; return ;;
      esac
    fi
    sleep 5
    waited=$((waited + 5))
  done
  return 1
}

# Run each test once on the unmodified design, or take its result from make test
declare -A base_result=() base_seconds=()
for name in "${!runs[@]}"; do
  [ -z "${runs[$name]}" ] && echo "mutants: test $name is not declared, so its rows do not run"
  for test in ${runs[$name]}; do
    [ -n "${base_result[$test]:-}" ] && continue
    base_result[$test]=pending
    rm -rf "$out/base-$test"
    mkdir -p "$out/base-$test"
    if [ -n "$base_from" ]; then
      (
        take_base "$test" >"$out/base-$test/result" && exit
        make_tree "$out/base-$test"
        run_test "$out/base-$test" "$test" "$base_limit" "$out/base-$test/run.log" \
          >"$out/base-$test/result"
      ) &
      continue
    fi
    wait_slot
    (
      make_tree "$out/base-$test"
      run_test "$out/base-$test" "$test" "$base_limit" "$out/base-$test/run.log" \
        >"$out/base-$test/result"
    ) &
  done
done
wait
for test in "${!base_result[@]}"; do
  read -r result seconds from <"$out/base-$test/result"
  base_seconds[$test]=$seconds
  if [ "$result" = survived ]; then
    base_result[$test]=passes
    echo "mutants: test $test passes on the unmodified design in $seconds s${from:+ ($from)}"
  elif [ -n "$from" ]; then
    base_result[$test]="test fails"
    echo "mutants: test $test fails in make test, so rows using it do not run"
  else
    base_result[$test]="test fails"
    echo "mutants: test $test gives $result on the unmodified design, so rows using it do" \
      "not run (log in $out/base-$test/run.log)"
  fi
done

# Find the row's line, apply its fault and run its test
#   writes place, line and result to ID/result
run_row() {
  local id=$1 file=${row_file[$1]} line=${row_line[$1]} test=${row_test[$1]}
  local tree=$out/$1 place=ok found limit result seconds run taken start proof_pid= proof_log=
  local -a proof_cmd
  mkdir -p "$tree"

  found=$(OLD=${row_old[$id]} awk -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t\r]+$/, "", text) }
    text == ENVIRON["OLD"] { if (NR == want) { print NR; exit } hits = hits " " NR }
    END { print hits }' "$root/$file" 2>/dev/null | head -n 1)
  if [ "$found" != "$line" ]; then
    read -r -a found <<<"$found"
    if [ "${#found[@]}" -eq 1 ]; then
      place="moved from $line"
      line=${found[0]}
    elif [ "${#found[@]}" -eq 0 ]; then
      printf '%s\t%s\t%s\n' "text absent" "$line" "line gone" >"$tree/result"
      return
    else
      printf '%s\t%s\t%s\n' "text on lines ${found[*]}" "$line" "line gone" >"$tree/result"
      return
    fi
  fi
  if [ -z "${runs[$test]}" ]; then
    printf '%s\t%s\t%s\n' "$place" "$line" "no test" >"$tree/result"
    return
  fi
  for run in ${runs[$test]}; do
    if [ "${base_result[$run]}" != passes ]; then
      printf '%s\t%s\t%s\n' "$place" "$line" "test fails" >"$tree/result"
      return
    fi
  done

  make_tree "$tree"
  NEW=${row_new[$id]} awk -v at="$line" '
    NR == at { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$root/$file" >"$tree/$file"
  if cmp -s "$root/$file" "$tree/$file"; then
    printf '%s\t%s\t%s\n' "$place" "$line" "error" >"$tree/result"
    return
  fi

  # Start the proof beside the tests, gate from the copy and gold through a link.
  # A row with a proof is expected to survive, so the proof is nearly always
  # needed, and the two together take about as long as the longer one.
  start=$SECONDS
  if [ -n "${proof[$id]:-}" ]; then
    ln -s "$root" "$tree/gold"
    if [[ ${proof[$id]} == *.sby ]]; then
      proof_log=sby.log proof_cmd=(sby -f -d sby)
    else
      proof_log=eqy.log proof_cmd=(eqy -f -j "$proof_jobs" -d eqy)
    fi
    (cd "$tree" && exec timeout --kill-after=30 "$proof_limit" \
      "${proof_cmd[@]}" "$root/${proof[$id]}" >"$proof_log" 2>&1) &
    proof_pid=$!
  fi

  # Run each of the row's tests until one catches the fault. A row with a proof
  # runs only the first, because the proof decides it and the run only shows
  # that the copy builds and passes.
  for run in ${runs[$test]}; do
    limit=${MUTANT_TIMEOUT:-$((120 + 10 * ${base_seconds[$run]}))}
    read -r result taken < <(run_test "$tree" "$run" "$limit" "$tree/$run.log")
    [ "$result" = survived ] || break
    [ -z "$proof_pid" ] || break
  done

  # Take the proof for a survivor, and stop it otherwise. Stopping timeout
  # stops its whole process group.
  if [ -n "$proof_pid" ]; then
    if [ "$result" != survived ]; then
      kill "$proof_pid" 2>/dev/null || true
      wait "$proof_pid" 2>/dev/null || true
    elif wait "$proof_pid"; then
      result=equivalent
    else
      result="survived, proof failed (log in $tree/$proof_log)"
    fi
  fi
  seconds=$((SECONDS - start))
  printf '%s\t%s\t%s\t%s\n' "$place" "$line" "$result" "$seconds" >"$tree/result"
}

# Report one row as it ends
report_row() {
  local id=$1 place line result seconds
  IFS=$'\t' read -r place line result seconds <"$out/$id/result"
  case $place in
    ok | "$result") place= ;;
    *) place=" ($place)" ;;
  esac
  echo "mutant $id (${row_unit[$id]}, ${row_test[$id]}) ${row_file[$id]}:$line:" \
    "$result${seconds:+ in $seconds s}$place"
}

# Start the rows with a proof first, because a proof takes longer than any test, then the
# longest rows by the time their tests took on the unmodified design, so that no long row is
# left to run alone at the end
order=$(for id in "${ids[@]}"; do
  estimate=0
  [ -n "${proof[$id]:-}" ] && estimate=100000
  for run in ${runs[${row_test[$id]}]}; do
    estimate=$((estimate + ${base_seconds[$run]:-0}))
  done
  echo "$estimate $id"
done | sort -k1,1nr -k2,2 | cut -d ' ' -f 2)

for id in $order; do
  wait_slot
  rm -f "$out/$id/result"
  ( run_row "$id" && report_row "$id" ) &
done
wait

# Write the results and count them. Only a survivor may rest on a waiver.
passed=0 failed=0 killed=0 proved=0 waived_count=0 survived=0 open_count=0 other=0
printf 'id\tunit\ttest\tfile\tline\tplace\tresult\tseconds\twaiver\n' >"$results"
for id in "${ids[@]}"; do
  place=ok line=${row_line[$id]} result=error seconds=
  if [ -f "$out/$id/result" ]; then
    IFS=$'\t' read -r place line result seconds <"$out/$id/result"
  fi
  waiver=${waived[$id]:-}
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [ "$result" = equivalent ]; then
    proved=$((proved + 1))
  elif [ "$result" = survived ] && [ -n "$waiver" ] && [ -z "${proof[$id]:-}" ]; then
    waived_count=$((waived_count + 1))
  elif [ "$result" = survived ] && [ -n "${open[$id]:-}" ]; then
    open_count=$((open_count + 1))
    result="survived, open"
  elif [[ $result == survived* ]]; then
    survived=$((survived + 1))
  else
    other=$((other + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "${row_unit[$id]}" "${row_test[$id]}" \
    "${row_file[$id]}" "$line" "$place" "$result" "$seconds" "$waiver" >>"$results"
done
passed=$((killed + proved + waived_count))
failed=$((survived + other))

# Summarize
echo "mutants: results in $results"
echo "mutants: ${#ids[@]} rows, $killed killed, $proved proved equivalent, $waived_count waived," \
  "$survived survived, $open_count open, $other not run, not built or timed out" | tee "$out/summary.txt"
echo "$passed passed, $failed failed" | tee -a "$out/summary.txt"
[ "$failed" -eq 0 ]
