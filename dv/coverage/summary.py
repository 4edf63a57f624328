#!/usr/bin/env python3
import os
import sys


def read_filelist(path):
    folder = os.path.dirname(os.path.abspath(path))
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("+", "-", "#", "//")):
                names.append(os.path.basename(line))
    return folder, names


def read_info(path):
    files = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            key, _, value = line.partition(":")
            if key == "SF":
                current = files.setdefault(os.path.basename(value), {"lines": {}, "branches": {}})
            elif key == "DA" and current is not None:
                line_number, count = value.split(",")[:2]
                lines = current["lines"]
                lines[int(line_number)] = max(lines.get(int(line_number), 0), int(count))
            elif key == "BRDA" and current is not None:
                line_number, block, branch, taken = value.split(",")
                hits = 0 if taken == "-" else int(taken)
                branch_id = (int(line_number), block, branch)
                current["branches"][branch_id] = max(current["branches"].get(branch_id, 0), hits)
            elif key == "end_of_record":
                current = None
            elif key in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH", ""):
                continue
            else:
                sys.exit(f"FAIL {path} line {number} not understood: {line}")
    return files


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: summary.py FILELIST MERGED_INFO UNCOVERED_OUT")
    filelist, info, uncovered_out = sys.argv[1:]
    if not os.path.isfile(info) or os.path.getsize(info) == 0:
        sys.exit(f"FAIL no coverage data in {info}")
    _, names = read_filelist(filelist)
    files = read_info(info)

    failed = False
    totals = [0, 0, 0, 0]
    print(f"{'file':34} {'lines hit':>10} {'lines':>6} {'%':>6} {'branches hit':>13} {'branches':>9} {'%':>6}")
    with open(uncovered_out, "w") as uncovered:
        for name in names:
            data = files.get(name)
            if data is None or not data["lines"]:
                # Packages hold declarations and helpers whose lines count in their callers
                note = "no coverage points"
                if not name.endswith("_pkg.sv"):
                    note += ", FAIL"
                    failed = True
                print(f"{name:34} {note}")
                continue
            lines = data["lines"]
            branches = data["branches"]
            line_hit = sum(1 for count in lines.values() if count > 0)
            branch_hit = sum(1 for count in branches.values() if count > 0)
            for index, value in enumerate((line_hit, len(lines), branch_hit, len(branches))):
                totals[index] += value
            print(f"{name:34} {line_hit:10} {len(lines):6} {percent(line_hit, len(lines))} "
                  f"{branch_hit:13} {len(branches):9} {percent(branch_hit, len(branches))}")
            missed = [number for number, count in lines.items() if count == 0]
            if missed:
                uncovered.write(f"{name} lines {ranges(missed)}\n")
            arms = sorted(f"{line}:{branch}" for (line, _, branch), count in branches.items() if count == 0)
            if arms:
                uncovered.write(f"{name} branches {' '.join(arms)}\n")
    print(f"{'total':34} {totals[0]:10} {totals[1]:6} {percent(totals[0], totals[1])} "
          f"{totals[2]:13} {totals[3]:9} {percent(totals[2], totals[3])}")
    if failed:
        sys.exit("FAIL an RTL module has no coverage data")


if __name__ == "__main__":
    main()
