#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 UNIT COUNT SEED" >&2
  exit 2
fi
unit=$1
count=$2
seed=$3
if ! [[ $count =~ ^[1-9][0-9]*$ ]]; then
  echo "COUNT must be a positive number" >&2
  exit 2
fi

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
ready=dv/mutants/units_ready.txt
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

test=$(awk -v unit="$unit" '$1 == unit { print $2; exit }' "$ready")
if [ -z "$test" ]; then
  echo "$unit is not in $ready, so it has no catching test yet" >&2
  exit 1
fi

shopt -s nullglob
files=(rtl/hfh_"$unit".sv rtl/hfh_"$unit"_*.sv)
if [ ${#files[@]} -eq 0 ]; then
  echo "no RTL file for unit $unit" >&2
  exit 1
fi

random_source() {
  openssl enc -aes-256-ctr -pbkdf2 -nosalt -pass pass:"$1" < /dev/zero 2> /dev/null
}

# candidate lines, one per line and operator
awk -f dv/mutants/operators.awk -v mode=list "${files[@]}" > "$work/candidates"

# lines already in the table are not drawn again
awk -F '\t' '$1 ~ /^M[0-9]+$/ { print $4 ":" $5 }' "$table" > "$work/used"

for class in control data; do
  awk -F '\t' -v class="$class" '$4 == class' "$work/candidates" \
    | shuf --random-source=<(random_source "$seed-$class") > "$work/$class"
done

# numbering continues after the highest id, since removed rows keep their ids retired
last=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ && substr($1, 2) + 0 > last { last = substr($1, 2) + 0 }
  END { print last + 0 }' "$table")
for ((drawn = 0; drawn < count; drawn++)); do
  number=$((last + drawn + 1))

  # odd rows take control logic, even rows datapath, so the table stays half and half
  if ((number % 2 == 1)); then
    order="control data"
  else
    order="data control"
  fi

  pick=""
  for class in $order; do
    while IFS= read -r candidate; do
      IFS=$'\t' read -r file line _ _ <<< "$candidate"
      if ! grep -qxF "$file:$line" "$work/used"; then
        pick=$candidate
        break
      fi
    done < "$work/$class"
    if [ -n "$pick" ]; then
      break
    fi
  done
  if [ -z "$pick" ]; then
    echo "unit $unit has no undrawn line left" >&2
    exit 1
  fi

  IFS=$'\t' read -r file line operator class <<< "$pick"
  echo "$file:$line" >> "$work/used"
  row=$(awk -f dv/mutants/operators.awk -v mode=apply -v target="$line" -v operator="$operator" "$file")
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\n' "$number" "$unit" "$class" "$file" "$line" \
    "$row" "$test" >> "$work/rows"
done

# rows are added only when the whole count was drawn
cat "$work/rows" >> "$table"
cut -f 1-5,8 "$work/rows"
