#!/bin/sh
# Apply each mutant of the table to a copy of the tree and run its test.
# A mutant is killed when the test fails. A build error or a wall-clock
# time-out is reported as such and never counts as a kill.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-$root/build/mutants}
units=${MUTANT_UNITS:-cmd copy alloc lookup engine}
timeout_seconds=${MUTANT_TIMEOUT:-900}
only=${MUTANT_IDS:-}

if [ ! -r "$table" ]; then
  echo "FAIL mutant table missing"
  exit 1
fi

mkdir -p "$build"
results=$build/results.txt
: > "$results"
tail -n +2 "$table" | while IFS="$(printf '\t')" read -r id unit file line kind old new test waiver; do
  case " $units " in *" $unit "*) ;; *) continue ;; esac
  if [ -n "$only" ]; then
    case " $only " in *" $id "*) ;; *) continue ;; esac
  fi

  work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$work/"
  log=$work/test.log

  # Apply to the copy, checking the line still holds the old text
  if ! python3 - "$work/rtl/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id $unit $file:$line LINE-GONE" | tee -a "$results"
    continue
  fi

  timeout "$timeout_seconds" make -C "$work/dv/unit/$test" BUILD="$work/build" run > "$log" 2>&1
  status=$?
  if grep -q "^%Error" "$log"; then
    verdict="BUILD-ERROR"
  elif [ "$status" -eq 124 ]; then
    verdict="TIMEOUT"
  elif [ "$status" -ne 0 ]; then
    verdict="KILLED"
  else
    verdict="SURVIVED"
  fi
  if [ "$verdict" = "SURVIVED" ] && [ -n "$waiver" ]; then
    verdict="WAIVED"
  fi
  echo "$id $unit $file:$line $verdict" | tee -a "$results"
done

if [ ! -s "$results" ]; then
  echo "FAIL no mutant was run"
  exit 1
fi
if grep -qv " KILLED$\| WAIVED$" "$results"; then
  echo "FAIL some mutants were not killed"
  exit 1
fi
echo "PASS every mutant killed or waived"
