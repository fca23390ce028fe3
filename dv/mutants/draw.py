#!/usr/bin/env python3
# Mutant line draw

import argparse
import re
import subprocess
import sys
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "run", "expect"]

# Fault operators in their fixed order: name, pattern on the masked code, replacement
OPERATORS = [
    ("==", r"(?<![=!<>])==(?!=)", "!="),
    ("!=", r"!=(?!=)", "=="),
    ("&&", r"&&", "||"),
    ("||", r"\|\|", "&&"),
    ("<=", r"(?<![<])<=", "<"),
    (">=", r"(?<![>])>=", ">"),
    ("<", r"(?<![<])<(?![<=])", "<="),
    (">", r"(?<![>])>(?![>=])", ">="),
    ("+", r"(?<![+])\+(?![+:])", "-"),
    ("-", r"(?<![-])-(?![-:>])", "+"),
    ("&", r"(?<![&])&(?![&])", "|"),
    ("|", r"(?<![|])\|(?![|])", "&"),
    ("^", r"\^", "&"),
    ("1'b1", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("1'b0", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("~", r"~", ""),
    ("!", r"!(?!=)", ""),
    ("<<", r"(?<![<])<<(?![<])", ">>"),
    (">>", r"(?<![>])>>(?![>])", "<<"),
]

DECLARATIONS = {
    "input", "output", "inout", "wire", "reg", "integer", "genvar", "parameter", "localparam",
    "real", "time", "tri", "supply0", "supply1", "signed", "function", "endfunction", "task",
    "endtask", "module", "endmodule", "generate", "endgenerate", "defparam", "for",
}

# Names of control signals: state, handshakes, enables, counters and pointers, flags
CONTROL_NAME = re.compile(r"state|valid|ready|(^|_)en(_|$)|enable|count|cnt|ptr|busy|done|full|empty|stall",
                          re.IGNORECASE)
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|casez|casex)\s*\(")


def escape(text):
    return str(text).replace("\\", "\\\\").replace("\t", "\\t")


def unescape(text):
    return re.sub(r"\\(.)", lambda match: "\t" if match.group(1) == "t" else match.group(1), text)


def read_table(path=TABLE):
    rows = []
    header_seen = False
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if not header_seen:
            if fields != COLUMNS:
                sys.exit(f"{path}:{number}: the header must be: {' '.join(COLUMNS)}")
            header_seen = True
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, (unescape(field) for field in fields)))
        row["line"] = int(row["line"])
        rows.append(row)
    if not header_seen:
        sys.exit(f"{path}: no header row")
    return rows


def mask_code(lines):
    """Return, per line, the code with comments, strings, selects and replication counts blanked."""
    masked = []
    in_comment = False
    for line in lines:
        out = []
        index = 0
        depth = 0
        while index < len(line):
            char = line[index]
            pair = line[index:index + 2]
            if in_comment:
                if pair == "*/":
                    in_comment = False
                    out.append("  ")
                    index += 2
                    continue
                out.append(" ")
            elif pair == "//":
                out.append(" " * (len(line) - index))
                break
            elif pair == "/*":
                in_comment = True
                out.append("  ")
                index += 2
                continue
            elif char == '"':
                end = line.find('"', index + 1)
                end = len(line) - 1 if end < 0 else end
                out.append(" " * (end - index + 1))
                index = end + 1
                continue
            elif char == "[":
                depth += 1
                out.append(char)
            elif char == "]":
                depth = max(0, depth - 1)
                out.append(char)
            else:
                out.append(" " if depth else char)
            index += 1
        # Blank replication counts, where a fault only changes a width
        text = re.sub(r"\{([\w\s()+\-*/$]*)\{", lambda match: "{" + " " * len(match.group(1)) + "{", "".join(out))
        masked.append(text)
    return masked


def assignment_spans(code):
    """Find the assignment operators: the first = or <= of each statement outside parentheses."""
    spans = []
    depth = 0
    open_statement = True
    for index, char in enumerate(code):
        if char in "({":
            depth += 1
        elif char in ")}":
            depth -= 1
        elif depth == 0 and char == ";":
            open_statement = True
        elif depth == 0 and open_statement and char == "=" and code[index + 1:index + 2] != "=":
            before = code[index - 1:index] if index else ""
            if before == "<":
                spans.append((index - 1, index + 1))
                open_statement = False
            elif before not in ("=", "!", ">"):
                spans.append((index, index + 1))
                open_statement = False
    return spans


