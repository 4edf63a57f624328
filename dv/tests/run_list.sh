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
  set -- "$6" "${7:-}"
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
  seed_name=$2
  log=$logs/$name.log
  begin=$(date +%s)
  if [ -z "$seed_name" ]; then
    echo "no seed name given in the test list" > "$log"
  else
    seed=$(seed_number "$seed_name")
    echo "seed $seed_name $seed" > "$log"
    timeout "$timeout_seconds" "$sim" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +cases="$cases" >> "$log" 2>&1 < /dev/null
    echo "exit status $?" >> "$log"
  fi
  echo "seconds $(( $(date +%s) - begin ))" >> "$log"
}

# One test, started by xargs below
if [ -n "${one:-}" ]; then
  run_one "$1" "$2"
  exit 0
fi

# Tests run TEST_JOBS at a time through xargs, because the job table of
# /bin/sh does not drop finished jobs and cannot bound the parallel runs.
rm -f "$logs"/*.log
grep -v '^[[:space:]]*\(#\|$\)' "$list" | while read -r name seed_name rest; do
  printf '%s\0%s\0' "$name" "$seed_name"
done | xargs -0 -n 2 -P "$jobs" sh "$0" --one "$sim" "$cases" "$logs" "$timeout_seconds"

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
  detail=$(grep -m1 "^ERROR\|^ABORT" "$log" 2>/dev/null | cut -c1-100)
  printf '%-26s %-28s %4ss  %s  %s\n' "$name" "$seed_name" "${seconds:-?}" "$verdict" "$detail"
done < "$list"

echo "$total tests, $unexpected unexpected failures"
[ "$unexpected" -eq 0 ]
