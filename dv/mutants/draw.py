#!/usr/bin/env python3

import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import threading

TABLE = "dv/mutants/mutants.tsv"
DROPPED = "dv/mutants/dropped.tsv"
RESULTS = "build/mutants"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test"]
TABLE_SIZE = 30

# The package and the RAM and reset wrappers hold no unit logic.
EXCLUDED_FILES = {"lbv_pkg.sv", "lbv_ram_1r1w.sv", "lbv_ram_1rw.sv", "lbv_reset_sync.sv"}

# OPERATORS
# eq      == and != swapped
# rel     < and <=, > and >= swapped
# arith   binary + and - swapped
# logic   & and |, && and || swapped, ^ made ~^
# negate  a ! or ~ dropped
# const   0 and 1 swapped (1'b0, '0, bare 0)
# enable  an if condition, or the value given to an enable, inverted
# index   [i] made [i + 1]
# Each row takes the operator at position (id number mod count) among those that fit its line.
OPERATORS = ["eq", "rel", "arith", "logic", "negate", "const", "enable", "index"]

# CLASSIFICATION
# Candidates are one-line assignments and if conditions of the units. A line is control
# when it is an if condition, holds a comparison, or names an FSM state or a handshake,
# enable, counter or pointer signal (a word below, or a name ending in valid or ready).
# Every other line is data. A reset value is drawn only for control state.
CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "en", "enable", "we", "re", "wen", "ren", "count",
    "counts", "cnt", "ptr", "head", "tail", "busy", "done", "start", "stall", "full", "empty",
    "pending", "pend", "grant", "req", "ack", "kill", "stop", "abort", "hold", "fire", "free",
    "clear", "last", "first", "idle", "credit", "credits", "lock", "swap", "sel", "select",
    "wait", "flush", "end", "ends",
}
ENABLE_WORDS = {"en", "enable", "valid", "ready", "we", "wen", "ren", "stall", "kill", "start", "clear", "hold"}

SKIPPED_KEYWORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "genvar", "localparam", "parameter",
    "typedef", "input", "output", "inout", "import", "module", "endmodule", "function",
    "endfunction", "task", "endtask", "for", "case", "unique", "priority", "casez", "return",
    "default", "always_ff", "always_comb", "always_latch", "always", "begin", "end", "generate",
    "endgenerate", "automatic", "byte", "shortint", "longint", "string", "struct", "union",
    "enum", "initial", "final", "assert", "assume", "cover", "property",
}

TOKEN = re.compile(
    r"""(?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+(?:\.\d+)?)
      |(?P<id>[A-Za-z_$][\w$]*)
      |(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|->|~&|~\||~\^|\^~|\*\*|\+\+|--
         |\+=|-=|\|=|&=|\^=|[-+*/%&|^~!<>?:=()\[\]{}.,;'#@])
      |(?P<space>\s+)
      |(?P<other>.)""",
    re.VERBOSE,
)

IF_LINE = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
ASSIGN_LHS = re.compile(r"^\s*(?:assign\s+)?[A-Za-z_{][\w\s\[\]\.\:\+\-\*,{}']*?\s*(<=|\+=|-=|\|=|&=|\^=|=)(?!=)")


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.in_index = False  # inside [ ]
        self.in_width = False  # inside the width of a cast


def tokenize(code):
    tokens = [Token(m.lastgroup, m.group(), m.start()) for m in TOKEN.finditer(code) if m.lastgroup != "space"]
    depth = 0
    opens = []
    for i, tok in enumerate(tokens):
        if tok.text == "[":
            depth += 1
        elif tok.text == "]":
            depth = max(depth - 1, 0)
        tok.in_index = depth > 0 and tok.text not in ("[", "]")
        if tok.text == "(":
            opens.append(i)
        elif tok.text == ")" and opens:
            first = opens.pop()
            if i + 1 < len(tokens) and tokens[i + 1].text == "'":
                for inner in tokens[first:i + 1]:
                    inner.in_width = True
    return tokens


def is_binary(tokens, i):
    if i == 0:
        return False
    prev = tokens[i - 1]
    return prev.kind in ("id", "num") or prev.text in (")", "]", "}")


def words(text):
    found = set()
    for name in re.findall(r"[A-Za-z_]\w*", text):
        found.update(part.lower() for part in name.split("_") if part)
        if re.match(r"St[A-Z]", name):
            found.add("state")
    return found


