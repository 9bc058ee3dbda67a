#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$(pwd)
table=dv/mutants/mutants.tsv
ready=dv/mutants/units_ready.txt
jobs=${JOBS:-$(nproc)}

row_of() {
  awk -F '\t' -v id="$1" '$1 == id' "$table"
}

# one row, applied to its own copy of rtl/ and run through the make test harness
if [ "${1:-}" = --row ]; then
  id=$2
  IFS=$'\t' read -r _ _ _ file _ _ _ _ test status <<< "$(row_of "$id")"
  dir=build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  if [ -d include ]; then
    ln -s "$root/include" "$dir/include"
  fi

  if ! bash dv/mutants/apply_row.sh "$id" "$dir/mutated.sv"; then
    echo line-gone > "$dir/outcome"
    exit 0
  fi
  mv "$dir/mutated.sv" "$dir/$file"

  if ! make --no-print-directory -C "$dir" -f "$root/Makefile" BUILD=build "build/test/$test/result" \
    > "$dir/make.log" 2>&1; then
    echo harness-error > "$dir/outcome"
    exit 0
  fi
  case $(cat "$dir/build/test/$test/result") in
    pass) echo survived ;;
    fail) echo killed ;;
    no-build) echo no-build ;;
    time-out) echo time-out ;;
    *) echo harness-error ;;
  esac > "$dir/outcome"

  # a row called equivalent runs its proof, and only a proof that exits 0 stands
  if [[ $status =~ ^equivalent ]]; then
    proof=dv/mutants/${id,,}/prove.sh
    if [ ! -f "$proof" ]; then
      echo missing > "$dir/proof"
    elif bash "$proof" > "$dir/proof.log" 2>&1; then
      echo proved > "$dir/proof"
    else
      echo failed > "$dir/proof"
    fi
  fi
  exit 0
fi

ci=0
rows_only=0
case "${1:-}" in
  --ci) ci=1 ;;
  --rows) rows_only=1 ;;
esac

ready_units=$(awk '!/^#/ && NF >= 2 { print $1 }' "$ready")
if [ $ci -eq 1 ] && [ -z "$ready_units" ]; then
  echo "mutants: no unit is listed as ready in $ready, so no mutant was run"
  exit 0
fi

ids=()
while IFS=$'\t' read -r id unit _; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  if [ $ci -eq 0 ] || grep -qxF "$unit" <<< "$ready_units"; then
    ids+=("$id")
  fi
done < "$table"

# a ready unit joins with its share of rows, so a ready unit without rows is an error
if [ $ci -eq 1 ]; then
  for unit in $ready_units; do
    if ! awk -F '\t' -v unit="$unit" '$2 == unit { found = 1 } END { exit !found }' "$table"; then
      echo "mutants: unit $unit is ready but has no row in $table" >&2
      exit 1
    fi
  done
fi
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: $table has no row yet, so no mutant was run"
  exit 0
fi

waived=$(awk -F '\t' '$1 ~ /^M[0-9]+$/ && $10 ~ /^waived/' "$table" | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows are waived, and at most two may be" >&2
  exit 1
fi

# rows caught by a top-level test build the whole block, so they start first
run_rows() {
  for id in "${ids[@]}"; do
    test=$(row_of "$id" | cut -f 9)
    if [ -d "dv/top/$test" ]; then echo "0 $id"; else echo "1 $id"; fi
  done | sort -s -k 1,1 | cut -d ' ' -f 2 | xargs -P "$jobs" -n 1 bash "$0" --row || true
}

# --rows only applies and runs every row, so that CI can build the copies beside make test
if [ $rows_only -eq 1 ]; then
  run_rows
  exit 0
fi

# every catching test must pass on the unchanged design first
# MUTANTS_BASELINE names a build folder in which make test has just run on this same tree, and its
# results are taken instead of building every catching test a second time
tests=$(for id in "${ids[@]}"; do row_of "$id" | cut -f 9; done | sort -u)
baseline=${MUTANTS_BASELINE:-build/mutants/baseline}
if [ -z "${MUTANTS_BASELINE:-}" ]; then
  make --no-print-directory -j"$jobs" BUILD=$baseline \
    $(for test in $tests; do echo "$baseline/test/$test/result"; done)
fi
for test in $tests; do
  if [ "$(cat "$baseline/test/$test/result" 2> /dev/null)" != pass ]; then
    echo "mutants: catching test $test does not pass on the design itself, see $baseline/test/$test" >&2
    exit 1
  fi
done

# MUTANTS_ROWS_DONE=1 reports the outcomes that run.sh --rows left on this same tree
if [ "${MUTANTS_ROWS_DONE:-0}" != 1 ]; then
  run_rows
fi

killed=0
proved=0
waived_rows=0
uncovered=0
other=0
printf '%-5s %-9s %-8s %-28s %-10s %s\n' id unit class line operator outcome
for id in "${ids[@]}"; do
  IFS=$'\t' read -r _ unit class file line _ _ operator _ status <<< "$(row_of "$id")"
  outcome=$(cat "build/mutants/$id/outcome" 2> /dev/null || echo harness-error)
  case $outcome in
    killed)
      killed=$((killed + 1))
      ;;
    survived)
      if [[ $status =~ ^waived ]]; then
        waived_rows=$((waived_rows + 1))
        outcome="survived, $status"
      elif [[ $status =~ ^equivalent ]]; then
        proof=$(cat "build/mutants/$id/proof" 2> /dev/null || echo "not run")
        if [ "$proof" = proved ]; then
          proved=$((proved + 1))
          outcome="survived, proof passed"
        else
          uncovered=$((uncovered + 1))
          outcome="survived, proof $proof (see build/mutants/$id/proof.log)"
        fi
      else
        uncovered=$((uncovered + 1))
      fi
      ;;
    *)
      other=$((other + 1))
      ;;
  esac
  printf '%-5s %-9s %-8s %-28s %-10s %s\n' "$id" "$unit" "$class" "${file#rtl/}:$line" \
    "$operator" "$outcome"
done

echo "${#ids[@]} rows, $killed killed, $proved proved equivalent, $waived_rows waived," \
  "$uncovered survived without cover, $other did not run (no-build, time-out, line-gone or" \
  "harness-error)"
[ $uncovered -eq 0 ] && [ $other -eq 0 ]
