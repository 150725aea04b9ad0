#!/usr/bin/env bash
# apply each mutant of mutants.tsv to a copy of the tree and run its test
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
work=${MUTANT_WORK:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
rm -rf "$work"
mkdir -p "$work"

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
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
survived=$(grep -c $'\tsurvived\t' "$work/results.tsv")
other=$(grep -vc $'\tkilled\t\|\tsurvived\t' "$work/results.tsv")
waived=$(grep -c . "$root/dv/mutants/waived.tsv" 2>/dev/null || echo 0)
echo "mutants: $killed killed, $survived survived, $other not run (build error, time-out or line gone)"
unwaived=0
while IFS=$'\t' read -r id status _; do
  if [ "$status" = survived ] && ! grep -q "^$id"$'\t' "$root/dv/mutants/waived.tsv" 2>/dev/null; then
    unwaived=$((unwaived + 1))
  fi
  if [ "$status" = timeout ]; then
    unwaived=$((unwaived + 1))
  fi
done < "$work/results.tsv"
echo "$killed passed, $unwaived failed"
[ "$unwaived" -eq 0 ]