def match_paren(code, open_pos):
    depth = 0
    for i in range(open_pos, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


# STATEMENTS
def statement(code):
    """Return (kind, region start, region end, left-hand side) of a mutable one-line statement."""
    text = code.rstrip()
    if IF_LINE.match(text):
        open_pos = text.index("(", text.index("if"))
        close_pos = match_paren(text, open_pos)
        if close_pos < 0 or "rst_n" in text[open_pos:close_pos]:
            return None
        rest = text[close_pos + 1:].strip()
        if rest not in ("", "begin") and not rest.endswith(";"):
            return None
        return ("if", open_pos + 1, close_pos, "")
    first = re.match(r"\s*([A-Za-z_]\w*)", text)
    if first and first.group(1) in SKIPPED_KEYWORDS:
        return None
    if not text.endswith(";") or text.count(";") != 1:
        return None
    match = ASSIGN_LHS.match(text)
    if not match:
        return None
    lhs = text[:match.start(1)]
    if "(" in lhs or lhs.count("[") != lhs.count("]") or lhs.count("{") != lhs.count("}"):
        return None
    return ("assign", match.end(1), len(text) - 1, lhs)


def classify(kind, tokens, code):
    if kind == "if":
        return "control"
    if any(t.text in ("==", "!=", "<", "<=", ">", ">=") and not t.in_index for t in tokens):
        return "control"
    if any(w in CONTROL_WORDS or w.endswith(("valid", "ready")) for w in words(code)):
        return "control"
    return "data"


def fault_sites(kind, code, start, end, lhs, tokens):
    """Map each operator that fits the line to (position, old fragment, new fragment)."""
    region = code[start:end]
    found = {}

    def add(operator, tok, new):
        if operator not in found:
            found[operator] = (start + tok.start, tok.text, new)

    for i, tok in enumerate(tokens):
        plain = not tok.in_index and not tok.in_width
        if tok.text in ("==", "!=") and plain:
            add("eq", tok, "!=" if tok.text == "==" else "==")
        if tok.text in ("<", "<=", ">", ">=") and plain:
            add("rel", tok, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[tok.text])
        if tok.text in ("+", "-") and plain and is_binary(tokens, i):
            add("arith", tok, "-" if tok.text == "+" else "+")
        if tok.text in ("&", "|", "&&", "||", "^") and plain and is_binary(tokens, i):
            add("logic", tok, {"&": "|", "|": "&", "&&": "||", "||": "&&", "^": "~^"}[tok.text])
        if tok.text in ("!", "~") and not tok.in_width:
            add("negate", tok, "")
        if plain and tok.kind == "num":
            swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0", "0": "1", "1": "0"}
            if tok.text in swap:
                add("const", tok, swap[tok.text])
        if (tok.text == "[" and i + 2 < len(tokens) and tokens[i + 2].text == "]"
                and tokens[i + 1].kind == "id" and tokens[i + 1].text[0].islower()):
            add("index", tokens[i + 1], tokens[i + 1].text + " + 1")

    constant = len(tokens) == 1 and tokens[0].kind == "num"
    enable = any(w in ENABLE_WORDS or w.endswith(("valid", "ready")) for w in words(lhs))
    if tokens and not constant and (kind == "if" or enable):
        lead = len(region) - len(region.lstrip())
        found["enable"] = (start + lead, region.strip(), "!(" + region.strip() + ")")
    return found


def candidates(root, files):
    """Every mutable line of the given files, in file and line order."""
    result = []
    for path in files:
        with open(os.path.join(root, path)) as handle:
            lines = handle.read().split("\n")
        in_block = False
        in_ports = False
        depth = 0
        reset_depth = None
        for number, line in enumerate(lines, 1):
            if in_block:
                in_block = "*/" not in line
                continue
            if "/*" in line:
                in_block = "*/" not in line[line.index("/*"):]
                continue
            if "\t" in line or '"' in line:
                continue
            cut = line.find("//")
            code, comment = (line, "") if cut < 0 else (line[:cut], line[cut:])
            if re.match(r"\s*module\b", code):
                in_ports = True
            if in_ports:
                in_ports = not re.search(r"\)\s*;", code)
                continue
            in_reset = reset_depth is not None
            if re.match(r"\s*if\s*\(\s*!\s*rst_n\s*\)\s*begin", code):
                reset_depth = depth
            for word in re.findall(r"\b(begin|end)\b", code):
                depth += 1 if word == "begin" else -1
                if reset_depth is not None and depth <= reset_depth and word == "end":
                    reset_depth = None
            found = statement(code)
            if not found:
                continue
            kind, start, end, lhs = found
            tokens = tokenize(code[start:end])
            faults = fault_sites(kind, code, start, end, lhs, tokens)
            line_class = classify(kind, tokens, code)
            # A reset value is a fault only where control state starts from it.
            if faults and not (in_reset and line_class == "data"):
                result.append({
                    "file": path, "line": number, "text": line, "code": code, "comment": comment,
                    "class": line_class, "faults": faults,
                })
    return result


def mutate(candidate, operator):
    position, old, new = candidate["faults"][operator]
    code = candidate["code"]
    mutated = code[:position] + new + code[position + len(old):] + candidate["comment"]
    return mutated.strip()


def catching_test(root, path):
    """The unit test named after the file's unit, else one whose tb.f lists the file, else top."""
    unit_dir = os.path.join(root, "dv", "unit")
    units = []
    if os.path.isdir(unit_dir):
        units = sorted(d for d in os.listdir(unit_dir) if os.path.isfile(os.path.join(unit_dir, d, "tb.f")))
    stem = os.path.basename(path)[len("lbv_"):-len(".sv")]
    named = [u for u in units if stem == u or stem.startswith(u + "_")]
    if named:
        return max(named, key=len)
    for unit in units:
        with open(os.path.join(unit_dir, unit, "tb.f")) as handle:
            if path in (entry.strip() for entry in handle):
                return unit
    return "top"


def rtl_files(root, patterns):
    names = sorted(n for n in os.listdir(os.path.join(root, "rtl"))
                   if n.startswith("lbv_") and n.endswith(".sv") and n not in EXCLUDED_FILES)
    if patterns:
        names = [n for n in names if any(fnmatch.fnmatch(n, p) for p in patterns)]
    return ["rtl/" + n for n in names]


def shuffled(keys):
    """Permute keys with shuf on a fixed byte stream, so the same input gives the same draw."""
    # The stream is SHA-256 of the counter 0, 1, 2 and so on. The output of yes, being
    # constant, made shuf pick runs of neighbouring lines.
    if not keys:
        return []
    read_fd, write_fd = os.pipe()
    shuf = subprocess.Popen(["shuf", f"--random-source=/dev/fd/{read_fd}"], stdin=subprocess.PIPE,
                            stdout=subprocess.PIPE, text=True, pass_fds=(read_fd,))
    os.close(read_fd)

    def feed():
        try:
            with os.fdopen(write_fd, "wb") as stream:
                counter = 0
                while True:
                    stream.write(hashlib.sha256(str(counter).encode()).digest())
                    counter += 1
        except OSError:
            pass

    writer = threading.Thread(target=feed)
    writer.start()
    output, _ = shuf.communicate("\n".join(keys) + "\n")
    writer.join()
    if shuf.returncode != 0:
        sys.exit("shuf failed")
    return output.split("\n")[:-1]


# TABLES
def parse_rows(text, name):
    lines = text.split("\n")
    header = lines[0].split("\t")
    if header[:len(COLUMNS)] != COLUMNS:
        sys.exit(f"{name}: unexpected header")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line]


