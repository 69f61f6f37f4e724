#!/usr/bin/env bash
# Usage: draw.sh [-n COUNT] [-d COMMIT] RTL_FILE_OR_FOLDER...
# Draws COUNT new one-line faults, half in control logic, and appends them to
# mutants.tsv. Rows already in the table are kept and their lines not drawn again.
# With -d, only lines added or changed since COMMIT are drawn.
set -euo pipefail

here=$(dirname "$0")
table=$here/mutants.tsv
retired=$here/retired.tsv
seed_file=$here/seed
count=30
since=

while getopts n:d: option; do
  case $option in
    n) count=$OPTARG ;;
    d) since=$OPTARG ;;
    *) sed -n '2p' "$0"; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if [[ $# -eq 0 ]]; then
  sed -n '2p' "$0"
  exit 2
fi

# Same seed and label, same bytes, so a draw can be repeated
random_source() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass "pass:$(cat "$seed_file"):$1" < /dev/zero 2> /dev/null
}

mapfile -t files < <(find "$@" -name '*.sv' -not -path '*/check/*' | sort)
if [[ ${#files[@]} -eq 0 ]]; then
  echo "draw: no RTL file under $*"
  exit 1
fi

if [[ ! -f $table ]]; then
  printf 'id\tfile\tline\told\tnew\tkind\ttest\twaiver\n' > "$table"
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Candidate lines not in the table yet
awk -F'\t' 'NR > 1 { print $2 "\t" $3 }' "$table" > "$work/taken"
python3 "$here/mutate.py" candidates "${files[@]}" |
  awk -F'\t' 'FILENAME != "-" { taken[$0] = 1; next } !(($1 "\t" $2) in taken)' "$work/taken" - > "$work/candidates"

# Lines added since the commit, from the hunk headers of a diff without context
if [[ -n $since ]]; then
  for file in "${files[@]}"; do
    git diff -U0 "$since" -- "$file" |
      awk -v file="$file" '/^@@ / {
        split(substr($3, 2), range, ",")
        size = (2 in range) ? range[2] : 1
        for (line = range[1]; line < range[1] + size; line++) print file "\t" line
      }'
  done > "$work/added"
  awk -F'\t' 'FILENAME != "-" { added[$0] = 1; next } ($1 "\t" $2) in added' "$work/added" - \
    < "$work/candidates" > "$work/changed"
  mv "$work/changed" "$work/candidates"
fi

# Half control, and where a unit has too few lines of one kind the other
# kind makes up the count
for kind in control data; do
  awk -F'\t' -v kind="$kind" '$3 == kind' "$work/candidates" > "$work/$kind.lines"
done
control_lines=$(wc -l < "$work/control.lines")
data_lines=$(wc -l < "$work/data.lines")
control_count=$(((count + 1) / 2))
((control_count > control_lines)) && control_count=$control_lines
data_count=$((count - control_count))
((data_count > data_lines)) && data_count=$data_lines
control_count=$((count - data_count))
((control_count > control_lines)) && control_count=$control_lines
if ((control_count + data_count < count)); then
  echo "draw: only $((control_count + data_count)) lines for $count faults"
fi
for kind in control data; do
  wanted=${kind}_count
  shuf -n "${!wanted}" --random-source=<(random_source "$kind") "$work/$kind.lines" > "$work/$kind"
done

# Numbers of rows that left the table are not given out again
last_id=$(awk -F'\t' 'FNR > 1 { sub(/^m/, "", $1); if ($1 + 0 > last) last = $1 + 0 } END { print last + 0 }' \
  "$table" $([[ -f $retired ]] && echo "$retired"))
cat "$work/control" "$work/data" | sort -t$'\t' -k1,1 -k2,2n |
  while IFS= read -r row; do
    file=$(cut -f1 <<< "$row")
    line=$(cut -f2 <<< "$row")
    kind=$(cut -f3 <<< "$row")
    operators=$(cut -f4 <<< "$row")
    old=$(cut -f5- <<< "$row")
    operator=$(tr , '\n' <<< "$operators" | shuf -n 1 --random-source=<(random_source "$file:$line"))
    new=$(python3 "$here/mutate.py" apply "$operator" "$old")
    last_id=$((last_id + 1))
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t\t\n' "$last_id" "$file" "$line" "$old" "$new" "$kind" >> "$table"
    printf 'm%03d %s:%s %s %s\n' "$last_id" "$file" "$line" "$kind" "$operator"
  done
