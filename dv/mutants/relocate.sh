#!/usr/bin/env bash
# Usage: relocate.sh
# After an RTL change, points each row of mutants.tsv at the line that now
# holds its old text, and marks the rows whose text is gone.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
python3 dv/mutants/mutate.py relocate dv/mutants/mutants.tsv
