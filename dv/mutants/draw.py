#!/usr/bin/env python3
import argparse
import hashlib
import pathlib
import re
import subprocess
import sys
import tempfile

# Fixed operator list: (pattern, replacement), applied to the first match
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?!=)", ">="),
    (r"\+ 1", "- 1"),
    (r"- 1", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1;", "'0;"),
    (r"'0;", "'1;"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|done|grant|full|empty|enable|\bif\b|case|count|level|pending|commit|fence|last"
)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|typedef|function|endfunction|task)")

UNITS = {
    "lookup": ["pys_lpm_walk_pkg.sv", "pys_lpm_intake.sv", "pys_lpm_walk_stage.sv", "pys_lpm_result_stage.sv", "pys_lpm_lookup_pipe.sv"],
    "copy": ["pys_lpm_node_bank.sv", "pys_lpm_root_table.sv", "pys_lpm_result_mem.sv", "pys_lpm_upd_arb.sv", "pys_lpm_copy.sv"],
    "alloc": ["pys_lpm_alloc*.sv", "pys_lpm_reclaim.sv"],
    "cmd": ["pys_lpm_fifo.sv", "pys_lpm_cmd_in.sv", "pys_lpm_cpl_out.sv"],
    "engine": ["pys_lpm_upd_*.sv"],
    "regs": ["pys_lpm_regs.sv", "pys_lpm_regs_counter.sv"],
}


def candidates(rtl):
    rows = []
    for unit, patterns in UNITS.items():
        for pattern in patterns:
            for path in sorted(rtl.glob(pattern)):
                if unit == "engine" and path.name in ("pys_lpm_upd_arb.sv", "pys_lpm_upd_pkg.sv"):
                    continue
                assert_depth = 0
                checks_depth = 0
                source = path.read_text().splitlines()
                for number, text in enumerate(source, 1):
                    # Assertion helpers and the testbench backdoor are not design logic
                    stripped = text.strip()
                    if stripped.startswith(("`ifndef SYNTHESIS", "`ifdef PYS_LPM_BACKDOOR")) or (
                        checks_depth and stripped.startswith("`if")
                    ):
                        checks_depth += 1
                        continue
                    if checks_depth:
                        if stripped.startswith("`endif"):
                            checks_depth -= 1
                        continue
                    # An assertion ends where its parentheses close
                    if assert_depth or "PYS_ASSERT" in text or "PYS_COVER" in text or "PYS_ASSUME" in text:
                        assert_depth += text.count("(") - text.count(")")
                        assert_depth = max(assert_depth, 0)
                        continue
                    if SKIP.match(text):
                        continue
                    # Elaboration checks guard an $error and are not logic
                    following = next((line.strip() for line in source[number:] if line.strip()), "")
                    if following.startswith(("$error", "$fatal")):
                        continue
                    code = text.split("//")[0]
                    if not any(re.search(op, code) for op, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, path.name, number, kind, code.rstrip()))
    return rows


# shuf reads its randomness from a stream made from the named seed, so the
# draw can be repeated exactly
def shuffled(items, seed):
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w+") as lines:
        source.write(stream)
        source.flush()
        lines.write("\n".join(str(i) for i in range(len(items))) + "\n")
        lines.flush()
        out = subprocess.run(
            ["shuf", f"--random-source={source.name}", lines.name],
            check=True, capture_output=True, text=True,
        ).stdout
    return [items[int(i)] for i in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", help="draw only from these units, comma separated")
    parser.add_argument("--kind", choices=("control", "data"), help="draw only lines of this kind")
    parser.add_argument("--share", help="draw only this unit's share of --count among every unit")
    args = parser.parse_args()
    if args.share and args.units:
        parser.error("--share and --units exclude each other")

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else ["id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in existing[1:]}
    next_id = 1 + max((int(r.split("\t")[0][1:]) for r in existing[1:]), default=0)

    pool = [r for r in candidates(pathlib.Path(args.rtl)) if (r[1], str(r[2])) not in taken]
    if args.units:
        pool = [r for r in pool if r[0] in args.units.split(",")]
    if args.kind:
        pool = [r for r in pool if r[3] == args.kind]

    # Every unit gets a share in proportion to its candidate lines, at least two,
    # split evenly between control and data lines
    sizes = {unit: sum(1 for r in pool if r[0] == unit) for unit in UNITS}
    floor = 2 if args.count >= 2 * len([s for s in sizes.values() if s]) else 0
    shares = {unit: max(floor, round(args.count * size / len(pool))) for unit, size in sizes.items() if size}
    while sum(shares.values()) > args.count:
        shares[max(shares, key=shares.get)] -= 1
    while sum(shares.values()) < args.count:
        shares[max(sizes, key=lambda unit: sizes[unit] / shares[unit])] += 1
    if args.share:
        shares = {args.share: shares[args.share]}
    picked = []
    extra_to_control = True
    for unit, share in shares.items():
        control = share // 2 + (share % 2 if extra_to_control else 0)
        extra_to_control ^= bool(share % 2)
        for kind in ("control", "data"):
            want = control if kind == "control" else share - control
            if args.kind:
                want = share if kind == args.kind else 0
            lines = [r for r in pool if r[0] == unit and r[3] == kind]
            picked += shuffled(lines, f"{args.seed}:{unit}:{kind}")[:want]

    rows = list(existing)
    for index, (unit, name, number, kind, code) in enumerate(picked):
        choices = [(op, new) for op, new in OPERATORS if re.search(op, code)]
        op, new = choices[int(hashlib.sha256(f"{args.seed}:{name}:{number}".encode()).hexdigest(), 16) % len(choices)]
        mutated = re.sub(op, new, code, count=1)
        test = unit
        rows.append("\t".join([f"M{next_id + index:02d}", unit, name, str(number), kind, code.strip(), mutated.strip(), test]))
    table.write_text("\n".join(rows) + "\n")
    print(f"{len(picked)} rows added to {table}")


if __name__ == "__main__":
    sys.exit(main())
