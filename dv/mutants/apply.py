import sys

# The recorded line wins. A line that moved is found by its exact text when
# that text occurs once in the file, otherwise the line is gone.
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if not (number <= len(lines) and lines[number - 1].strip() == old):
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0]
    print(f"moved to line {number}", file=sys.stderr)
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
