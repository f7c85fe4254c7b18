"""Mutation operators for the RTL mutants: list candidate lines, or apply one row."""
import re
import sys

# fixed operator list, tried in this order on a line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'1\b", "'0"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|ptr|count|full|empty|gnt|grant|issue|commit|busy|stall|hold|"
    r"req|done|clear|horizon|last|first|active|phase|free|alloc|squash|pend|wait|enable|_en\b",
    re.IGNORECASE)

SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic|module|"
                  r"assert|assume|cover|end|begin|\$)")


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def candidates(unit, path):
    depth = 0
    in_checks = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            stripped = text.strip()

            # assertions and simulation-only code are not mutated
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            elif in_checks and stripped.startswith("`endif"):
                in_checks = False
            if "`NVP_ASSERT" in text or "`NVP_COVER" in text or depth > 0:
                depth += text.count("(") - text.count(")")
                continue
            if in_checks or not stripped or SKIP.match(text) or "|->" in text or "|=>" in text:
                continue
            new = mutate(stripped)
            if new is None or new == stripped:
                continue
            kind = "control" if CONTROL.search(stripped) else "data"
            print(f"{unit}\t{kind}\t{path}:{number}\t{stripped}\t{new}")


def apply(path, number, old, new):
    """Replace the line whose text is old, nearest to the recorded line number."""
    with open(path) as handle:
        lines = handle.readlines()
    # spacing may change when a file is reformatted
    def squeeze(text):
        return "".join(text.split())

    matches = [i for i, line in enumerate(lines) if squeeze(line) == squeeze(old)]
    if not matches:
        sys.exit(f"line gone: {path}: {old}")
    index = min(matches, key=lambda i: abs(i + 1 - number))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)


if __name__ == "__main__":
    if sys.argv[1] == "candidates":
        candidates(sys.argv[2], sys.argv[3])
    elif sys.argv[1] == "apply":
        apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5])
    else:
        sys.exit("usage: mutate.py candidates UNIT FILE | apply FILE LINE OLD NEW")
