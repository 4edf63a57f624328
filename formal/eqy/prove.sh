#!/bin/sh
# Prove one surviving mutant equivalent to the original design with eqy.
# The mutant's row of the mutant table is applied to the gate copy.
set -u

name=$1
build=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=${name%%_*}
work=$build/$name

row=$(awk -F '\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
if [ -z "$row" ] || [ ! -r "$here/$name.eqy" ]; then
  printf '%-26s %-7s no mutant row or eqy file\n' "$name" ERROR
  exit 1
fi
file=$(printf '%s\n' "$row" | cut -f 3)
line=$(printf '%s\n' "$row" | cut -f 4)
old=$(printf '%s\n' "$row" | cut -f 6)
new=$(printf '%s\n' "$row" | cut -f 7)

# GOLD AND GATE COPIES
rm -rf "$work"
mkdir -p "$work"
cp -r "$root/rtl" "$work/gold"
cp -r "$root/rtl" "$work/gate"
cp "$here/$name.eqy" "$here"/*.sv "$root/formal/pys_lpm_ram_sp_model.sv" "$work/"
if ! python3 "$root/dv/mutants/apply.py" "$work/gate/$file" "$line" "$old" "$new" 2> "$work/apply.log"; then
  printf '%-26s %-7s line of %s is gone\n' "$name" ERROR "$id"
  exit 1
fi

# PROOF
start=$(date +%s)
(cd "$work" && eqy -f -j "${EQY_JOBS:-2}" "$name.eqy" > eqy.log 2>&1)
seconds=$(( $(date +%s) - start ))
status=ERROR
for result in PASS FAIL UNKNOWN TIMEOUT; do
  if [ -e "$work/$name/$result" ]; then status=$result; fi
done
printf '%-26s %-7s %5ss\n' "$name" "$status" "$seconds"
[ "$status" = PASS ]
