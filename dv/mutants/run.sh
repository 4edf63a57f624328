#!/bin/sh
# Apply each mutant of the table to a copy of the tree and run its test.
# A mutant is killed when the test fails. A build error or a wall-clock
# time-out is reported as such and never counts as a kill. A survivor with
# an eqy file in formal/eqy is equivalent only when that proof passes.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD:-$root/build/mutants}
units=${MUTANT_UNITS:-cmd copy alloc lookup engine regs}
jobs=${MUTANT_JOBS:-$(nproc)}
# Allocator mutant builds with one job each passed 20 minutes on a fully loaded
# machine, so the limit is 40 minutes per step
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-2400}
tab=$(printf '\t')

# Mutant builds share a compiler cache, so that split files the mutant leaves
# unchanged are compiled once. Paths below the mutant folder are hashed
# relative to the build folder of each copy.
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
export CCACHE_BASEDIR=$build
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
mutant_flags=${MUTANT_MAKE_FLAGS:-OPT_FAST=-O1 OPT_GLOBAL=-O1 OBJCACHE=ccache}

if [ ! -r "$table" ]; then
  echo "FAIL mutant table missing"
  exit 1
fi
mkdir -p "$build"
results=$build/results.txt

# One mutant: copy, apply, run its unit test, print the verdict
if [ "${1:-}" = "--one" ]; then
  row=$(awk -F "$tab" -v id="$2" '$1 == id' "$table")
  IFS=$tab read -r id unit file line kind old new test waiver <<ROW
$row
ROW
  # The test column names the unit testbench, then any make settings of its run
  set -- $test
  bench=$1
  shift
  work=$build/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$work/"
  if ! python3 "$root/dv/mutants/apply.py" "$work/rtl/$file" "$line" "$old" "$new"; then
    echo "$id $unit $file:$line LINE-GONE" > "$build/$id.verdict"
    exit 0
  fi

  # Build apart from the run, so a missing file or a compile error is never a kill
  timeout "$MUTANT_TIMEOUT" make -C "$work/dv/unit/$bench" BUILD="$work/build" JOBS=1 $mutant_flags "$@" build \
    > "$work/build.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ]; then
    timeout "$MUTANT_TIMEOUT" make -C "$work/dv/unit/$bench" BUILD="$work/build" JOBS=1 $mutant_flags "$@" run \
      > "$work/test.log" 2>&1
    status=$?
  fi
  if [ "$status" -eq 124 ]; then
    verdict="TIMEOUT"
  elif [ ! -s "$work/test.log" ] || grep -q "^%Error: Exiting due to\|: error: \|No rule to make target" "$work/test.log"; then
    verdict="BUILD-ERROR"
  elif [ "$status" -ne 0 ]; then
    verdict="KILLED"
  elif [ -n "$waiver" ]; then
    verdict="WAIVED"
  else
    verdict="SURVIVED"
  fi

  # EQUIVALENCE PROOF
  # A listed survivor is waived, and its unfinished proof is left to make -C formal equiv
  proof=$(find "$root/formal/eqy" -name "${id}_*.eqy" 2>/dev/null | head -n 1)
  if grep -q "^$id " "$root/dv/mutants/known_survivors.txt" 2>/dev/null; then proof=""; fi
  if [ "$verdict" = SURVIVED ] && [ -n "$proof" ]; then
    if EQY_JOBS=1 sh "$root/formal/eqy/prove.sh" "$(basename "$proof" .eqy)" "$build/eqy" > "$work/proof.log" 2>&1; then
      verdict="EQUIVALENT"
    else
      verdict="UNPROVED"
    fi
  fi
  echo "$id $unit $file:$line $verdict" > "$build/$id.verdict"
  exit 0
fi

# Every mutant is a target of a generated makefile. Under a parent make the
# mutants take job slots from it, otherwise MUTANT_JOBS run at a time. BUILD
# is set again in each recipe because make passes on the parent's BUILD.
# Mutants do not wait for the first one of their unit, because a one-line
# change alters the model header that every split file includes, and so few
# files hit the cache that the wait only delays the long equivalence proofs.
script=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")
runs=$build/mutants.mk
ids=$(tail -n +2 "$table" | while IFS=$tab read -r id unit rest; do
  case " $units " in *" $unit "*) echo "$id" ;; esac
done)
for id in $ids; do
  rm -f "$build/$id.verdict"
  printf '.PHONY: %s\nall: %s\n%s:\n\t+@BUILD=%s sh %s --one %s\n' "$id" "$id" "$id" "$build" "$script" "$id"
done > "$runs"
case " ${MAKEFLAGS:-} " in
  *jobserver*) make -k -s -f "$runs" all ;;
  *) make -k -s -j "$jobs" -f "$runs" all ;;
esac
: > "$results"
for id in $ids; do
  cat "$build/$id.verdict" 2>/dev/null || echo "$id none none NO-VERDICT"
done | tee "$results"

if [ ! -s "$results" ]; then
  echo "FAIL no mutant was run"
  exit 1
fi
# A survivor listed as a known issue is reported but does not fail the run,
# and it counts as waived like a row with a waiver
known=$root/dv/mutants/known_survivors.txt
unexpected=0
waived=0
while read -r id unit place verdict; do
  listed=no
  if [ -r "$known" ] && grep -q "^$id " "$known"; then listed=yes; fi
  case "$verdict:$listed" in
    KILLED:no|EQUIVALENT:no) ;;
    WAIVED:no) waived=$((waived + 1)) ;;
    KILLED:yes|EQUIVALENT:yes) echo "NOTE $id is $(echo "$verdict" | tr 'A-Z' 'a-z') now and can leave the known survivors" ;;
    SURVIVED:yes)
      echo "KNOWN $id survives: $(grep "^$id " "$known" | cut -d' ' -f2-)"
      waived=$((waived + 1))
      ;;
    *) echo "UNEXPECTED $id $verdict"; unexpected=1 ;;
  esac
done < "$results"
if [ "$unexpected" -ne 0 ]; then
  echo "FAIL some mutants were neither killed nor proved equivalent"
  exit 1
fi
if [ "$waived" -gt 2 ]; then
  echo "FAIL $waived survivors are waived or listed, at most two may be"
  exit 1
fi
echo "PASS every mutant killed, proved equivalent, waived or listed as a known survivor"
