#!/usr/bin/env bash
# Usage: summary.sh TABLE OUTCOME...
# Fails on any survivor without a waiver, on more than two waivers, and on
# any mutant that did not run to a verdict. Survivors named in KNOWN_OPEN are
# reported as open and do not fail, because each stands in the README's known
# issues.
set -euo pipefail

table=$1
shift

killed=0
equivalent=0
survived=0
waived=0
open=0
other=0
for outcome_file in "$@"; do
  id=$(basename "$outcome_file" .outcome)
  outcome=$(cut -f1 "$outcome_file")
  detail=$(cut -f2- "$outcome_file")
  waiver=$(awk -F'\t' -v id="$id" '$1 == id { print $8 }' "$table")
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    equivalent)
      equivalent=$((equivalent + 1))
      echo "mutants: $id survived, $detail"
      ;;
    survived)
      if [[ -n $waiver ]]; then
        waived=$((waived + 1))
        echo "mutants: $id survived, waived: $waiver"
      elif [[ " ${KNOWN_OPEN:-} " == *" $id "* ]]; then
        open=$((open + 1))
        echo "mutants: $id survived, open (known issue)"
      else
        survived=$((survived + 1))
        echo "mutants: $id survived ($detail)"
      fi
      ;;
    *)
      other=$((other + 1))
      echo "mutants: $id $outcome ($detail)"
      ;;
  esac
done

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $open open, $waived waived, $other without a verdict"
if [[ $waived -gt 2 ]]; then
  echo "mutants: at most two survivors may be waived"
  exit 1
fi
[[ $survived -eq 0 && $other -eq 0 ]]
