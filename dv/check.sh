#!/usr/bin/env bash
# =============================================================================
# check.sh : run one check or test and report results
# =============================================================================
#
#   check.sh cmd RESULT ID LOG -- COMMAND..   any command, passes on exit 0
#   check.sh test NAME SIM DIR RESULT         one test on one simulator (env below)
#   check.sh mutant ID TESTRESULT RESULT      classify a mutant from its test run
#   check.sh report FILES..                   print results and the count line
#   check.sh times DIR [COUNT]                longest jobs by CPU time under DIR
#
# A result file holds one line per run: ID STATUS DETAIL. The test mode reads
# GEN, BUILD, RUN (with @SEED@), SEEDS, TIMEOUT and ERROR_LINE from the
# environment. The cmd and test modes write beside RESULT a file NAME.time
# (RESULT without its extension) with one line: ID CPU WALL USER SYSTEM, in
# seconds.

set -u
KNOWN_FAILING=${KNOWN_FAILING:-dv/tests/known_failing.txt}
KNOWN_SURVIVORS=${KNOWN_SURVIVORS:-dv/mutants/known_survivors.txt}
TIMEOUT=${TIMEOUT:-300}

# Run a command under a wall-clock limit, output into a log
run_logged() {
  local log=$1
  shift
  timeout -k 10 "$TIMEOUT" bash -c "$*" </dev/null >"$log" 2>&1
}

# Failed checks of a run that reached its TEST FAILED line, as ID,ID.. from
# its CHECK-FAIL lines. Fails when the run names no check, when it also
# printed TEST PASSED, when a CHECK-FAIL line has no id, or when any other
# error line of the simulator (ERROR_LINE, an extended regular expression)
# stands in its log, such as a failed assertion of the design.
failed_checks() {
  [ -n "${ERROR_LINE:-}" ] && grep -q 'TEST FAILED' "$1" && ! grep -q 'TEST PASSED' "$1" || return 1
  awk -v error="$ERROR_LINE" '
    match($0, /CHECK-FAIL [^ :]+:/) {
      id = substr($0, RSTART + 11, RLENGTH - 12)
      if (!(id in seen)) list = list (list == "" ? "" : ",") id
      seen[id] = 1
      next
    }
    /CHECK-FAIL/ { other = 1 }
    $0 ~ error && !/TEST FAILED/ { other = 1 }
    END { if (other || list == "") exit 1; print list }' "$1"
}

# Paths in messages relative to the current folder
rel() { echo "${1#"$PWD"/}"; }

# CPU time of every process this job waited for, and its wall time
started=$EPOCHREALTIME
record_times() {
  local file=${1%.*}.time id=$2
  times >"$file.tmp"
  awk -v id="$id" -v start="$started" -v end="$EPOCHREALTIME" '
    NR == 2 {
      split($1, u, /[ms]/)
      split($2, s, /[ms]/)
      printf "%s %.1f %.1f %.1f %.1f\n", id, 60 * (u[1] + s[1]) + u[2] + s[2], end - start, 60 * u[1] + u[2], 60 * s[1] + s[2]
    }' "$file.tmp" >"$file"
  rm -f "$file.tmp"
}

mode=${1:-}
shift || true

case "$mode" in

# -----------------------------------------------------------------------------
# Any command
# -----------------------------------------------------------------------------
cmd)
  result=$1 id=$2 log=$3
  shift 4
  mkdir -p "$(dirname "$result")" "$(dirname "$log")"
  run_logged "$log" "$*"
  rc=$?
  if [ $rc -eq 0 ]; then
    echo "$id PASS" >"$result"
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "$id FAIL time-out after ${TIMEOUT} s, see $log" >"$result"
  else
    echo "$id FAIL exit $rc, see $log" >"$result"
  fi
  record_times "$result" "$id"
  ;;