def candidates(path):
    """List (line number, kind, sites) for every statement line of one file where an operator applies."""
    lines = (ROOT / path).read_text().splitlines()
    masked = mask_code(lines)
    found = []
    in_header = False
    procedure = None
    proc_depth = 0
    proc_opened = False
    in_assign = False
    continued = False
    paren_carry = 0
    condition_carry = False
    lvalue_control = False

    for number, code in enumerate(masked, 1):
        text = code.strip()
        if not text:
            continue
        words = re.findall(r"[A-Za-z_`$][\w$]*", code)
        first = words[0] if words else ""

        # Skip module headers, which hold the port and parameter lists
        if first == "module":
            in_header = True
        if in_header:
            in_header = ";" not in code
            continue

        # Track procedural code from always, initial, function or task to its end
        if procedure is None and first in ("always", "initial", "function", "task"):
            procedure = first
            proc_depth = 0
            proc_opened = False
        this_procedure = procedure
        for word in words:
            if word in ("begin", "case", "casez", "casex", "fork"):
                proc_depth += 1
                proc_opened = True
            elif word in ("end", "endcase", "join"):
                proc_depth -= 1
        if procedure in ("always", "initial") and (proc_depth <= 0 if proc_opened else text.endswith(";")):
            procedure = None
        elif procedure in ("function", "task") and first in ("endfunction", "endtask"):
            procedure = None
        if first == "assign":
            in_assign = True
        statement = in_assign or this_procedure in ("always", "function", "task")

        # Classify by condition or by assigned name, carried over continuation lines
        condition = bool(CONDITION.match(code)) or condition_carry
        active = code
        if not (continued or paren_carry > 0):
            spans = assignment_spans(code)
            for begin, end in spans:
                active = active[:begin] + " " * (end - begin) + active[end:]
            target = code[:spans[0][0]] if spans else ""
            target = target.rsplit(":", 1)[-1]
            lvalue_control = any(CONTROL_NAME.search(name) for name in re.findall(r"[A-Za-z_][\w$]*", target)
                                 if name not in ("assign", "if", "else"))
        control = condition or lvalue_control

        # Carry state to the next line
        paren_carry = max(0, paren_carry + code.count("(") - code.count(")"))
        condition_carry = condition and paren_carry > 0
        continued = statement and not text.endswith(";") and (
            bool(re.search(r"[-+*/&|^~!=<>?,(]$", text))
            or not (condition or re.search(r"(\b(begin|end|endcase|else)|[):])$", text)))
        if in_assign and text.endswith(";"):
            in_assign = False

        if not statement or first in DECLARATIONS or text.startswith((".", "`", "#")):
            continue
        sites = []
        for order, (name, pattern, replacement) in enumerate(OPERATORS):
            for match in re.finditer(pattern, active):
                sites.append((order, match.start(), match.end(), replacement))
        if sites:
            found.append((number, "control" if control else "datapath", sites))
    return lines, found


def shuffle(items, count, seed):
    # Seed shuf with AES-256-CTR of zeros keyed by the seed, the coreutils manual's recipe
    script = ('shuf -n "$1" --random-source=<(openssl enc -aes-256-ctr -pass pass:"$2" -nosalt '
              '</dev/zero 2>/dev/null)')
    result = subprocess.run(["bash", "-c", script, "draw", str(count), str(seed)],
                            input="".join(item + "\n" for item in items), capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def choose(sites, seed, path, number):
    # Rotate the operator list by a hash of seed and line, then take the first that applies
    rotation = zlib.crc32(f"{seed}:{path}:{number}".encode()) % len(OPERATORS)
    for step in range(len(OPERATORS)):
        order = (rotation + step) % len(OPERATORS)
        matches = [site for site in sites if site[0] == order]
        if matches:
            return min(matches, key=lambda site: site[1])
    raise AssertionError("no operator applies")


def default_run(test):
    runs = ROOT / "dv" / "tests" / test / "runs"
    if not runs.exists():
        sys.exit(f"no runs file for test {test}")
    for line in runs.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith(("#", "xfail:")):
            return fields[0]
    sys.exit(f"test {test} has no run that is expected to pass")


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines and append them to the mutant table.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True, help="RTL files relative to the repository root")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--kind", choices=["control", "datapath"], required=True)
    parser.add_argument("--test", required=True, help="test folder under dv/tests")
    parser.add_argument("--run", help="run name in the test's runs file (default: its first passing run)")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--dry-run", action="store_true", help="print the rows without appending them")
    args = parser.parse_args()

    run = args.run or default_run(args.test)
    existing = read_table()
    taken = {(row["file"], row["line"]) for row in existing}

    # List candidate lines in a fixed order
    pool = {}
    texts = {}
    for path in args.files:
        if not (ROOT / path).is_file():
            sys.exit(f"no such file: {path}")
        lines, found = candidates(path)
        texts[path] = lines
        for number, kind, sites in found:
            if kind == args.kind and (path, number) not in taken:
                pool[f"{path}:{number}"] = sites
    print(f"{len(pool)} {args.kind} candidate lines in {len(args.files)} files")
    if len(pool) < args.count:
        sys.exit(f"only {len(pool)} candidate lines for {args.count} mutants")

    # Draw lines and pick each fault
    numbers = [int(row["id"].lstrip("M")) for row in existing if re.fullmatch(r"M\d+", row["id"])]
    next_id = max(numbers, default=0) + 1
    rows = []
    for key in shuffle(list(pool), args.count, args.seed):
        path, number = key.rsplit(":", 1)
        number = int(number)
        order, start, end, replacement = choose(pool[key], args.seed, path, number)
        old = texts[path][number - 1]
        new = old[:start] + replacement + old[end:]
        rows.append({"id": f"M{next_id:03d}", "unit": args.unit, "kind": args.kind, "file": path,
                     "line": number, "old": old, "new": new, "test": args.test, "run": run,
                     "expect": "killed"})
        next_id += 1

    for row in rows:
        print(f"{row['id']} {row['file']}:{row['line']}\n  - {row['old'].strip()}\n  + {row['new'].strip()}")
    if not args.dry_run:
        with open(TABLE, "a") as handle:
            for row in rows:
                handle.write("\t".join(escape(row[column]) for column in COLUMNS) + "\n")
        print(f"appended {len(rows)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
