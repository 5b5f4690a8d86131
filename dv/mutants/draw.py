#!/usr/bin/env python3
"""Mutant draw for one unit."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SHARES = ROOT / "dv" / "mutants" / "shares.txt"
TESTS = ROOT / "dv" / "tests.txt"
FIELDS = ["id", "file", "line", "old", "new", "kind", "test", "status"]

# Name parts that mark a control signal
CONTROL_WORDS = {
    "state", "valid", "ready", "vld", "rdy", "count", "counter", "cnt", "ptr", "level",
    "busy", "full", "empty", "req", "ack", "grant", "gnt", "start", "done", "go", "epoch",
    "credit", "pending", "hit", "err", "error", "en", "enable", "flag", "last", "first",
    "sol", "eol", "eof", "toggle", "stall", "sel", "select", "idx", "index", "addr", "line",
    "beat", "burst", "commit", "irq", "fire", "push", "pop", "kill", "abort", "drop",
    "retire", "issue", "urgent", "inflight", "outstanding", "active", "x", "y", "col", "row",
    "frame", "field", "wait", "owner", "id", "len", "xrst", "rst", "run", "stop", "hold",
    "gray",
}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|input|output|inout|parameter|"
    r"localparam|typedef|import|export|module|endmodule|function|endfunction|task|endtask|"
    r"package|endpackage|genvar|generate|endgenerate|enum|struct|union|always_ff|"
    r"always_comb|always_latch|always|initial|final|begin|end|endcase|case|casez|unique|"
    r"unique0|priority|for|foreach|while|repeat|forever|default\s*:\s*$|else\s*$|"
    r"else\s+begin|`)\b"
)
TYPED_DECLARATION = re.compile(r"^(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w+")
INSTANCE = re.compile(r"^(\.\w+\s*\(|\)\s*u_\w+|\w+\s+(#\s*\(|u_\w+\s*\())")
SYSTEM_TASK = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop|monitor)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
GENERATE_IF = re.compile(r"^(end\s+)?(else\s+)?if\s*\(.*\bbegin\s*:\s*\w+$")
ASSIGNMENT = re.compile(
    r"^(assign\s+)?(?P<lhs>(\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*))"
    r"\s*(<=|=)(?![=>])"
)
CASE_ITEM = re.compile(r"^(?P<label>[\w'.,\s{}:]+?|default)\s*:(?!:)\s*(?P<stmt>\S.*)$")


def replace_line(lines, row, text):
    """Put text, indented like the row's old line, in place of that line.

    Follows the line when edits above it have moved it and its text stands once.
    Returns the index replaced, or None when the old line is gone.
    """
    index = int(row["line"]) - 1
    if not 0 <= index < len(lines) or lines[index].strip() != row["old"]:
        moved = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(moved) != 1:
            return None
        index = moved[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text + "\n"
    return index


def read_table(path=TABLE):
    """Return the rows of a mutant table as dictionaries."""
    lines = path.read_text().splitlines()
    if not lines or lines[0].split("\t") != FIELDS:
        sys.exit(f"{path.name}: the header must be: {' '.join(FIELDS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        cells = line.split("\t")
        if len(cells) != len(FIELDS):
            sys.exit(f"{path.name}:{number}: expected {len(FIELDS)} columns")
        rows.append(dict(zip(FIELDS, cells)))
    return rows


def write_table(rows, path=TABLE):
    """Write a mutant table, header first, keeping its comment lines below the header."""
    comments = [line for line in path.read_text().splitlines() if line.startswith("#")] if path.is_file() else []
    lines = ["\t".join(FIELDS)] + comments + ["\t".join(row[field] for field in FIELDS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def read_shares():
    """Return {unit: (file pattern, mutants, control mutants)}."""
    shares = {}
    for number, line in enumerate(SHARES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split()
        if len(parts) != 4:
            sys.exit(f"shares.txt:{number}: expected a unit, a file pattern and two counts")
        shares[parts[0]] = (parts[1], int(parts[2]), int(parts[3]))
    return shares


def read_tests():
    """Return {test name: command} from the test list."""
    tests = {}
    for line in TESTS.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, command = line.partition(" ")
            tests[name] = command.strip()
    return tests


def unit_of(path, shares):
    """Return the unit whose file pattern matches a repository path."""
    for unit, (pattern, _, _) in shares.items():
        if Path(path).match(pattern):
            return unit
    return None


# Mutation operators, tried in this order on the logic part of a line
# Each is a pattern and its replacement. Part selects are masked first, so an
# operator never changes an index or a width.
OPERATORS = [
    ("== and != swapped", r"(?<![=!<>])(==|!=)(?!=)", lambda m: {"==": "!=", "!=": "=="}[m[0]]),
    ("< and <= swapped", r"(?<![<>=!|\-])(<=|>=|<|>)(?![<>=])",
     lambda m: {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[m[0]]),
    ("&& and || swapped", r"&&|\|\|", lambda m: "||" if m[0] == "&&" else "&&"),
    ("+ 1 and - 1 swapped", r"(?<=[\w)\]\s])[+-](?=\s*(1'[bdh]1|1)(?![\w'.]))",
     lambda m: "-" if m[0] == "+" else "+"),
    ("if condition inverted", r"\bif\s*\(", None),
    ("1'b1 and 1'b0 swapped", r"1'b[01]", lambda m: "1'b0" if m[0] == "1'b1" else "1'b1"),
    ("! or ~ dropped", r"!(?!=)|~(?=[\w({\s])", lambda m: ""),
    ("& and | swapped", r"(?<![&|])[&|](?![&|=\-])", lambda m: "|" if m[0] == "&" else "&"),
    ("+ and - swapped", r"(?<=[\w)\]\s])[+-](?![+\-:=>])", lambda m: "-" if m[0] == "+" else "+"),
    ("^ made |", r"(?<![~^])\^(?![~^])", lambda m: "|"),
    ("'0 and '1 swapped", r"'[01](?!\w)", lambda m: "'1" if m[0] == "'0" else "'0"),
]


def mask_selects(text):
    """Blank the inside of every [...] so that no operator matches there."""
    masked, depth = [], 0
    for char in text:
        if char == "]":
            depth = max(depth - 1, 0)
        masked.append("_" if depth else char)
        if char == "[":
            depth += 1
    return "".join(masked)


def invert_if(text, match):
    """Wrap the condition of the if at match in !( )."""
    depth = 0
    for position in range(match.end() - 1, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return text[: match.end()] + f"!({text[match.end(): position]})" + text[position:]
    return None


def apply_operator(text, pattern, replace):
    """Apply one operator at its first match, or return None."""
    match = re.search(pattern, mask_selects(text))
    if not match:
        return None
    if replace is None:
        return invert_if(text, match)
    return text[: match.start()] + replace(match) + text[match.end():]


def is_control(name):
    """Tell whether a signal name is control by its parts."""
    name = re.sub(r"\[[^\]]*\]", "", name)
    parts = re.split(r"[_.{},\s]+", name.lower())
    return any(part in CONTROL_WORDS for part in parts)


def logic_lines(path):
    """Yield (line number, text, region start, kind) for each logic line of a file."""
    skip_depth = 0
    in_comment = False
    in_assertion = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = raw
        # Remove comments
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code = code.split("/*", 1)[0]
            in_comment = True
        code = code.split("//", 1)[0].strip()
        if not code:
            continue

        # Skip simulation-only regions and assertions
        if re.match(r"`(ifndef|ifdef)\s+SYNTHESIS\b", code) or (skip_depth and re.match(r"`if", code)):
            skip_depth += 1
            continue
        if skip_depth:
            if code.startswith("`endif"):
                skip_depth -= 1
            continue
        if in_assertion or ASSERTION.search(code):
            in_assertion = not code.endswith(";") and "endproperty" not in code
            continue
        if "\t" in raw or GENERATE_IF.match(code):
            continue

        # Classify the line and find the part that may be mutated
        if CONDITION.match(code):
            yield number, raw, raw.index(code), "control"
            continue
        if DECLARATION.match(code) or TYPED_DECLARATION.match(code):
            continue
        if INSTANCE.match(code) or SYSTEM_TASK.search(code):
            continue
        assignment = ASSIGNMENT.match(code)
        if assignment:
            start = raw.index(code) + assignment.end()
            kind = "control" if is_control(assignment.group("lhs")) else "data"
            yield number, raw, start, kind
            continue
        if code.startswith("return "):
            yield number, raw, raw.index(code), "data"
            continue
        item = CASE_ITEM.match(code)
        if item and "?" not in item.group("label"):
            statement = item.group("stmt")
            offset = raw.index(code) + item.start("stmt")
            inner = ASSIGNMENT.match(statement)
            if inner:
                kind = "control" if is_control(inner.group("lhs")) else "data"
                yield number, raw, offset + inner.end(), kind
            elif CONDITION.match(statement):
                yield number, raw, offset, "control"


def mutate(raw, start):
    """Return (new line, operator name) of the first operator that applies."""
    head, region = raw[:start], raw[start:]
    comment = ""
    if "//" in region:
        region, comment = region.split("//", 1)
        comment = "//" + comment
    for name, pattern, replace in OPERATORS:
        changed = apply_operator(region, pattern, replace)
        if changed is not None and changed != region:
            return head + changed + comment, name
    return None, None


def base_texts(pattern, since):
    """Return the stripped lines of the files that matched pattern at revision since."""
    listing = subprocess.run(["git", "ls-tree", "-r", "--name-only", since], cwd=ROOT, capture_output=True,
                             text=True, check=False)
    if listing.returncode != 0:
        sys.exit(f"draw: git ls-tree of {since} failed: {listing.stderr.strip()}")
    texts = set()
    for name in listing.stdout.splitlines():
        if Path(name).match(pattern):
            shown = subprocess.run(["git", "show", f"{since}:{name}"], cwd=ROOT, capture_output=True, text=True,
                                   check=True)
            texts.update(line.strip() for line in shown.stdout.splitlines())
    return texts


def changed_lines(path, since):
    """Return the numbers of the lines of path that were added or changed after revision since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT, capture_output=True,
                          text=True, check=False)
    if diff.returncode != 0:
        sys.exit(f"draw: git diff against {since} failed: {diff.stderr.strip()}")
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def random_source(seed):
    """Write a file of seed-derived bytes for shuf and return its path."""
    folder = ROOT / "build" / "mutants"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"seed-{seed}.bin"
    data = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(8192))
    path.write_bytes(data)
    return path