# -----------------------------------------------------------------------------
# One test on one simulator
# -----------------------------------------------------------------------------
test)
  name=$1 sim=$2 dir=$3 result=$4
  rm -rf "$dir"
  mkdir -p "$dir"
  : >"$result.tmp"
  fail_all() {
    for seed in $SEEDS; do
      echo "test:$name:$sim:seed$seed FAIL $1" >>"$result.tmp"
    done
  }
  if [ -z "${SEEDS// /}" ]; then
    echo "test:$name:$sim FAIL no seed given" >>"$result.tmp"
  elif [ -n "${GEN:-}" ] && ! run_logged "$dir/gen.log" "$GEN"; then
    fail_all "stimulus generation, see $(rel "$dir")/gen.log"
  elif [ -n "${BUILD:-}" ] && ! run_logged "$dir/build.log" "cd $dir && $BUILD"; then
    fail_all "build, see $(rel "$dir")/build.log"
  else
    for seed in $SEEDS; do
      log=$dir/run_seed$seed.log
      id=test:$name:$sim:seed$seed
      run_logged "$log" "cd $dir && ${RUN//@SEED@/$seed}"
      rc=$?
      if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
        echo "$id FAIL time-out after ${TIMEOUT} s, see $(rel "$log")" >>"$result.tmp"
      elif [ $rc -eq 0 ] && grep -q 'TEST PASSED' "$log" && ! grep -q 'CHECK-FAIL' "$log" &&
        ! grep -q 'TEST FAILED' "$log" && { [ -z "${ERROR_LINE:-}" ] || ! grep -Eq "$ERROR_LINE" "$log"; }; then
        echo "$id PASS" >>"$result.tmp"
      elif [ $rc -lt 128 ] && ids=$(failed_checks "$log"); then
        echo "$id FAIL checks $ids failed, see $(rel "$log")" >>"$result.tmp"
      elif [ $rc -ne 0 ]; then
        echo "$id FAIL exit $rc, see $(rel "$log")" >>"$result.tmp"
      elif grep -q 'TEST PASSED' "$log"; then
        echo "$id FAIL TEST PASSED beside a failed check or an error line, see $(rel "$log")" >>"$result.tmp"
      else
        echo "$id FAIL no TEST PASSED line, see $(rel "$log")" >>"$result.tmp"
      fi
      # A mutant is killed by its first failing seed, so the rest need not run
      if [ "${STOP_AT_FAIL:-0}" = 1 ] && grep -q ' FAIL' "$result.tmp"; then
        break
      fi
    done
  fi
  mv "$result.tmp" "$result"
  record_times "$result" "test:$name:$sim"
  ;;

