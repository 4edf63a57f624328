#!/bin/sh
sim=$1
list=$2
known=$3
cases=$4
logs=$5
jobs=${TEST_JOBS:-2}
timeout_seconds=${TEST_TIMEOUT:-1200}

if [ "$sim" = "--one" ]; then
  one=1
  sim=$2 cases=$3 logs=$4 timeout_seconds=$5
  shift 5
fi

if [ -n "${one:-}" ]; then
  :
elif [ ! -x "$sim" ] || [ ! -r "$list" ] || [ ! -r "$known" ]; then
  echo "FAIL simulator, test list or known failure list missing"
  exit 1
fi

# Seed names hash to 1 to 2**31-1 because Verilator takes a nonzero int seed
seed_number() {
  hash=$(printf %s "$1" | cksum | cut -d ' ' -f 1)
  echo $((hash % 2147483647 + 1))
}

# RUN
run_one() {
  name=$1
  seed_name=${2:-}
  shift 2
  log=$logs/$name.log
  begin=$(date +%s)
  if [ -z "$seed_name" ]; then
    echo "no seed name given in the test list" > "$log"
  else
    seed=$(seed_number "$seed_name")
    echo "seed $seed_name $seed" > "$log"
    timeout "$timeout_seconds" "$sim" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +cases="$cases" "$@" >> "$log" 2>&1 < /dev/null
    echo "exit status $?" >> "$log"
  fi
  echo "seconds $(( $(date +%s) - begin ))" >> "$log"

  # CPU seconds of the run, from the shell's own times of its children
  times > "$log.cpu"
  awk 'NR == 2 { split($1 " " $2, t, /[ms ]+/); printf "cpu %d\n", t[1] * 60 + t[2] + t[3] * 60 + t[4] }' \
    "$log.cpu" >> "$log"
  rm -f "$log.cpu"
}

# One test, started by the makefile below
if [ -n "${one:-}" ]; then
  [ $# -ge 2 ] || set -- "$1" ""
  run_one "$@"
  exit 0
fi

# Every test is a target of a generated makefile. Under a parent make the runs
# take job slots from it, otherwise TEST_JOBS run at a time. Words after the
# seed name in the list are plusargs of the test.
rm -f "$logs"/*.log
script=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")
runs=$logs/tests.mk
grep -v '^[[:space:]]*\(#\|$\)' "$list" | while read -r name seed_name plusargs; do
  printf '.PHONY: %s\nall: %s\n%s:\n\t@sh %s --one %s %s %s %s %s %s %s\n' "$name" "$name" "$name" \
    "$script" "$sim" "$cases" "$logs" "$timeout_seconds" "$name" "$seed_name" "$plusargs"
done > "$runs"
case " ${MAKEFLAGS:-} " in
  *jobserver*) make -k -s -f "$runs" all ;;
  *) make -k -s -j "$jobs" -f "$runs" all ;;
esac

# SUMMARY
unexpected=0
total=0
while read -r name seed_name rest; do
  case "$name" in ''|'#'*) continue ;; esac
  total=$((total + 1))
  log=$logs/$name.log
  if [ -r "$log" ] && grep -q "^RESULT $name PASS" "$log" && grep -q "^exit status 0$" "$log"; then
    passed=1
  else
    passed=0
  fi
  if grep -q "^$name\( \|$\)" "$known"; then listed=1; else listed=0; fi

  case "$passed$listed" in
    10) verdict="PASS" ;;
    11) verdict="PASS    listed as a known failure, can leave the list" ;;
    01) verdict="KNOWN   known failure" ;;
    *) verdict="FAIL"; unexpected=$((unexpected + 1)) ;;
  esac
  seconds=$(sed -n 's/^seconds //p' "$log" 2>/dev/null)
  cpu=$(sed -n 's/^cpu //p' "$log" 2>/dev/null)
  detail=$(grep -m1 "^ERROR\|^ABORT" "$log" 2>/dev/null | cut -c1-100)
  printf '%-26s %-28s %4ss %4ss cpu  %s  %s\n' "$name" "$seed_name" "${seconds:-?}" "${cpu:-?}" "$verdict" "$detail"
done < "$list"

echo "$total tests, $unexpected unexpected failures"
[ "$unexpected" -eq 0 ]
