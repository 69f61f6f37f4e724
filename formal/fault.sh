#!/usr/bin/env bash
# Usage: fault.sh ID, the proof of one faults.tsv row on a copy with its deliberate test bug
set -euo pipefail

id=$1
here=$(dirname "$0")
root=$(cd "$here/.." && pwd)
table=$root/formal/faults.tsv
copy=$root/build/formal-faults/$id
: "${FAULT_TIMEOUT:=5400}"

mapfile -t fields < <(awk -F'\t' -v id="$id" '$1 == id { for (i = 2; i <= 5; i++) print $i }' "$table")
if [[ ${#fields[@]} -ne 4 ]]; then
  echo "fault $id: no such row in $table"
  exit 1
fi
run=${fields[0]}
file=${fields[1]}

# Copy of the project's files, without build output
rm -rf "$copy"
mkdir -p "$copy"
git -C "$root" ls-files -z --cached --others --exclude-standard \
  | (cd "$root" && xargs -0 -r sh -c 'for f; do [ -f "$f" ] && printf "%s\0" "$f"; done' sh) \
  | tar -C "$root" --null -T - -cf - | tar -C "$copy" -xf -

# The old text must sit on exactly one line, which keeps its indentation
if ! OLD=${fields[2]} NEW=${fields[3]} awk '
  {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    if (text == ENVIRON["OLD"]) {
      found++
      match($0, /^[ \t]*/)
      print substr($0, 1, RLENGTH) ENVIRON["NEW"]
      next
    }
  }
  { print }
  END { if (found != 1) exit 3 }
' "$root/$file" > "$copy/$file.fault"; then
  echo "fault $id: the old text is not on exactly one line of $file"
  exit 1
fi
mv "$copy/$file.fault" "$copy/$file"

make -C "$copy" --no-print-directory BUILD=build FORMAL_TIMEOUT="$FAULT_TIMEOUT" \
  "build/formal/$run.result" > "$copy/fault.log" 2>&1 || true

result=$copy/build/formal/$run.result
log=$copy/build/formal/$run/logfile.txt
if [[ ! -f $result ]]; then
  echo "fault $id: no proof result, see $copy/fault.log"
  exit 1
fi
line=$(cat "$result")
# Only a counterexample catches the fault, never a pass, an error or a time-out
failed=$(sed -n 's/.*summary: *\(failed assertion .*\)/\1/p' "$log" 2>/dev/null || true)
if [[ $line == *": FAIL "* ]] && [[ -n $failed ]]; then
  echo "fault $id caught: $line"
  echo "$failed" | sed 's/^/  /'
else
  echo "fault $id not caught: $line"
  exit 1
fi
