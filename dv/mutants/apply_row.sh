#!/usr/bin/env bash
# usage: apply_row.sh ID OUT
# Writes the file of row ID with the row applied to OUT, for a proof that reads it in place of the
# file of the design. It fails when the old text is not on the row's line.
set -euo pipefail

cd "$(dirname "$0")/../.."
id=$1
out=$2
IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F '\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
if [ -z "${file:-}" ]; then
  echo "apply_row: no row $id in dv/mutants/mutants.tsv" >&2
  exit 1
fi

OLD=$old NEW=$new awk -v target="$line" '
  FNR == target {
    match($0, /^[ \t]*/)
    if (substr($0, RLENGTH + 1) != ENVIRON["OLD"]) exit 1
    $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
    found = 1
  }
  { print }
  END { if (!found) exit 1 }
' "$file" > "$out"