def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return parse_rows(handle.read(), path)


def committed_rows(root, path):
    run = subprocess.run(["git", "-C", root, "show", f"HEAD:{path}"], capture_output=True, text=True)
    return parse_rows(run.stdout, f"HEAD:{path}") if run.returncode == 0 and run.stdout else []


def write_rows(path, rows, columns, append):
    fresh = not append or not os.path.exists(path)
    with open(path, "a" if append else "w") as handle:
        if fresh:
            handle.write("\t".join(columns) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in columns) + "\n")


def draw(args):
    root = args.root
    table_path = os.path.join(root, args.table)
    rows = read_rows(table_path)
    dropped = read_rows(os.path.join(root, DROPPED))
    committed = committed_rows(root, args.table)
    if committed and not rows:
        sys.exit(f"{args.table} is committed but missing here: restore it, rows are never redrawn")
    ids = [r["id"] for r in rows + dropped]
    if len(ids) != len(set(ids)):
        sys.exit("an id appears twice in the table and the dropped list: ids are never redrawn")
    live = {r["id"]: r for r in rows}
    for old in committed:
        if old["id"] in live and any(live[old["id"]][c] != old[c] for c in COLUMNS[:-1]):
            sys.exit(f"row {old['id']} differs from the committed one: rows are never redrawn")

    files = rtl_files(root, args.files)
    if args.unsampled:
        files = [f for f in files if f not in {r["file"] for r in rows + dropped}]
    pool = candidates(root, files)
    if args.list:
        for c in pool:
            print(f"{c['class']}\t{c['file']}:{c['line']}\t{','.join(c['faults'])}\t{c['text'].strip()}")
        counts = {k: sum(c["class"] == k for c in pool) for k in ("control", "data")}
        print(f"candidates: {counts['control']} control, {counts['data']} data", file=sys.stderr)
        return

    taken = {(r["file"], r["old"]) for r in rows + dropped}
    pool = [c for c in pool if (c["file"], c["text"].strip()) not in taken]

    have = {k: sum(r["class"] == k for r in rows) for k in ("control", "data")}
    if args.add is None:
        half = TABLE_SIZE // 2
        need = {"control": max(half - have["control"], 0), "data": max(half - have["data"], 0)}
    else:
        need = {"control": args.add // 2, "data": args.add // 2}
        if args.add % 2:
            need["control" if have["control"] <= have["data"] else "data"] += 1
    if not any(need.values()):
        print(f"{args.table} holds {len(rows)} rows, so nothing was drawn (--add N draws more)")
        return

    by_key = {f"{c['file']}:{c['line']}": c for c in pool}
    picked = []
    for line_class in ("control", "data"):
        keys = [k for k, c in by_key.items() if c["class"] == line_class]
        chosen = shuffled(keys)[:need[line_class]]
        if len(chosen) < need[line_class]:
            sys.exit(f"only {len(chosen)} {line_class} lines are left to draw, {need[line_class]} were asked")
        picked.extend(by_key[k] for k in chosen)

    used = ids + [r["id"] for r in committed]
    next_number = max((int(i[1:]) for i in used), default=0) + 1
    added = []
    for offset, c in enumerate(picked):
        number = next_number + offset
        identifier = f"m{number:02d}"
        if identifier in used:
            sys.exit(f"refusing to redraw existing id {identifier}")
        applicable = [op for op in OPERATORS if op in c["faults"]]
        operator = applicable[number % len(applicable)]
        added.append({
            "id": identifier, "file": c["file"], "line": c["line"], "old": c["text"].strip(),
            "new": mutate(c, operator), "class": c["class"], "test": catching_test(root, c["file"]),
        })

    for row in added:
        print("\t".join(str(row[c]) for c in COLUMNS))
    if not args.dry_run:
        write_rows(table_path, added, COLUMNS, append=True)
        print(f"added {len(added)} rows to {args.table}", file=sys.stderr)


def retarget(args):
    """Point rows caught by the top-level test at a unit test that now covers their file."""
    table_path = os.path.join(args.root, args.table)
    rows = read_rows(table_path)
    changed = 0
    for row in rows:
        test = catching_test(args.root, row["file"])
        if row["test"] == "top" and test != "top":
            print(f"{row['id']}\t{row['file']}\ttop -> {test}")
            row["test"] = test
            changed += 1
    if changed and not args.dry_run:
        write_rows(table_path, rows, COLUMNS, append=False)
    print(f"{changed} rows retargeted", file=sys.stderr)


def drop(args):
    root = args.root
    table_path = os.path.join(root, args.table)
    rows = read_rows(table_path)
    row = next((r for r in rows if r["id"] == args.drop), None)
    if row is None:
        sys.exit(f"{args.drop} is not in {args.table}")
    result_path = os.path.join(root, args.results, f"{args.drop}.result")
    verdict = ""
    if os.path.exists(result_path):
        with open(result_path) as handle:
            fields = handle.read().split("\t")
            verdict = fields[1].strip() if len(fields) > 1 else ""
    if verdict not in ("NOBUILD", "GONE"):
        sys.exit(f"{args.drop}: the last run gave '{verdict or 'no result'}', and only NOBUILD or GONE rows leave the table")
    write_rows(table_path, [r for r in rows if r["id"] != args.drop], COLUMNS, append=False)
    write_rows(os.path.join(root, DROPPED), [dict(row, reason=verdict)], COLUMNS + ["reason"], append=True)
    print(f"dropped {args.drop} ({verdict})")


def main():
    parser = argparse.ArgumentParser(
        description="Append one-line RTL mutants to the mutant table, or drop a row that does not "
        "build or whose line is gone. Run from the repository root. Without --add, the table is "
        "filled up to 30 rows, half control and half data. Existing rows and ids are never redrawn.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--results", default=RESULTS, help="folder of run.sh results")
    parser.add_argument("--add", type=int, metavar="N", help="append N rows")
    parser.add_argument("--files", nargs="+", metavar="GLOB", help="draw only from these rtl/ file names")
    parser.add_argument("--unsampled", action="store_true", help="draw only from files that have no row yet")
    parser.add_argument("--dry-run", action="store_true", help="print the rows without writing them")
    parser.add_argument("--list", action="store_true", help="print every candidate line and its class")
    parser.add_argument("--drop", metavar="ID", help="move a NOBUILD or GONE row to the dropped list")
    parser.add_argument("--retarget", action="store_true",
                        help="move rows from the top-level test to a unit test that now covers their file")
    args = parser.parse_args()
    if args.drop:
        drop(args)
    elif args.retarget:
        retarget(args)
    else:
        draw(args)


if __name__ == "__main__":
    main()
