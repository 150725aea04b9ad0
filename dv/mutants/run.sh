#!/usr/bin/env bash
# apply each mutant of mutants.tsv to a copy of the tree and run its test
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
rm -rf "$work"
mkdir -p "$work/gold"
(cd "$root" && git archive HEAD rtl dv/mutants/equiv) | tar -x -C "$work/gold"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  mkdir -p "$copy"
  (cd "$root" && git archive HEAD rtl dv Makefile) | tar -x -C "$copy"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo -e "$id\tgone\t$test"
    return
  fi
  local unit=${test#unit-}
  (cd "$copy" && timeout "$limit" make -s "$test" BUILD=build JOBS=1 > run.log 2>&1)
  local status=$?
  if [ ! -x "$copy/build/unit/$unit/tb_$unit" ]; then
    echo -e "$id\tbuild-error\t$test"
  elif [ "$status" -eq 124 ]; then
    echo -e "$id\ttimeout\t$test"
  elif [ "$status" -ne 0 ]; then
    echo -e "$id\tkilled\t$test"
  elif [ -f "$root/dv/mutants/equiv/$id.eqy" ]; then
    # a survivor with a proof script is run through eqy against the unmutated tree
    sed -e "s#@GOLD@#$work/gold#g" -e "s#@GATE@#$copy#g" "$root/dv/mutants/equiv/$id.eqy" > "$copy/$id.eqy"
    if (cd "$copy" && timeout "$limit" eqy -j 4 -f "$id.eqy" > eqy.log 2>&1); then
      echo -e "$id\tequivalent\t$test"
    else
      echo -e "$id\tsurvived\t$test"
    fi
  else
    echo -e "$id\tsurvived\t$test"
  fi
  rm -rf "$copy/build"
}
export -f run_one
export root work limit

tail -n +2 "$table" | awk -F'\t' -v units="${MUTANT_UNITS:-}" '
  units == "" || index(" " units " ", " " $2 " ") { print $1 "\t" $4 "\t" $5 "\t" $7 "\t" $8 "\t" $9 }' |
  while IFS=$'\t' read -r id file line old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort > "$work/results.tsv"

cat "$work/results.tsv"
waivers=$root/dv/mutants/waived.tsv
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
equivalent=$(grep -c $'\tequivalent\t' "$work/results.tsv")
survived=$(grep -c $'\tsurvived\t' "$work/results.tsv")
other=$(grep -vc $'\tkilled\t\|\tsurvived\t\|\tequivalent\t' "$work/results.tsv")
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $other not run (build error, time-out or line gone)"
failed=0
waived=0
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
done < "$work/results.tsv"
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived survivors are waived, at most 2 may be"
  failed=$((failed + waived - 2))
fi
echo "$((killed + equivalent + waived)) passed, $failed failed"
[ "$failed" -eq 0 ]
