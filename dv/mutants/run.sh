#!/usr/bin/env bash
# Runs the deliberate test bugs (mutants) of tables such as dv/mutants/cells.tsv: each one-line
# fault is applied to its own copy of the repository under <out>/<id>/ (never to the product) and
# the test named in the table is run there with make test-one, in that copy's own build folder.
# A mutant is killed when that test fails in simulation (a failed build, a missing line or a
# wall-clock time-out is no kill). A row whose test is eqv:<miter> is a mutant shown equivalent:
# dv/mutants/equiv.sh proves it with that miter instead (EQUIV when proved). A row whose test is
# "waived" is applied (its line must still hold the old text) but not run, its reason is in the
# table; at most two may be waived. Prints one line per mutant, in table order, and "N killed,
# E equivalent (proved), W waived, M survived or not run"; fails if any survived or could not be
# applied, or more than two are waived.
# Usage: dv/mutants/run.sh [-j jobs] [-o out] table.tsv ... [id ...]
#   -j N  runs N mutants at a time (default 1); with N > 1 each mutant's build uses one compile
#         job (VERILATOR_JOBS=1), so that at most N run at once.
#   -o D  folder of the copies (default build/mutants); it must not be inside a copy.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
jobs=1
out=build/mutants
while getopts "j:o:" opt; do
  case "$opt" in
    j) jobs=$OPTARG ;;
    o) out=$OPTARG ;;
    *) echo "usage: $0 [-j jobs] [-o out] table.tsv ... [id ...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
tables=()
ids=()
for a in "$@"; do
  if [[ "$a" == *.tsv ]]; then tables+=("$a"); else ids+=("$a"); fi
done
if ((${#tables[@]} == 0)); then
  echo "usage: $0 [-j jobs] [-o out] table.tsv ... [id ...]" >&2
  exit 2
fi
[[ "$out" == /* ]] || out=$root/$out
vjobs=${VERILATOR_JOBS:-2}
((jobs > 1)) && vjobs=1

# One mutant: copy, apply, run; the verdict line goes to <out>/<id>/verdict.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id result
  rm -rf "$dir"
  mkdir -p "$dir"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir"
  # Literal replacement on the one line; the line must hold the old text exactly once.
  if ! awk -v n="$line" -v o="$old" -v r="$new" 'FNR == n { i = index($0, o);
      if (i == 0 || index(substr($0, i + 1), o) > 0) exit 3;
      $0 = substr($0, 1, i - 1) r substr($0, i + length(o)) } { print }' \
      "$dir/$file" > "$dir/$file.mut"; then
    echo "ERROR     $id: '$old' not found once on $file:$line" > "$dir/verdict"
    return
  fi
  mv "$dir/$file.mut" "$dir/$file"
  if [[ "$test" == waived ]]; then
    echo "WAIVED    $id: $file:$line (reason in the table)" > "$dir/verdict"
    return
  fi
  if [[ "$test" == eqv:* ]]; then
    if dv/mutants/equiv.sh "$table" "$id" "${test#eqv:}" "$out" > "$dir/mutant.log" 2>&1; then
      echo "EQUIV     $id: $(tail -1 "$dir/mutant.log")"
    else
      echo "ERROR     $id: equivalence not proved, see $dir/mutant.log"
    fi > "$dir/verdict"
    return
  fi
  # The copy's make must not join the caller's job server (the copy runs on its own).
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$dir" --no-print-directory test-one \
    T="$test" VERILATOR_JOBS="$vjobs" TEST_OUT=build/test > "$dir/mutant.log" 2>&1
  result=$(cat "$dir/build/test/$test/result" 2>/dev/null || echo "FAIL: no result")
  if [[ "$result" == "FAIL: build"* || "$result" == "FAIL: timeout"* || \
        "$result" == "FAIL: no result" ]]; then
    echo "ERROR     $id ($test): $result"
  elif [[ "$result" == PASS ]]; then
    echo "SURVIVED  $id ($test): $file:$line"
  else
    echo "KILLED    $id ($test): $result"
  fi > "$dir/verdict"
}

# The rows are read first (a table edited during a run does not change it), then run.
order=()
rows=()
for table in "${tables[@]}"; do
  while IFS=$'\t' read -r id file line old new test; do
    [[ -z "$id" || "$id" == \#* ]] && continue
    if ((${#ids[@]})) && [[ " ${ids[*]} " != *" $id "* ]]; then continue; fi
    order+=("$id")
    rows+=("$table"$'\t'"$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test")
  done < "$table"
done
for row in "${rows[@]}"; do
  IFS=$'\t' read -r table id file line old new test <<< "$row"
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
done
wait

killed=0
equiv=0
waived=0
bad=0
for id in "${order[@]}"; do
  v=$(cat "$out/$id/verdict" 2>/dev/null || echo "ERROR     $id: no verdict")
  echo "$v"
  case "$v" in
    KILLED*) killed=$((killed + 1)) ;;
    EQUIV*) equiv=$((equiv + 1)) ;;
    WAIVED*) waived=$((waived + 1)) ;;
    *) bad=$((bad + 1)) ;;
  esac
done
echo "$killed killed, $equiv equivalent (proved), $waived waived, $bad survived or not run"
[ "$bad" = 0 ] && [ "$waived" -le 2 ]