# -----------------------------------------------------------------------------
# Mutant, from the run of its catching test
# -----------------------------------------------------------------------------
mutant)
  id=$1 testresult=$2 result=$3
  mkdir -p "$(dirname "$result")"
  if [ ! -s "$testresult" ]; then
    echo "mutant:$id NO-BUILD no test result ($testresult)" >"$result"
  elif grep -q ' FAIL build' "$testresult"; then
    echo "mutant:$id NO-BUILD $(grep -m1 ' FAIL' "$testresult" | cut -d' ' -f3-)" >"$result"
  elif grep -q ' FAIL stimulus' "$testresult"; then
    echo "mutant:$id ERROR $(grep -m1 ' FAIL' "$testresult" | cut -d' ' -f3-)" >"$result"
  elif grep -v ' FAIL time-out' "$testresult" | grep -q ' FAIL'; then
    echo "mutant:$id KILLED $(grep -v ' FAIL time-out' "$testresult" | grep -m1 ' FAIL' | cut -d' ' -f3-)" >"$result"
  elif grep -q ' FAIL time-out' "$testresult"; then
    echo "mutant:$id TIME-OUT wall clock, not a kill" >"$result"
  else
    echo "mutant:$id SURVIVED" >"$result"
  fi
  ;;

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
report)
  passed=0 failed=0 known=0 fixed=0

  # One test run. A failed run is a known failure only when it reached its
  # end and every check that failed is listed for its test. Every listed
  # check that did not fail in a completed run is reported as passing.
  report_test() {
    local name listed failed_ids unlisted="" reasons="" passing="" check
    name=$(echo "$id" | cut -d: -f2)
    declare -A listed_reason=()
    if [ -f "$KNOWN_FAILING" ]; then
      while read -r check text; do
        listed_reason[$check]=$text
      done < <(awk -v n="$name" '$1 == n && NF >= 3 { $1 = ""; sub(/^ /, ""); print }' "$KNOWN_FAILING")
    fi
    listed=" ${!listed_reason[*]} "
    failed_ids=""
    if [ "$status" = FAIL ] && [[ $detail =~ ^checks\ ([^ ]+)\ failed ]]; then
      failed_ids=" ${BASH_REMATCH[1]//,/ } "
      for check in $failed_ids; do
        if [ -n "${listed_reason[$check]+set}" ]; then
          reasons+="${reasons:+; }$check: ${listed_reason[$check]}"
        else
          unlisted+="${unlisted:+ }$check"
        fi
      done
    fi
    if [ "$status" = PASS ] || [ -n "$failed_ids" ]; then
      for check in $listed; do
        [[ $failed_ids == *" $check "* ]] || passing+="${passing:+ }$check"
      done
    fi
    if [ -n "$passing" ]; then
      printf '%-11s %s check %s (listed as known-failing but passes: take it off the list)\n' "PASS" "$id" "$passing"
      fixed=$((fixed + 1))
    fi
    if [ "$status" = PASS ]; then
      [ -n "$passing" ] || printf '%-11s %s\n' "PASS" "$id"
      passed=$((passed + 1))
    elif [ -n "$failed_ids" ] && [ -z "$unlisted" ]; then
      printf '%-11s %s %s [known: %s]\n' "KNOWN-FAIL" "$id" "$detail" "$reasons"
      known=$((known + 1))
    else
      printf '%-11s %s%s%s\n' "$status" "$id" "${detail:+ $detail}" "${unlisted:+ [not listed: $unlisted]}"
      failed=$((failed + 1))
    fi
  }

  declare -A mutant_count=()
  mutants=0
  for file in "$@"; do
    if [ ! -s "$file" ]; then
      echo "FAIL        ${file}: no result written"
      failed=$((failed + 1))
      continue
    fi
    while read -r id status detail; do
      reason=""
      if [[ $id == mutant:* ]]; then
        mutants=$((mutants + 1))
        mutant_count[$status]=$((${mutant_count[$status]:-0} + 1))
      fi
      if [[ $id == test:* ]]; then
        report_test
        continue
      elif [[ $id == mutant:* ]] && [[ $status == SURVIVED || $status == NO-BUILD ]] && [ -f "$KNOWN_SURVIVORS" ]; then
        name=${id#mutant:}
        reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$KNOWN_SURVIVORS")
      fi
      case "$status" in
        PASS | KILLED | EQUIVALENT | WAIVED | BOUNDED)
          if [ -n "$reason" ]; then
            printf '%-11s %s (listed as known-failing but passes: take it off the list)\n' "PASS" "$id"
            fixed=$((fixed + 1))
          else
            printf '%-11s %s%s\n' "$status" "$id" "${detail:+ $detail}"
          fi
          passed=$((passed + 1))
          ;;
        *)
          if [ -n "$reason" ]; then
            printf '%-11s %s %s [known: %s]\n' "KNOWN-FAIL" "$id" "$detail" "$reason"
            known=$((known + 1))
          else
            printf '%-11s %s%s\n' "$status" "$id" "${detail:+ $detail}"
            failed=$((failed + 1))
          fi
          ;;
      esac
    done <"$file"
  done
  # Mutant table: every row of the enabled units ran, and at most two rows are
  # excused (waived, or equal by a bounded proof only)
  if [ $mutants -gt 0 ] || [ "${MUTANT_EXPECTED:-0}" -gt 0 ]; then
    killed=${mutant_count[KILLED]:-0} equal=${mutant_count[EQUIVALENT]:-0} bounded=${mutant_count[BOUNDED]:-0}
    waived=${mutant_count[WAIVED]:-0} survived=${mutant_count[SURVIVED]:-0} unbuilt=${mutant_count[NO-BUILD]:-0}
    excused=$((waived + bounded))
    undecided=$((mutants - killed - equal - excused - survived - unbuilt))
    echo "mutants: $mutants of ${MUTANT_EXPECTED:-?} rows run: $killed killed, $equal proved equal," \
      "$bounded equal by a bounded proof only, $waived waived, $survived survived, $unbuilt not built," \
      "$undecided not decided"
    if [ -n "${MUTANT_EXPECTED:-}" ] && [ "$mutants" -ne "$MUTANT_EXPECTED" ]; then
      echo "FAIL        mutants: $mutants results for $MUTANT_EXPECTED rows of the table"
      failed=$((failed + 1))
    fi
    if [ $excused -gt 2 ]; then
      echo "FAIL        mutants: $excused rows waived or equal by a bounded proof only, at most 2 allowed"
      failed=$((failed + 1))
    fi
  fi
  if [ $known -gt 0 ] || [ $fixed -gt 0 ]; then
    echo "$known known-fail (not counted below), $fixed listed as known-failing but passed"
  fi
  echo "$passed passed, $failed failed"
  [ $failed -eq 0 ]
  ;;

# -----------------------------------------------------------------------------
# Longest jobs
# -----------------------------------------------------------------------------
# Every time file under DIR, longest CPU first, into DIR/results/times.txt,
# and the first COUNT of them with the sum on the console
times)
  dir=$1 count=${2:-10}
  table=$dir/results/times.txt
  mkdir -p "$(dirname "$table")"
  find "$dir" -name '*.time' -type f -exec cat {} + 2>/dev/null | sort -k2,2nr >"$table"
  echo "Longest jobs by CPU time (seconds), all of them in $(rel "$table"):"
  awk -v count="$count" '
    NF != 5 { bad++; next }
    { cpu += $2; jobs++ }
    jobs <= count { printf "  %9.1f CPU %9.1f wall  %s\n", $2, $3, $1 }
    END {
      printf "  %9.1f CPU in %d jobs\n", cpu, jobs
      if (bad) printf "  %d lines of the table are not in the form ID CPU WALL USER SYSTEM\n", bad
    }' "$table"
  ;;

*)
  echo "usage: check.sh cmd|test|mutant|report|times ..." >&2
  exit 2
  ;;
esac
