#!/usr/bin/env bash
# apply mutants of mutants.tsv to copies of the committed tree and run their tests, a unit
# testbench target or tb:NAME, one top-level test on the ROWS=8 model
# usage: run.sh prepare | run.sh one ID | run.sh equiv ID | run.sh report ID...
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waived.tsv
work=${MUTANT_WORK:-$root/build/mutants}
limit=${MUTANT_TIMEOUT:-900}

prepare() {
  rm -rf "$work"
  mkdir -p "$work/gold"
  (cd "$root" && git archive HEAD rtl dv Makefile) | tar -x -C "$work/gold"
}

run_one() {
  local id=$1 file line old new test status
  IFS=$'\t' read -r _ _ _ file line _ old new test < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "${test:-}" ]; then
    echo "mutants: $id is not in $table"
    return 1
  fi
  if [ ! -d "$work/gold" ]; then
    echo "mutants: $work/gold is missing, run.sh prepare makes it"
    return 1
  fi
  local unit=${test#unit-}
  local copy=$work/$id
  rm -rf "$copy"
  cp -r "$work/gold" "$copy"

  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    status=gone
  else
    # The build waits for jobs of the shared pool, so only the test run is timed. A time-out
    # is a failure of the run, never a kill, and the cycle watchdogs end a hang long before it.
    local binary=build/unit/$unit/tb_$unit code=0
    local run=(make -s "$test" BUILD=build)
    if [[ $test == tb:* ]]; then
      binary=build/tb/rows8/Vbza_top
      run=("$binary" "+test=${test#tb:}" +verilator+rand+reset+2 +verilator+coverage+file+build/coverage.dat)
    fi
    (cd "$copy" && make -s "$binary" BUILD=build > build.log 2>&1)
    if [ -x "$copy/$binary" ]; then
      (cd "$copy" && timeout "$limit" "${run[@]}" > run.log 2>&1)
      code=$?
    fi
    if [ ! -x "$copy/$binary" ]; then
      status=build-error
    elif [ "$code" -eq 124 ]; then
      status=timeout
    elif [ "$code" -ne 0 ]; then
      status=killed
    else
      status=survived
    fi
  fi
  echo -e "$id\t$status\t$test" > "$work/$id.result"
  rm -rf "$copy/build"
}

# The proof of a mutant with a script in equiv/ runs as its own job beside the test, because
# it takes longer than the build and the test together. Its result counts only for a survivor.
run_equiv() {
  local id=$1 file line old new proof=$root/dv/mutants/equiv/$1.eqy
  local copy=$work/$id.equiv
  rm -f "$work/$id.equiv.result"
  [ -f "$proof" ] || return 0
  IFS=$'\t' read -r _ _ _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  rm -rf "$copy"
  cp -r "$work/gold" "$copy"
  local status=not-proved
  if python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    sed -e "s#@GOLD@#$work/gold#g" -e "s#@GATE@#$copy#g" "$proof" > "$copy/$id.eqy"
    # eqy starts its solvers in process groups of their own and stops them on SIGTERM, so
    # timeout stays in the caller's group to pass on a stop of the whole run.
    if (cd "$copy" && timeout --foreground "$limit" eqy -j 2 -f "$id.eqy" > eqy.log 2>&1); then
      status=equivalent
    fi
  fi
  echo "$status" > "$work/$id.equiv.result"
}

report() {
  local results=$work/results.tsv id status
  : > "$results"
  for id in "$@"; do
    if [ -f "$work/$id.result" ]; then
      if grep -q $'\tsurvived\t' "$work/$id.result" && grep -qx equivalent "$work/$id.equiv.result" 2>/dev/null; then
        sed 's/\tsurvived\t/\tequivalent\t/' "$work/$id.result" >> "$results"
      else
        cat "$work/$id.result" >> "$results"
      fi
    else
      echo -e "$id\tnot-run\t-" >> "$results"
    fi
  done
  sort -o "$results" "$results"
  cat "$results"

  local killed equivalent survived other
  killed=$(grep -c $'\tkilled\t' "$results")
  equivalent=$(grep -c $'\tequivalent\t' "$results")
  survived=$(grep -c $'\tsurvived\t' "$results")
  other=$(grep -vc $'\tkilled\t\|\tsurvived\t\|\tequivalent\t' "$results")
  echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $other not run (build error, time-out or line gone)"

  local failed=0 waived=0
  while IFS=$'\t' read -r id status _; do
    case "$status" in
      killed | equivalent) ;;
      survived)
        if grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
          waived=$((waived + 1))
        else
          echo "mutants: $id survived and is neither waived nor proved equivalent"
          failed=$((failed + 1))
        fi
        ;;
      *)
        echo "mutants: $id $status"
        failed=$((failed + 1))
        ;;
    esac
  done < "$results"
  if [ "$waived" -gt 2 ]; then
    echo "mutants: $waived survivors are waived, at most 2 may be"
    failed=$((failed + waived - 2))
  fi
  echo "$((killed + equivalent + waived)) passed, $failed failed"
  [ "$failed" -eq 0 ]
}

case "${1:-}" in
  prepare) prepare ;;
  one) run_one "$2" ;;
  equiv) run_equiv "$2" ;;
  report)
    shift
    report "$@"
    ;;
  *)
    echo "usage: $0 prepare | one ID | equiv ID | report ID..." >&2
    exit 2
    ;;
esac