def shuffle_pick(keys, count, source):
    """Pick count keys with shuf."""
    if count == 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(
        description="Draw a unit's share of mutant lines and append them to mutants.tsv.")
    parser.add_argument("unit", help="unit of shares.txt")
    parser.add_argument("test", help="test of dv/tests.txt that must kill the mutants")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--refill", choices=("control", "data"),
                        help="draw one more line of this kind for a unit whose row left the table")
    parser.add_argument("--changed", metavar="REVISION",
                        help="draw later rows of a unit from the lines added or changed since REVISION")
    parser.add_argument("--count", type=int, help="rows to draw with --changed")
    parser.add_argument("--control", type=int, default=0, help="of them in control logic, with --changed")
    args = parser.parse_args()

    shares = read_shares()
    if args.unit not in shares:
        sys.exit(f"draw: {args.unit} has no share in shares.txt")
    if args.test not in read_tests():
        sys.exit(f"draw: {args.test} is not in dv/tests.txt")
    rows = read_table()
    if args.changed and (args.refill or not args.count or not 0 <= args.control <= args.count):
        sys.exit("draw: --changed takes --count N and --control M with 0 <= M <= N, and no --refill")
    if not args.list and not args.refill and not args.changed and \
            any(unit_of(row["file"], shares) == args.unit for row in rows):
        sys.exit(f"draw: {args.unit} already has rows in mutants.tsv, it is drawn only once")

    pattern, total, control = shares[args.unit]
    files = sorted(path for path in ROOT.glob(pattern) if path.is_file())
    if not files:
        sys.exit(f"draw: no file matches {pattern}")

    # List candidate lines with the mutant each would get
    candidates = {"control": {}, "data": {}}
    # With --changed, a line counts only when the unit had no line of its text
    # at the revision, so code that an edit only moved between files is left out
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    old_texts = base_texts(pattern, args.changed) if args.changed else set()
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        allowed = changed_lines(path, args.changed) if args.changed else None
        for number, raw, start, kind in logic_lines(path):
            if allowed is not None and (number not in allowed or raw.strip() in old_texts or
                                        f"{relative}:{number}" in taken):
                continue
            new, operator = mutate(raw, start)
            if new is not None:
                candidates[kind][f"{relative}:{number}"] = (raw, new, operator)
    print(f"draw: {args.unit}: {len(files)} files, {len(candidates['control'])} control "
          f"and {len(candidates['data'])} data candidate lines")
    if args.list:
        for kind in ("control", "data"):
            for key, (raw, new, operator) in sorted(candidates[kind].items()):
                print(f"{kind:7} {key}: {raw.strip()}\n        {operator}: {new.strip()}")
        return 0

    wanted = {"control": control, "data": total - control}
    if args.changed:
        wanted = {"control": args.control, "data": args.count - args.control}

    # Refill a row that left the table, from lines that no row names yet
    if args.refill:
        have = sum(1 for row in rows if unit_of(row["file"], shares) == args.unit and row["kind"] == args.refill)
        if have >= wanted[args.refill]:
            sys.exit(f"draw: {args.unit} already has its {wanted[args.refill]} {args.refill} rows")
        for kind in candidates:
            candidates[kind] = {key: value for key, value in candidates[kind].items() if key not in taken}
        wanted = {kind: (1 if kind == args.refill else 0) for kind in wanted}
    for kind, count in wanted.items():
        if len(candidates[kind]) < count:
            sys.exit(f"draw: {args.unit} has {len(candidates[kind])} {kind} lines, {count} needed")

    # Draw with shuf from a seed-derived random source
    source = random_source(args.seed)
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for kind in ("control", "data"):
        for key in shuffle_pick(sorted(candidates[kind]), wanted[kind], source):
            raw, new, operator = candidates[kind][key]
            file, line = key.rsplit(":", 1)
            row = {
                "id": f"m{next_id:02d}", "file": file, "line": line,
                "old": raw.strip(), "new": new.strip(), "kind": kind,
                "test": args.test, "status": "pending",
            }
            next_id += 1
            added.append(row)
            print(f"draw: {row['id']} {file}:{line} {kind}, {operator}")
            print(f"        - {row['old']}")
            print(f"        + {row['new']}")
    write_table(rows + added)
    print(f"draw: {len(added)} rows added to mutants.tsv")
    return 0


if __name__ == "__main__":
    sys.exit(main())
