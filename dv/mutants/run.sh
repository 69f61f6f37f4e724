#!/usr/bin/env bash
# Usage: run.sh MUTANT_ID [OUTCOME_FILE]
# Applies one fault from mutants.tsv to a copy of the tree under
# build/mutants/ID and runs its catching test there at one seed. Outcomes: killed,
# survived, equivalent, no-build, line-gone, timeout, error. Only killed counts
# as a kill. A survivor with a proof in proofs/ID.eqy is equivalent when the
# proof passes.
set -euo pipefail

id=$1
here=$(dirname "$0")
root=$(cd "$here/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
copy=$root/build/mutants/$id
outcome_file=${2:-$copy.outcome}
: "${MUTANT_TIMEOUT:=600}"

mapfile -t fields < <(awk -F'\t' -v id="$id" '$1 == id { for (i = 1; i <= 8; i++) print $i }' "$table")
if [[ ${#fields[@]} -ne 8 ]]; then
  echo "mutant $id: no such row in $table"
  exit 1
fi
file=${fields[1]}
line=${fields[2]}
kind=${fields[5]}
test_entry=${fields[6]}
test=${test_entry%%:*}
seed=
[[ $test_entry == *:* ]] && seed=${test_entry#*:}
if [[ -z $test ]]; then
  echo "mutant $id: no catching test"
  exit 1
fi
# One seed: the row's own, else the one make passes, else the test's first
[[ -z $seed ]] && seed=${MUTANT_SEED:-}
if [[ -z $seed ]]; then
  seed=$(make -s --no-print-directory -C "$root" mutants-seed MUTANT_TEST="$test")
fi

report() {
  mkdir -p "$(dirname "$outcome_file")"
  printf '%s\t%s\n' "$1" "$2" > "$outcome_file"
  printf 'mutant %s %s (%s:%s, %s, %s)\n' "$id" "$1" "$file" "$line" "$kind" "$2"
}

# Fresh copy of the project's files only: tracked and untracked sources, no
# build output and no scratch files that running tools drop into the tree
rm -rf "$copy"
mkdir -p "$copy"
if git -C "$root" rev-parse --is-inside-work-tree > /dev/null 2>&1; then
  git -C "$root" ls-files -z --cached --others --exclude-standard \
    | (cd "$root" && xargs -0 -r sh -c 'for f; do [ -f "$f" ] && printf "%s\0" "$f"; done' sh) \
    | tar -C "$root" --null -T - -cf - | tar -C "$copy" -xf -
else
  tar -C "$root" --exclude=./build --exclude=./.git --exclude='./.*.d' \
    --exclude='./cc*' -cf - . | tar -C "$copy" -xf -
fi

# The line must still read exactly as drawn
if ! OLD=${fields[3]} NEW=${fields[4]} awk -v number="$line" '
  FNR == number {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    if (text != ENVIRON["OLD"]) exit 3
    match($0, /^[ \t]*/)
    print substr($0, 1, RLENGTH) ENVIRON["NEW"]
    found = 1
    next
  }
  { print }
  END { if (!found) exit 3 }
' "$root/$file" > "$copy/$file.mutant"; then
  report line-gone "line $line no longer reads as drawn"
  exit 0
fi
mv "$copy/$file.mutant" "$copy/$file"

make_arguments=(test BUILD=build "TESTS=$test" KNOWN_FAIL= "${test}_TIMEOUT=$MUTANT_TIMEOUT" "${test}_SEEDS=$seed"
  STOP_AT_FIRST_ERROR=1)
make -C "$copy" --no-print-directory "${make_arguments[@]}" > "$copy/mutant.log" 2>&1 || true

results=("$copy"/build/"$test"/sim/seed*.result)
if [[ ! -f ${results[0]} ]]; then
  report error "no test result, see $copy/mutant.log"
  exit 0
fi

killed_by=
no_build=
timed_out=
passed=0
for result in "${results[@]}"; do
  outcome=$(cut -f1 "$result")
  seed_name=$(basename "$result" .result)
  case $outcome in
    FAIL) killed_by+=" ${seed_name#seed}" ;;
    BUILD_ERROR) no_build=1 ;;
    TIMEOUT) timed_out+=" ${seed_name#seed}" ;;
    PASS) passed=$((passed + 1)) ;;
  esac
done

if [[ -n $killed_by ]]; then
  report killed "$test seed$killed_by"
elif [[ -n $no_build ]]; then
  report no-build "the copy did not build, see $copy/mutant.log"
elif [[ -n $timed_out ]]; then
  report timeout "$test seed$timed_out ran past $MUTANT_TIMEOUT s"
elif [[ -f $here/proofs/$id.eqy ]]; then
  # A survivor with an equivalence proof: the original file is gold, the mutant
  # gate, with the packages beside them
  proof=$copy/proof
  mkdir -p "$proof"
  cp "$root/$file" "$proof/gold.sv"
  cp "$copy/$file" "$proof/gate.sv"
  cp "$here/proofs/$id.eqy" "$proof/$id.eqy"
  cp "$root"/rtl/pkg/*.sv "$proof/"
  if (cd "$proof" && timeout "$MUTANT_TIMEOUT" eqy -f "$id.eqy" > eqy.log 2>&1) &&
    grep -q 'Successfully proved designs equivalent' "$proof/eqy.log"; then
    report equivalent "$test passed $passed run(s), proved equivalent by $id.eqy"
  else
    report survived "$test passed $passed run(s), equivalence not proved, see $proof/eqy.log"
  fi
else
  report survived "$test passed $passed run(s)"
fi
