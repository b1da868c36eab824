#!/usr/bin/env bash
# Runs the deliberate test bugs (mutants) of a table such as dv/mutants/cells.tsv: each one-line
# fault is applied to its own copy of the repository under build/mutants/<id>/ (never to the
# product) and the test named in the table is run there with make test-one. A mutant is killed
# when that test fails in simulation (a failed build, a missing line or a wall-clock time-out is
# no kill). Prints one line per mutant and "N killed, M survived"; fails if any survived or could
# not be applied. Usage: dv/mutants/run.sh dv/mutants/cells.tsv [id ...]
set -uo pipefail
cd "$(dirname "$0")/../.."
table=$1
shift
root=$PWD
killed=0
bad=0
while IFS=$'\t' read -r id file line old new test; do
  [[ -z "$id" || "$id" == \#* ]] && continue
  if (($#)) && [[ " $* " != *" $id "* ]]; then continue; fi
  dir=$root/build/mutants/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir"
  # Literal replacement on the one line; the line must hold the old text exactly once.
  if ! awk -v n="$line" -v o="$old" -v r="$new" 'FNR == n { i = index($0, o);
      if (i == 0 || index(substr($0, i + 1), o) > 0) exit 3;
      $0 = substr($0, 1, i - 1) r substr($0, i + length(o)) } { print }' \
      "$dir/$file" > "$dir/$file.mut"; then
    echo "ERROR     $id: '$old' not found once on $file:$line"
    bad=$((bad + 1))
    continue
  fi
  mv "$dir/$file.mut" "$dir/$file"
  make -C "$dir" --no-print-directory test-one T="$test" > "$dir/mutant.log" 2>&1
  result=$(cat "$dir/build/test/$test/result" 2>/dev/null || echo "FAIL: no result")
  if [[ "$result" == "FAIL: build"* || "$result" == "FAIL: timeout"* || \
        "$result" == "FAIL: no result" ]]; then
    echo "ERROR     $id ($test): $result"
    bad=$((bad + 1))
  elif [[ "$result" == PASS ]]; then
    echo "SURVIVED  $id ($test): $file:$line"
    bad=$((bad + 1))
  else
    echo "KILLED    $id ($test): $result"
    killed=$((killed + 1))
  fi
done < "$table"
echo "$killed killed, $bad survived or not run"
[ "$bad" = 0 ]
