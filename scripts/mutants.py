#!/usr/bin/env python3
"""Deliberate one-line RTL faults (test bugs), drawn with shuf or chosen, run on copies.

draw:   python3 scripts/mutants.py draw <unit> <count> <test> [--control]
choose: python3 scripts/mutants.py choose <file> <line> <old op> <new op> <test> <target> [--control] [--nth N]
run:    python3 scripts/mutants.py run [-j N] [--single] [id ...]
prune:  python3 scripts/mutants.py prune
eqy:    python3 scripts/mutants.py eqy <id> <module>
induct: python3 scripts/mutants.py induct <id> <module> [--seq N] [--deep] [--no-struct] [--map-only]
        [--param P=V]
sby:    python3 scripts/mutants.py sby <id> <module> [--seq N] [--engine E] [--lemma-engine E]
        [--differs R] [--ignore O]
prove:  python3 scripts/mutants.py prove [id ...]   (every proof of dv/mutants_equivalent.txt)

The run builds one copy of the design in which every row sits behind its own run-time
select (a mutant schema): the row's smallest expression that parses the same way with and
without the fault becomes ((mh_mutant_pkg::select == id) ? (faulty) : (original)), and each
test binary is built once and run with +mutant=<id> for each of its rows. A row whose
expression cannot be put behind a select with the same widths, or whose select does not
build, gets a copy of its own with only its fault applied, as with --single.
"""
import argparse
import concurrent.futures
import csv
import json
import os
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
EQUIVALENT = ROOT / "dv" / "mutants_equivalent.txt"
FIELDS = ["id", "kind", "origin", "file", "line", "old", "new", "test"]
HEADER = [
    "# deliberate test bugs, one line each: a row is applied to a copy of the design, never to the product",
    "# origin: drawn (shuf with a fixed random source), chosen:<error path or invariant> or restored:<id>",
    "# restored:<id> is the fault of row <id>, which left with its line, put on the line that now does its job;",
    "# rows 159 and 161 hold the faults of rows 151 and 146 in the same way, and the fault of row 43 (the",
    "# power-of-two check of mh_bus_arb inverted) has no row because every copy with it stops at elaboration",
    "# make mutants builds one copy per test in which each row sits behind its own run-time select",
    "# (mh_mutant_pkg::select == id, set by +mutant=<id>); a row that cannot be put behind a select",
    "# with the same meaning gets a copy of its own",
]
SEARCH_WINDOW = 200
COPY_ITEMS = ["rtl", "dv", "sw", "Makefile"]

# fixed operator list, tried in this order from a rotating start
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (">=", ">"),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


# ---------------------------------------------------------------- table

def file_list(listing):
    """Source files of a .f list, nested -f lists included, relative to the repository."""
    files = []
    for line in (ROOT / listing).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += file_list(line[3:].strip())
        elif line.endswith(".sv"):
            files.append(line)
    return files


def rtl_files(unit):
    return file_list(f"rtl/{unit}/{unit}.f")


def code_of(line):
    return line.split("//")[0]


def candidates(unit):
    lines = []
    for path in rtl_files(unit):
        text = (ROOT / path).read_text().splitlines()
        skip = False
        for number, line in enumerate(text, start=1):
            stripped = line.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                skip = True
            if stripped.startswith("`endif"):
                skip = False
                continue
            if skip or not stripped or stripped.startswith("//"):
                continue
            if re.match(r"^(input|output|logic|localparam|parameter|typedef|import|module|endmodule|\.)", stripped):
                continue
            if "=" not in stripped and "if" not in stripped:
                continue
            if any(old in code_of(line) for old, _ in OPERATORS):
                lines.append(f"{path}:{number}")
    return lines


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")]
    for row in rows:
        row.setdefault("origin", "drawn")
        if not row.get("origin"):
            row["origin"] = "drawn"
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def locate(lines, row):
    """Index of the row's line in the file, following a moved line to the nearest copy of its
    old text within SEARCH_WINDOW lines, or None when the line is gone."""
    number = int(row["line"]) - 1
    if number < len(lines) and code_of(lines[number]).strip() == row["old"]:
        return number
    matches = [index for index, line in enumerate(lines)
               if code_of(line).strip() == row["old"] and abs(index - number) <= SEARCH_WINDOW]
    if not matches:
        return None
    return min(matches, key=lambda index: (abs(index - number), index))


def apply_row(lines, row):
    """The file's lines with the row's fault applied, or None when its line is gone."""
    number = locate([line.rstrip("\n") for line in lines], row)
    if number is None:
        return None
    lines = list(lines)
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    return lines


def next_id(rows):
    return 1 + max([int(row["id"]) for row in rows] or [0])


def mutate(code, start):
    """The first operator of the list, from a rotating start, that applies to the line."""
    for step in range(len(OPERATORS)):
        old_op, new_op = OPERATORS[(start + step) % len(OPERATORS)]
        if old_op not in code:
            continue
        if old_op == "!" and "!=" in code:
            continue
        return code.replace(old_op, new_op, 1)
    return None


def taken_lines(rows):
    taken = set()
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            continue
        number = locate(path.read_text().splitlines(), row)
        if number is not None:
            taken.add((row["file"], str(number + 1)))
    return taken


def draw(args):
    rows = read_table()
    taken = taken_lines(rows)
    pool = [c for c in candidates(args.unit) if tuple(c.split(":")) not in taken]
    seed_source = subprocess.run(["bash", "-c", f"yes {args.seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutant_seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(seed_source)
    drawn = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={seed_file}"],
                           input="\n".join(pool), capture_output=True, text=True, check=True).stdout.split()
    first = next_id(rows)
    for index, entry in enumerate(drawn):
        path, number = entry.split(":")
        code = code_of((ROOT / path).read_text().splitlines()[int(number) - 1])
        new = mutate(code, first + index)
        if new is None:
            continue
        rows.append({"id": str(first + index), "kind": "control" if args.control else "datapath",
                     "origin": "drawn", "file": path, "line": number, "old": code.strip(),
                     "new": new.strip(), "test": args.test})
    write_table(rows)
    print(f"{len(drawn)} rows drawn into {TABLE.relative_to(ROOT)}")


def choose(args):
    rows = read_table()
    lines = (ROOT / args.file).read_text().splitlines()
    code = code_of(lines[args.line - 1])
    if (args.old_op, args.new_op) not in OPERATORS:
        raise SystemExit(f"'{args.old_op}' -> '{args.new_op}' is not in the operator list")
    if code.count(args.old_op) < args.nth:
        raise SystemExit(f"{args.file}:{args.line} holds no '{args.old_op}' number {args.nth}")
    if (args.file, str(args.line)) in taken_lines(rows):
        raise SystemExit(f"{args.file}:{args.line} already has a row")
    parts = code.split(args.old_op)
    new = args.old_op.join(parts[:args.nth]) + args.new_op + args.old_op.join(parts[args.nth:])
    row = {"id": str(next_id(rows)), "kind": "control" if args.control else "datapath",
           "origin": f"chosen:{args.target}", "file": args.file, "line": str(args.line),
           "old": code.strip(), "new": new.strip(), "test": args.test}
    rows.append(row)
    write_table(rows)
    print(f"row {row['id']}: {row['old']}  ->  {row['new']}")


def prune(args):
    """Drop the rows whose line is gone, and follow moved lines to their new number."""
    rows = read_table()
    kept = []
    for row in rows:
        path = ROOT / row["file"]
        number = locate(path.read_text().splitlines(), row) if path.exists() else None
        if number is None:
            print(f"row {row['id']} leaves: {row['file']}:{row['line']} {row['old']} is gone")
            continue
        if str(number + 1) != row["line"]:
            print(f"row {row['id']}: line {row['line']} moved to {number + 1}")
            row["line"] = str(number + 1)
        kept.append(row)
    write_table(kept)


def equivalent_rows():
    """Rows proved equivalent (eqy or yosys induction): id -> module of the proof."""
    proofs = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                row_id, top = line.split()[:2]
                proofs[row_id] = top
    return proofs


# ---------------------------------------------------------------- expression parser for the schema

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//[^\n]*|/\*.*?\*/)
  | (?P<string>"(?:[^"\\\n]|\\.)*")
  | (?P<directive>`\w+)
  | (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
  | (?P<system>\$\w+)
  | (?P<ident>[A-Za-z_]\w*)
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<->|->|::|\+:|-:|\*\*|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~
            |\+\+|--|\+=|-=|\|=|&=|\^=|\*=|'\{|[-+*/%<>=!~&|^?:;,.()\[\]{}\#@'])
""", re.VERBOSE | re.DOTALL)

KEYWORDS = set("""
always always_comb always_ff always_latch and assert assign assume automatic begin break case casex
casez cover default disable do else end endcase endfunction endgenerate endmodule endpackage
final for foreach forever function generate genvar if iff initial input int integer localparam
logic module negedge or output package parameter posedge priority property repeat return
typedef unique unique0 while wire
""".split())

BINARY = {
    "->": 1, "<->": 1,
    "||": 3, "&&": 4, "|": 5, "^": 6, "~^": 6, "^~": 6, "&": 7,
    "==": 8, "!=": 8, "===": 8, "!==": 8, "==?": 8, "!=?": 8,
    "<": 9, "<=": 9, ">": 9, ">=": 9, "inside": 9,
    "<<": 10, ">>": 10, "<<<": 10, ">>>": 10,
    "+": 11, "-": 11, "*": 12, "/": 12, "%": 12, "**": 13,
}
UNARY = {"!", "~", "&", "~&", "|", "~|", "^", "~^", "^~", "-", "+"}
ONE_BIT = {"||", "&&", "==", "!=", "===", "!==", "==?", "!=?", "<", "<=", ">", ">=", "inside", "!",
           "->", "<->"}
OPEN = {"(": ")", "[": "]", "{": "}", "'{": "}"}
CLOSE = {")", "]", "}"}


def tokenize(text, base=0):
    """(kind, text, start, end) of each token; comments and spaces dropped."""
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ValueError(f"no token at {text[position:position + 20]!r}")
        kind = match.lastgroup
        if kind not in ("space", "comment"):
            tokens.append((kind, match.group(), base + match.start(), base + match.end()))
        position = match.end()
    return tokens


class ParseError(Exception):
    pass


class Parser:
    """Precedence parser over one expression; records (start, end, root) of every node."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.index = 0
        self.nodes = {}
        self.constants = []

    def constant(self, start):
        """Mark the tokens from start to the last one taken as a constant expression."""
        self.constants.append((self.tokens[start][2], self.tokens[self.index - 1][3]))

    def peek(self, offset=0):
        index = self.index + offset
        return self.tokens[index][1] if index < len(self.tokens) else None

    def kind(self, offset=0):
        index = self.index + offset
        return self.tokens[index][0] if index < len(self.tokens) else None

    def take(self, expected=None):
        if self.index >= len(self.tokens):
            raise ParseError("end of expression")
        token = self.tokens[self.index]
        if expected is not None and token[1] != expected:
            raise ParseError(f"expected {expected}, found {token[1]}")
        self.index += 1
        return token

    def node(self, start, root):
        end = self.tokens[self.index - 1][3]
        span = (self.tokens[start][2], end)
        self.nodes.setdefault(span, root)
        return span

    def parse(self):
        self.expression(0)
        if self.index != len(self.tokens):
            raise ParseError(f"trailing {self.peek()}")
        return self.nodes

    def expression(self, limit):
        start = self.index
        self.unary()
        while True:
            op = self.peek()
            if op == "?" and limit <= 2:
                self.take()
                self.expression(0)
                self.take(":")
                self.expression(2)
                self.node(start, "?")
                continue
            power = BINARY.get(op) if self.kind() in ("op", "ident") else None
            if power is None or power < limit or (op == "inside" and self.kind() != "ident"):
                return
            self.take()
            if op == "inside":
                self.set_list()
            elif op in ("->", "<->", "**"):
                self.expression(power)
            else:
                self.expression(power + 1)
            self.node(start, op)

    def set_list(self):
        self.take("{")
        while True:
            if self.peek() == "[":
                self.take()
                self.expression(0)
                self.take(":")
                self.expression(0)
                self.take("]")
            else:
                self.expression(0)
            if self.peek() == ",":
                self.take()
                continue
            self.take("}")
            return

    def unary(self):
        start = self.index
        if self.kind() == "op" and self.peek() in UNARY:
            op = self.take()[1]
            self.unary()
            self.node(start, op)
            return
        self.primary()

    def arguments(self):
        self.take("(")
        if self.peek() != ")":
            while True:
                self.expression(0)
                if self.peek() != ",":
                    break
                self.take()
        self.take(")")

    def postfix(self, start):
        while True:
            if self.peek() == "[":
                self.take()
                bound = self.index
                self.expression(0)
                if self.peek() in (":", "+:", "-:"):
                    # both bounds of a range, and the width of an indexed part-select, are constant
                    if self.peek() == ":":
                        self.constant(bound)
                    self.take()
                    bound = self.index
                    self.expression(0)
                    self.constant(bound)
                self.take("]")
            elif self.peek() == "." and self.kind(1) == "ident":
                self.take()
                self.take()
            elif self.peek() == "'" and self.peek(1) == "(":
                # the width or type of a cast is constant
                self.constant(start)
                self.take()
                self.take("(")
                self.expression(0)
                self.take(")")
            else:
                break
        self.node(start, "primary")

    def primary(self):
        start = self.index
        kind, text = self.kind(), self.peek()
        if text == "(":
            self.take()
            self.expression(0)
            self.take(")")
        elif text in ("{", "'{"):
            self.take()
            count = self.index
            self.expression(0)
            if self.peek() == "{":
                self.constant(count)
                self.take()
                while True:
                    self.expression(0)
                    if self.peek() != ",":
                        break
                    self.take()
                self.take("}")
            while self.peek() == ",":
                self.take()
                self.expression(0)
            self.take("}")
        elif kind == "number":
            self.take()
        elif kind == "system":
            self.take()
            if self.peek() == "(":
                self.arguments()
        elif kind == "ident" and (text not in KEYWORDS or text in ("int", "logic")) and text != "inside":
            self.take()
            while self.peek() == "::" and self.kind(1) == "ident":
                self.take()
                self.take()
            if self.peek() == "(":
                self.arguments()
        elif kind == "directive":
            self.take()
        else:
            raise ParseError(f"unexpected {text}")
        self.postfix(start)


def statement_start(tokens, index):
    """True when tokens[index] ends what may come right before a statement."""
    if index < 0:
        return True
    text = tokens[index][1]
    if text in (";", "begin", "end", "else", "default", "join", "fork"):
        return True
    if text == ")":
        depth = 0
        for back in range(index, -1, -1):
            if tokens[back][1] == ")":
                depth += 1
            elif tokens[back][1] == "(":
                depth -= 1
                if depth == 0:
                    return back > 0 and tokens[back - 1][1] in ("if", "for", "while", "@", "foreach", "repeat")
        return False
    if text == ":":
        depth = 0
        for back in range(index - 1, -1, -1):
            token = tokens[back][1]
            if token in CLOSE:
                depth += 1
            elif token in OPEN:
                if depth == 0:
                    return False
                depth -= 1
            elif depth == 0 and token == "?":
                return False
            elif depth == 0 and (token in (";", "begin", "end", "case", "casez", "casex") or token == ")"):
                return True
        return True
    return False


def nonblocking(tokens, index):
    """True when the <= at tokens[index] is a nonblocking assignment, not a comparison."""
    back = index - 1
    while back >= 0:
        text = tokens[back][1]
        if text in ("]", "}"):
            depth = 0
            while back >= 0:
                if tokens[back][1] in CLOSE:
                    depth += 1
                elif tokens[back][1] in OPEN:
                    depth -= 1
                    if depth == 0:
                        break
                back -= 1
            back -= 1
        elif tokens[back][0] == "ident" and text not in KEYWORDS or text in (".", "::"):
            back -= 1
        else:
            break
    return back < index - 1 and statement_start(tokens, back)


STOP = {";", ",", "?", ":", "=", "+:", "-:", "#", "@", "+=", "-=", "|=", "&=", "^=", "*=", "++", "--",
        "<<<=", ">>>="}


def matching(tokens, index):
    """Index of the bracket that closes the one opened at tokens[index]."""
    depth = 0
    for at in range(index, len(tokens)):
        if tokens[at][1] in OPEN:
            depth += 1
        elif tokens[at][1] in CLOSE:
            depth -= 1
            if depth == 0:
                return at
    return len(tokens) - 1


def constant_group(tokens, index):
    """True when the bracket opened at tokens[index] holds a cast width, a range or a
    replication count, where the language wants a constant."""
    close = matching(tokens, index)
    text = tokens[index][1]
    if text == "(":
        return close + 1 < len(tokens) and tokens[close + 1][1] == "'"
    depth = 0
    for at in range(index + 1, close):
        token = tokens[at][1]
        if token in OPEN:
            if depth == 0 and text == "{" and token == "{":
                return True
            depth += 1
        elif token in CLOSE:
            depth -= 1
        elif depth == 0 and text == "[" and token in (":", "+:", "-:"):
            return True
        elif depth == 0 and token == ",":
            return False
    return False


def extent(tokens, index):
    """Token range [first, last] of the whole expression holding tokens[index]; a bracket that
    holds a constant is looked through, so that a select never lands where a constant must be."""
    first = index
    depth = 0
    passed = 0
    while first > 0:
        kind, text = tokens[first - 1][:2]
        if text in CLOSE:
            depth += 1
        elif text in OPEN:
            if depth == 0:
                if not constant_group(tokens, first - 1):
                    break
                passed += 1
            else:
                depth -= 1
        elif depth == 0:
            if text in STOP or kind == "directive" or (kind == "ident" and text in KEYWORDS):
                break
            if text == "<=" and nonblocking(tokens, first - 1):
                break
        first -= 1
    last = index
    depth = passed
    while last + 1 < len(tokens):
        kind, text = tokens[last + 1][:2]
        if text in OPEN:
            depth += 1
        elif text in CLOSE:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (text in STOP or kind == "directive" or (kind == "ident" and text in KEYWORDS)):
            break
        last += 1
    return first, last


def assigned_whole(tokens, first, last):
    """True when tokens[first..last] is the whole right side of an assignment or the whole
    argument of a function call."""
    before = tokens[first - 1][1] if first > 0 else None
    after = tokens[last + 1][1] if last + 1 < len(tokens) else None
    if after == ";" and (before == "=" or (before == "<=" and nonblocking(tokens, first - 1))):
        return True
    call = first > 1 and before == "(" and tokens[first - 2][0] == "ident" and tokens[first - 2][1] not in KEYWORDS
    return call and after in (")", ",")


def boolean_context(tokens, first, last):
    """True when the expression tokens[first..last] is only tested for being non-zero."""
    before = tokens[first - 1][1] if first > 0 else None
    after = tokens[last + 1][1] if last + 1 < len(tokens) else None
    if after == "?":
        return True
    if before == "(" and after == ")" and first > 1 and tokens[first - 2][1] in ("if", "while"):
        return True
    return False


def schema_edit(text, row, row_line):
    """(start, end, replacement, first line, last line) that puts the row behind its select,
    or a reason why it cannot be done with the same meaning."""
    lines = text.split("\n")
    line_start = sum(len(line) + 1 for line in lines[:row_line])
    line = lines[row_line]
    column = line.find(row["old"])
    if column < 0:
        return "old text not on its line"
    old, new = row["old"], row["new"]
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    change_start = line_start + column + prefix
    change_end = line_start + column + len(old) - suffix
    inserted = new[prefix:len(new) - suffix]
    delta = len(inserted) - (change_end - change_start)
    try:
        tokens = tokenize(text)
    except ValueError as error:
        return f"file does not tokenize: {error}"
    if change_end > change_start:
        hit = [i for i, token in enumerate(tokens) if token[2] < change_end and token[3] > change_start]
    else:
        # an insertion extends the token that it follows
        hit = [i for i, token in enumerate(tokens) if token[3] == change_start]
    if not hit:
        return "fault not on a token"
    first, last = extent(tokens, hit[0])
    if any(i < first or i > last for i in hit):
        return "fault spans more than one expression"
    span_start, span_end = tokens[first][2], tokens[last][3]
    old_text = text[span_start:span_end]
    new_text = old_text[:change_start - span_start] + inserted + old_text[change_end - span_start:]
    try:
        old_tokens = tokenize(old_text, span_start)
        new_tokens = tokenize(new_text, span_start)
        old_parser = Parser(old_tokens)
        old_nodes = old_parser.parse()
        new_nodes = Parser(new_tokens).parse()
    except (ValueError, ParseError) as error:
        return f"expression not parsed: {error}"

    def moved(position):
        return position if position <= change_start else position + delta

    # a select cannot stand where the language wants a constant, so such nodes are passed over
    common = sorted((end - start, start, end) for (start, end), root in old_nodes.items()
                    if start <= change_start and end >= change_end
                    and new_nodes.get((start, moved(end))) is not None
                    and not any(low <= start and end <= high for low, high in old_parser.constants))
    if not common:
        return "no expression that parses the same way with the fault"
    width_safe = row["old"].replace("!", "", 1) != row["new"] or "!=" in row["old"]
    choice = None
    for _, start, end in common:
        if width_safe or (old_nodes[(start, end)] in ONE_BIT and new_nodes[(start, moved(end))] in ONE_BIT):
            choice = (start, end)
            break
    if choice is None:
        whole = (span_start, span_end)
        if whole in old_nodes and boolean_context(tokens, first, last):
            choice = whole
        else:
            return "removed ! changes the width of every enclosing expression"
    start, end = choice

    # a changed cast width changes the width of the select, which only an assignment, whole,
    # takes without effect on anything else
    if any(low <= change_start and change_end <= high for low, high in old_parser.constants):
        if (start, end) != (span_start, span_end) or not assigned_whole(tokens, first, last):
            return "a changed width inside an expression"

    def flat(fragment, base):
        pieces = []
        previous_end = None
        for _, token_text, token_start, token_end in tokenize(fragment, base):
            if previous_end is not None and token_start > previous_end:
                pieces.append(" ")
            pieces.append(token_text)
            previous_end = token_end
        return "".join(pieces)

    faulty = flat(new_text[start - span_start:moved(end) - span_start], start)
    original = text[start:end]
    replacement = f"((mh_mutant_pkg::select == 32'd{row['id']}) ? ({faulty}) : ({original}))"
    first_line = text.count("\n", 0, start)
    last_line = text.count("\n", 0, end)
    return (start, end, replacement, first_line, last_line)


MUTANT_PKG = """package mh_mutant_pkg;
  function automatic int unsigned read_select();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned select = read_select();
endpackage
"""


# ---------------------------------------------------------------- run

def copy_tree(work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy(source, work / item)


def write_atomic(path, text):
    temporary = path.with_name(path.name + ".tmp")
    temporary.write_text(text)
    os.replace(temporary, path)


def run_limited(command, cwd, limit):
    """(return code, output) of a command in its own process group, None as code on time-out."""
    process = subprocess.Popen(["nice", "-n", "10"] + command, cwd=cwd, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        output, _ = process.communicate()
        return None, output


def test_command(test, plusargs, build, generated=False):
    kind, _, name = test.partition("/")
    # the simulator is built already, so the run must never rebuild it
    command = ["make", "-s", kind, f"T={name}", f"BUILD={build}"]
    command.append("VERILATOR=true" if kind == "unit" else "VERILATOR=false")
    if generated:
        command.append("UNIT_GEN=0")
    if plusargs:
        command.append(f"PLUSARGS={plusargs}")
    return command


def sim_started(test, build):
    """True when the test's simulator ran, so that a failure is the test's own verdict."""
    kind, _, name = test.partition("/")
    folder = build / kind / name
    return any((folder / log).exists() for log in ("sim.log", "ref.log"))


def verdict_of(test, work, build, plusargs, limit, generated=False):
    """killed, SURVIVED, timed out or error for one run of a built test."""
    code, output = run_limited(test_command(test, plusargs, build, generated), work, limit)
    if code is None:
        return "timed out", f"no verdict after {limit:.0f} s"
    if not sim_started(test, build):
        return "error", output[-3000:]
    if code == 0:
        return "SURVIVED", ""
    return "killed", kill_reason(test, build, output)


def kill_reason(test, build, output):
    """The first failure line of a killed run, shown beside its verdict."""
    kind, _, name = test.partition("/")
    folder = build / kind / name
    text = "".join((folder / log).read_text(errors="replace") for log in ("ref.log", "sim.log")
                   if (folder / log).exists()) + output
    for line in text.splitlines():
        if re.search(r"TEST FAILED|FAIL:|%Error|Assertion|watchdog|failed|differ", line):
            return "      " + line.strip()[:160]
    return "      " + (text.strip().splitlines() or ["no failure line"])[-1][:160]


def build_test(work, test, build):
    """Build the simulator of one test in a copy: (build log tail or None when built, passed).

    A unit test's make target builds and runs it, so its run here is the run without any fault."""
    kind, _, name = test.partition("/")
    if kind == "unit":
        code, output = run_limited(["make", "-s", "unit", f"T={name}", f"BUILD={build}"], work, 7200)
        binary = build / "unit" / name / "obj" / f"Vtb_{name}"
    else:
        variant = "reduced" if "build=reduced" in top_line(name) else "default"
        code, output = run_limited(["make", "-s", f"top_build_{variant}", f"BUILD={build}"], work, 7200)
        binary = build / "top" / ("obj_reduced" if variant == "reduced" else "obj") / "Vtb_mh_bdm"
    logs = "\n".join(path.read_text(errors="replace") for path in build.glob(f"{kind}/**/build*.log"))
    if binary.exists() and not elaboration_error(logs):
        return None, kind == "unit" and code == 0
    return logs + output, False


def elaboration_error(log):
    """The design's own $error or $fatal during elaboration, which Verilator reports as a
    warning under -Wno-fatal and slang as an error: the copy does not build."""
    return re.search(r"%Warning-USER(ERROR|FATAL)", log) is not None


def top_line(name):
    listing = ROOT / "dv" / "top" / "tests.txt"
    for line in listing.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and words[0] == name:
            return line
    return ""


def prepare_run_folder(build, shared, test, inputs=None):
    """A fresh build folder for one run whose simulator is the shared, already built one, with
    the unit test's stimulus copied in from inputs when given."""
    kind, _, name = test.partition("/")
    if build.exists():
        shutil.rmtree(build)
    if kind == "unit":
        (build / "unit" / name).mkdir(parents=True)
        (build / "unit" / name / "obj").symlink_to(shared / "unit" / name / "obj")
        if inputs is not None:
            for item in inputs.iterdir():
                shutil.copy(item, build / "unit" / name / item.name)
    else:
        (build / "top").mkdir(parents=True)
        for obj in ("obj", "obj_reduced"):
            if (shared / "top" / obj).exists():
                (build / "top" / obj).symlink_to(shared / "top" / obj)


class Schema:
    """One copy of the design with every row it can hold behind its own select."""

    def __init__(self, rows, work):
        self.work = work
        self.rows = {row["id"]: row for row in rows}
        self.edits = {}
        self.reasons = {}
        for row in rows:
            source = (ROOT / row["file"]).read_text()
            number = locate(source.split("\n"), row)
            if number is None:
                self.reasons[row["id"]] = "line gone"
                continue
            edit = schema_edit(source, row, number)
            if isinstance(edit, str):
                self.reasons[row["id"]] = edit
            else:
                self.edits[row["id"]] = edit
        by_file = {}
        for row_id, edit in self.edits.items():
            by_file.setdefault(self.rows[row_id]["file"], []).append((edit[0], edit[1], row_id))
        for spans in by_file.values():
            spans.sort()
            for (start_a, end_a, id_a), (start_b, end_b, id_b) in zip(spans, spans[1:]):
                if start_b < end_a and id_b in self.edits:
                    del self.edits[id_b]
                    self.reasons[id_b] = f"its expression overlaps row {id_a}"

    def write(self):
        by_file = {}
        for row_id, edit in self.edits.items():
            by_file.setdefault(self.rows[row_id]["file"], []).append(edit)
        for row in self.rows.values():
            by_file.setdefault(row["file"], [])
        for path, edits in by_file.items():
            text = (ROOT / path).read_text()
            for start, end, replacement, _, _ in sorted(edits, reverse=True):
                text = text[:start] + replacement + text[end:]
            write_atomic(self.work / path, text)

    def create(self):
        copy_tree(self.work)
        (self.work / "rtl" / "common" / "mh_mutant_pkg.sv").write_text(MUTANT_PKG)
        listing = self.work / "rtl" / "mh.f"
        listing.write_text("rtl/common/mh_mutant_pkg.sv\n" + listing.read_text())
        self.write()

    def blame(self, log):
        """Rows whose select sits on a line named by an error of the build log."""
        hits = set()
        for path, number in re.findall(r"%Error[^:]*: ([\w/.]+\.sv):(\d+)", log):
            number = int(number) - 1
            for row_id, edit in self.edits.items():
                if self.rows[row_id]["file"] in path and edit[3] <= number <= edit[4]:
                    hits.add(row_id)
        return hits

    def demote(self, row_ids, reason):
        for row_id in row_ids:
            if row_id in self.edits:
                del self.edits[row_id]
                self.reasons[row_id] = reason
        self.write()


def lint_schema(schema):
    """Elaborate the whole schema copy and take out rows whose select does not elaborate."""
    for _ in range(6):
        result = subprocess.run(["nice", "-n", "10", "verilator", "--lint-only", "-Wno-fatal", "-Wno-lint",
                                 "-Wno-style", "-f", "rtl/mh.f", "--top-module", "mh_bdm"],
                                cwd=schema.work, capture_output=True, text=True)
        if "%Error" not in result.stderr:
            return None
        blamed = schema.blame(result.stderr)
        if not blamed:
            return result.stderr[-3000:]
        say(f"select of rows {' '.join(sorted(blamed, key=int))} does not elaborate; "
            "those rows get their own copies")
        schema.demote(blamed, "its select does not elaborate")
    return "elaboration still fails"


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    proofs = equivalent_rows()
    for row in selected:
        if row["id"] in proofs:
            say(f"{row['id']:>3} equivalent      {row['file']}:{row['line']}  proved on {proofs[row['id']]} "
                f"by: python3 scripts/mutants.py prove {row['id']}")
    selected = [row for row in selected if row["id"] not in proofs]
    started = time.time()
    counts = {}
    verdicts = {}

    def record(row, verdict, how, detail=""):
        verdicts[row["id"]] = verdict
        counts[verdict] = counts.get(verdict, 0) + 1
        say(f"{row['id']:>3} {verdict:15s} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}  "
            f"[{row['test']}, {how}]")
        if detail:
            say(detail)

    single_rows = list(selected)
    if not args.single:
        single_rows = run_schema(selected, args, record)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j // 2)) as pool:
        list(pool.map(lambda row: run_single(row, record), single_rows))

    equivalent = len([row for row in rows if row["id"] in proofs and (not args.ids or row["id"] in args.ids)])
    minutes = (time.time() - started) / 60
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu_minutes = (usage.ru_utime + usage.ru_stime) / 60
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('SURVIVED', 0)} survived, "
          f"{counts.get('timed out', 0)} timed out, {counts.get('does not build', 0)} not built, "
          f"{counts.get('stale', 0)} stale, {counts.get('error', 0)} errors, {equivalent} proved equivalent "
          f"({minutes:.1f} minutes, {cpu_minutes:.1f} processor minutes)")
    # a surviving row listed as mutant/<id> in the known failures is reported, not failed
    known = known_survivors()
    listed = [row_id for row_id, verdict in verdicts.items() if verdict == "SURVIVED" and row_id in known]
    for row_id in sorted(listed, key=int):
        print(f"known survivor: row {row_id}: {known[row_id]}")
    bad = [row_id for row_id, verdict in verdicts.items() if verdict != "killed" and row_id not in listed]
    for row_id in sorted(bad, key=int):
        print(f"unexpected: row {row_id} {verdicts[row_id]}")
    return 1 if bad else 0


def known_survivors():
    """Rows listed as mutant/<id> in dv/known_failures.txt: id -> reason."""
    listing = ROOT / "dv" / "known_failures.txt"
    known = {}
    if listing.exists():
        for line in listing.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name.startswith("mutant/"):
                known[name.split("/", 1)[1]] = reason.strip()
    return known


def run_schema(rows, args, record):
    """Run every row that the schema holds; return the rows that need a copy of their own."""
    work = ROOT / "build" / "mutants" / "schema"
    schema = Schema(rows, work)
    schema.create()
    failure = lint_schema(schema)
    if failure is not None:
        say("the schema copy does not elaborate, every row gets its own copy:\n" + failure)
        return rows
    shared = work / "build"
    # every row's test is built and run without a fault here, also for rows with a copy of their own
    tests = sorted({row["test"] for row in rows})
    built = {}
    baseline = {}

    def build_one(test):
        for _ in range(4):
            begin = time.time()
            log, passed = build_test(work, test, shared)
            if log is None:
                return test, True, (time.time() - begin) if passed else None
            blamed = schema.blame(log) & set(schema.edits)
            if not blamed:
                say(f"schema build of {test} failed:\n{log[-2000:]}")
                return test, False, None
            say(f"select of rows {' '.join(sorted(blamed, key=int))} does not build for {test}; "
                "those rows get their own copies")
            schema.demote(blamed, "its select does not build")
        return test, False, None

    # each top-level simulator once, and every unit test (whose build also runs it without a fault)
    top_tests = [test for test in tests if test.startswith("top/")]
    variants = {}
    for test in top_tests:
        variants.setdefault(top_variant(test), test)
    units = [test for test in tests if test.startswith("unit/")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.j // 2)) as pool:
        for test, ok, seconds in pool.map(build_one, list(variants.values()) + units):
            if test in units:
                built[test] = ok
                baseline[test] = seconds
                if ok and seconds is None:
                    say(f"schema copy without a fault fails {test}")
            else:
                for other in top_tests:
                    if top_variant(other) == top_variant(test):
                        built[other] = ok

    # a demotion after a simulator was built changes only the demoted row's line
    for binary in shared.glob("**/obj*/V*"):
        if binary.is_file() and os.access(binary, os.X_OK):
            binary.touch()

    # the copy without any fault must pass every top-level test it runs
    def base_one(test):
        folder = work / "runs" / ("base_" + test.replace("/", "_"))
        prepare_run_folder(folder, shared, test)
        begin = time.time()
        verdict, detail = verdict_of(test, work, folder, "+mutant=0", 7200)
        if verdict != "SURVIVED":
            say(f"schema copy without a fault fails {test} ({verdict}):\n{detail}")
            return test, None
        shutil.rmtree(folder, ignore_errors=True)
        return test, time.time() - begin

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        baseline.update(pool.map(base_one, [test for test in top_tests if built.get(test)]))

    # a test that fails without any fault judges no row, in the schema or in a copy of its own
    failing = {test for test in tests if built.get(test) and baseline.get(test) is None}
    for row in rows:
        if row["test"] in failing:
            record(row, "error", "select", f"      {row['test']} fails without any fault")
    schema_rows = [row for row in rows if row["id"] in schema.edits and row["test"] not in failing
                   and built.get(row["test"])]
    single = [row for row in rows if row not in schema_rows and row["test"] not in failing]
    for row in single:
        reason = schema.reasons.get(row["id"]) or "its test does not build in the schema copy"
        say(f"{row['id']:>3} own copy: {reason}")

    # a unit test's stimulus does not depend on the design, so it is written once for all the
    # rows of the test instead of once per row
    def generate(test):
        name = test.partition("/")[2]
        if not (work / "dv" / "unit" / name / "gen.py").exists():
            return test, None
        folder = work / "inputs" / name
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        code, output = run_limited(["python3", f"dv/unit/{name}/gen.py", str(folder)], work, 7200)
        if code != 0:
            say(f"stimulus of {test} not written, each row writes its own:\n{output[-2000:]}")
            return test, None
        return test, folder

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        inputs = dict(pool.map(generate, sorted({row["test"] for row in schema_rows if row["test"] in units})))

    def run_one(row):
        folder = work / "runs" / row["id"]
        stimulus = inputs.get(row["test"])
        prepare_run_folder(folder, shared, row["test"], stimulus)
        limit = 600 + 10 * baseline[row["test"]]
        verdict, detail = verdict_of(row["test"], work, folder, f"+mutant={row['id']}", limit,
                                     stimulus is not None)
        record(row, verdict, "select", detail)
        if verdict == "killed":
            shutil.rmtree(folder, ignore_errors=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        list(pool.map(run_one, schema_rows))
    return single


def top_variant(test):
    return "reduced" if "build=reduced" in top_line(test.partition("/")[2]) else "default"


def run_single(row, record):
    work = ROOT / "build" / "mutants" / row["id"]
    copy_tree(work)
    target = work / row["file"]
    lines = apply_row(target.read_text().splitlines(keepends=True), row)
    if lines is None:
        record(row, "stale", "own copy", "line gone since the draw")
        return
    target.write_text("".join(lines))
    build = work / "build"
    kind, _, name = row["test"].partition("/")
    if kind == "unit":
        # the unit target builds and runs the test in one step
        code, output = run_limited(["make", "-s", "unit", f"T={name}", f"BUILD={build}"], work, 7200)
        log = build / "unit" / name / "build.log"
        if not (build / "unit" / name / "obj" / f"Vtb_{name}").exists() or \
                (log.exists() and elaboration_error(log.read_text(errors="replace"))):
            record(row, "does not build", "own copy", output[-2000:])
        elif code is None:
            record(row, "timed out", "own copy")
        elif code == 0:
            record(row, "SURVIVED", "own copy")
        elif sim_started(row["test"], build):
            record(row, "killed", "own copy", kill_reason(row["test"], build, output))
        else:
            record(row, "error", "own copy", output[-2000:])
        shutil.rmtree(work, ignore_errors=True)
        return
    log, _ = build_test(work, row["test"], build)
    if log is not None:
        record(row, "does not build", "own copy", log[-2000:])
        return
    folder = work / "run"
    prepare_run_folder(folder, build, row["test"])
    verdict, detail = verdict_of(row["test"], work, folder, "", 7200)
    record(row, verdict, "own copy", detail)
    shutil.rmtree(work, ignore_errors=True)


# ---------------------------------------------------------------- equivalence

def faulty_copy(row_id, kind):
    """The row, its work folder under build/<kind> and the faulty copy of its file, or None when
    the row's line is gone."""
    row = next(row for row in read_table() if row["id"] == row_id)
    work = ROOT / "build" / kind / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    lines = apply_row((ROOT / row["file"]).read_text().splitlines(keepends=True), row)
    if lines is None:
        print(f"{row['id']}: line gone since the draw")
        return None
    gate_file = work / pathlib.Path(row["file"]).name
    gate_file.write_text("".join(lines))
    return row, work, gate_file


def eqy(args):
    """Prove a surviving row equivalent to the design with eqy, on the module that holds it."""
    copy = faulty_copy(args.id, "eqy")
    if copy is None:
        return 1
    row, work, gate_file = copy
    sources = file_list("rtl/mh.f")
    gold = [str(ROOT / name) for name in sources]
    gate = [str(gate_file) if name == row["file"] else str(ROOT / name) for name in sources]
    config = work / "mutant.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang {' '.join(gold)} --top {args.top} -D SYNTHESIS\n"
        f"prep -top {args.top}\nmemory_map -rom-only\n\n"
        "[gate]\n"
        f"read_slang {' '.join(gate)} --top {args.top} -D SYNTHESIS\n"
        f"prep -top {args.top}\nmemory_map -rom-only\n\n"
        "[strategy sat]\nuse sat\ndepth 5\ntimeout 120\n\n"
        "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n")
    jobs = str(min(4, os.cpu_count() or 1))
    result = subprocess.run(["eqy", "-j", jobs, "-f", str(config)], cwd=work, capture_output=True, text=True)
    proved = "Successfully proved designs equivalent" in result.stdout
    print(f"{row['id']}: {'proved equivalent' if proved else 'NOT proved'} on {args.top}")
    return 0 if proved else 1


# structural merging runs forward only: a backward merge pairs the inputs of cells whose outputs
# agree, which asks for a proof that the fault's own inputs agree
FORWARD_ONLY = " ".join(f"-fwonly ${cell}" for cell in (
    "not pos neg and or xor xnor reduce_and reduce_or reduce_xor reduce_xnor reduce_bool "
    "logic_not logic_and logic_or shl shr sshl sshr shift shiftx lt le eq ne eqx nex ge gt "
    "add sub mul div mod pow mux pmux bmux demux bwmux tribuf dff sdff adff dffe sdffe sdffce "
    "adffe aldff aldffe dffsr dffsre sr").split())


def induct(args):
    """Prove a surviving row equivalent with yosys' own equivalence passes on the module that
    holds it: structural matching, then SAT over each cone and induction over args.seq cycles."""
    copy = faulty_copy(args.id, "induct")
    if copy is None:
        return 1
    row, work, gate_file = copy
    sources = file_list("rtl/mh.f")
    # a domain wrapper of dv/mutants_proofs/<id>_domain.sv, when there is one, is the top on both
    # sides: it maps any input onto the inputs that the module's neighbours can send
    domain = ROOT / "dv" / "mutants_proofs" / f"{row['id']}_domain.sv"
    extra = f" {domain}" if domain.exists() else ""
    gold = " ".join(str(ROOT / name) for name in sources) + extra
    gate = " ".join(str(gate_file) if name == row["file"] else str(ROOT / name) for name in sources) + extra
    params = " ".join(f"-G {value}" for value in args.param)
    if not args.deep:
        # the submodules are the same on both sides, so they stay black boxes whose inputs are
        # compared and whose outputs are shared
        modules = set()
        for name in sources:
            modules.update(re.findall(r"^module\s+(\w+)", (ROOT / name).read_text(), re.MULTILINE))
        # the module that holds the fault is elaborated on both sides
        faulty = set(re.findall(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), re.MULTILINE))
        params += "".join(f" --blackboxed-module {name}" for name in sorted(modules - {args.top} - faulty))
    # with map_only the memories become flip-flops without their output registers first merged
    # into read ports, because a write port past the end changes that merge and so the names
    memory = "memory_collect\nmemory_map" if args.map_only else "memory"
    read = "read_slang {files} --top {top} {params} -D SYNTHESIS\n" \
           "hierarchy -top {top}\nproc\nexpose -evert t:mh_*\nflatten\n" + memory + "\nopt_clean\n" \
           "rename {top} {name}\ndesign -stash {name}\n"
    # internal signals that differ by design, compared only through what they drive
    blacklist = ""
    if args.blacklist:
        (work / "blacklist").write_text("\n".join(args.blacklist) + "\n")
        blacklist = "-blacklist blacklist "
    script = work / "induct.ys"
    script.write_text(
        read.format(files=gold, top=args.top, params=params, name="gold")
        + read.format(files=gate, top=args.top, params=params, name="gate")
        + "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
        f"equiv_make {blacklist}gold gate equiv\nhierarchy -top equiv\n"
        + ("" if args.no_struct else f"equiv_struct -icells {FORWARD_ONLY}\n") +
        f"equiv_simple -seq {args.seq}\nequiv_induct -seq {args.seq}\nequiv_status -assert\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "induct.log"), "-s", str(script)],
                            cwd=work, capture_output=True, text=True)
    proved = result.returncode == 0
    print(f"{row['id']}: {'proved equivalent' if proved else 'NOT proved'} on {args.top} by induction")
    if not proved:
        print((result.stdout + result.stderr)[-1500:])
    return 0 if proved else 1


def netlist(top, files, work, name, params=()):
    """The flattened module as yosys writes it in JSON."""
    script = work / f"{name}.ys"
    overrides = "".join(f" -G {value}" for value in params)
    script.write_text(f"read_slang {' '.join(files)} --top {top}{overrides} -D SYNTHESIS\n"
                      f"hierarchy -top {top}\nproc\nflatten\nopt_clean\nwrite_json {work / name}.json\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], cwd=work, check=True, capture_output=True)
    return json.loads((work / f"{name}.json").read_text())["modules"][top]


def signatures(module):
    """Each cell's type, source, parameters and constant inputs, with its other inputs blanked."""
    result = {}
    for name, cell in module["cells"].items():
        inputs = tuple(sorted((port, tuple(bit if isinstance(bit, str) else "?" for bit in bits))
                              for port, bits in cell["connections"].items()
                              if cell.get("port_directions", {}).get(port, "input") == "input"))
        source = re.sub(r"[^|:]*/", "", cell["attributes"].get("src", ""))
        result[name] = (cell["type"], source,
                        tuple(sorted(cell["parameters"].items())), inputs)
    return result


def design_facts(top, files, work, source, line, faulty_files, params=()):
    """Ports (name -> (direction, width)), register names and the registers in the forward cone
    of a fault, from yosys: a register is a named net driven only by flip-flops or memories,
    aliases of one register counted once. The cone starts at every cell of the design whose type,
    source, parameters or constant inputs have no equal in the faulty copy, and at every cell
    elaborated from the faulty line alone."""
    module = netlist(top, files, work, "gold", params)
    faulty = netlist(top, faulty_files, work, "gate", params)
    gate_cells = {}
    for signature in signatures(faulty).values():
        gate_cells[signature] = gate_cells.get(signature, 0) + 1
    changed = []
    for name, signature in sorted(signatures(module).items()):
        if gate_cells.get(signature, 0) > 0:
            gate_cells[signature] -= 1
        else:
            changed.append(name)
    ports = {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}

    # Forward cone over the flattened netlist, bit by bit through flip-flops, multiplexers and
    # memories (a field of a struct register stays out when only another field changes), and
    # through every output of any other cell.
    readers = {}
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(port, "input") == "input":
                for index, bit in enumerate(bits):
                    readers.setdefault(bit, []).append((name, port, index))
    read_ports = {}
    for name, cell in module["cells"].items():
        if cell["type"].startswith("$memrd"):
            read_ports.setdefault(cell["parameters"]["MEMID"], []).append(name)
    seeds = changed + [name for name, cell in module["cells"].items()
                       if re.search(rf"{re.escape(source)}:{line}\.\d+-{line}\.", cell["attributes"].get("src", ""))]
    if not seeds:
        raise SystemExit(f"no logic of {source}:{line} in {top}")

    def outputs_of(cell, port, index):
        """Output bits of a cell that one of its input bits reaches (index None: every one)."""
        kind = cell["type"]
        result = []
        if kind.startswith("$memwr"):
            word = cell["parameters"]["WIDTH"] if isinstance(cell["parameters"]["WIDTH"], int) \
                else int(cell["parameters"]["WIDTH"], 2)
            column = index % word if port in ("DATA", "EN") and index is not None else None
            for reader in read_ports.get(cell["parameters"]["MEMID"], ()):
                data = module["cells"][reader]["connections"]["DATA"]
                result += [bit for position, bit in enumerate(data)
                           if column is None or position % word == column]
            return result
        for out_port, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(out_port) != "output":
                continue
            if index is not None and (("dff" in kind and port == "D") or
                                      (kind in ("$mux", "$memrd", "$memrd_v2") and port in ("A", "B"))):
                result += bits[index:index + 1]
            else:
                result += bits
        return result

    reached_bits = set()
    pending = []
    for name in seeds:
        pending += outputs_of(module["cells"][name], None, None)
    while pending:
        bit = pending.pop()
        if not isinstance(bit, int) or bit in reached_bits:
            continue
        reached_bits.add(bit)
        for name, port, index in readers.get(bit, ()):
            pending += outputs_of(module["cells"][name], port, index)
    reached_memories = {cell["parameters"]["MEMID"] for cell in module["cells"].values()
                        if cell["type"].startswith("$memwr") and any(
                            bit in reached_bits for bits in cell["connections"].values() for bit in bits)}

    stored = set()
    memories = {}
    for name, cell in module["cells"].items():
        if "dff" in cell["type"]:
            stored.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
        memory = cell["parameters"].get("MEMID", "").lstrip("\\")
        if cell["type"].startswith("$mem") and memory and "$" not in memory:
            memories[memory] = memories.get(memory, False) or cell["parameters"]["MEMID"] in reached_memories
    registers = {}
    for name, net in sorted(module["netnames"].items(), key=lambda item: (not item[0].endswith("_r"), item[0])):
        bits = tuple(net["bits"])
        if net.get("hide_name") or not bits or not all(bit in stored for bit in bits):
            continue
        if "$" in name or any(set(bits) & set(other) for other in registers.values()):
            continue
        registers[name] = bits
    names = sorted(registers) + sorted(memories)
    cone = [name for name in registers if set(registers[name]) & reached_bits]
    cone += [name for name, reached in memories.items() if reached]
    return ports, names, cone


def hierarchical(instance, name):
    """A flattened net name as a hierarchical reference from the miter."""
    return instance + "." + ".".join(re.sub(r"^\\", "", part) for part in name.split("."))


def sby(args):
    """Prove a surviving row equivalent with a SymbiYosys miter of the module and its faulty copy
    (the module renamed <module>_mutant). Both copies start from one common arbitrary state,
    every register other than those of args.differs is asserted equal in every cycle, every
    output other than those of args.ignore is compared, and dv/mutants_proofs/<id>_miter.svh,
    when there is one, adds the row's own assumptions and invariants over gold and gate. The
    FACT lines of dv/mutants_proofs/<id>_lemma.svh, when there is one, are first proved on the
    design alone and then assumed in the miter."""
    copy = faulty_copy(args.id, "sby")
    if copy is None:
        return 1
    row, work, gate_file = copy
    text = gate_file.read_text()
    renamed = re.sub(rf"^module\s+{args.top}\b", f"module {args.top}_mutant", text, count=1, flags=re.MULTILINE)
    if renamed == text:
        print(f"{row['id']}: {row['file']} does not hold module {args.top}")
        return 1
    gate_file.write_text(renamed)
    gold = [str(ROOT / name) for name in file_list("rtl/mh.f")]
    number = locate((ROOT / row["file"]).read_text().splitlines(), row) + 1
    # the faulty copy under its own name, for the cells that the fault changes
    plain = work / "faulty" / gate_file.name
    plain.parent.mkdir(exist_ok=True)
    plain.write_text(text)
    faulty = [str(plain) if name.endswith("/" + row["file"]) else name for name in gold]
    ports, registers, cone = design_facts(args.top, gold, work, pathlib.Path(row["file"]).name, number, faulty,
                                          args.param)
    proofs = ROOT / "dv" / "mutants_proofs"
    lemma = proofs / f"{row['id']}_lemma.svh"
    extra = proofs / f"{row['id']}_miter.svh"
    passes = (["lemma"] if lemma.exists() else []) + ["miter"]
    for kind in passes:
        lines = miter_lines(args, ports, registers, cone, kind)
        if lemma.exists():
            # facts of the design alone: proved on the design in the lemma pass, assumed in the miter
            lines.append(f"`define FACT(x) {'assert' if kind == 'lemma' else 'assume'} (x)")
            lines.append(f'  `include "{lemma}"')
        if kind == "miter" and extra.exists():
            lines.append(f'  `include "{extra}"')
        lines.append("endmodule")
        miter = work / f"{kind}.sv"
        miter.write_text("\n".join(lines) + "\n")
        sources = gold + ([str(gate_file)] if kind == "miter" else []) + [str(miter)]
        (work / f"{kind}.sby").write_text(
            # an undecided proof after half an hour is reported as not proved
            "[options]\nmode prove\ntimeout 1800\n"
            f"depth {args.seq}\n\n"
            f"[engines]\n{args.lemma_engine if kind == 'lemma' and args.lemma_engine else args.engine}\n\n"
            "[script]\n"
            f"read_slang {' '.join(sources)} --top mh_mutant_miter -D SYNTHESIS\n"
            "prep -top mh_mutant_miter\n"
            # a constant table is logic, never a memory whose contents induction leaves free
            "memory_map -rom-only\nopt_clean\n")
        begin = time.time()
        result = subprocess.run(["sby", "-f", f"{kind}.sby"], cwd=work, capture_output=True, text=True)
        status_file = work / kind / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        proved = result.returncode == 0 and status == "PASS"
        what = "facts of the design" if kind == "lemma" else "equivalent"
        print(f"{row['id']}: {what + ' proved' if proved else 'NOT proved (' + status + ')'} on {args.top} "
              f"by k-induction of depth {args.seq} ({time.time() - begin:.0f} s)")
        if not proved:
            print("\n".join(line for line in result.stdout.splitlines() if "summary" in line or "failed" in line
                            or "ERROR" in line)[-3000:])
            return 1
    return 0


def miter_lines(args, ports, registers, cone, kind):
    """The miter module up to its row-specific part; the lemma pass holds the design alone."""
    differs = set(args.differs)
    copies = (("gold", args.top), ("gate", f"{args.top}_mutant")) if kind == "miter" else (("gold", args.top),)
    lines = [f"module mh_mutant_miter ("]
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    lines.append(",\n".join(f"    input logic [{ports[name][1] - 1}:0] {name}" for name in inputs))
    lines.append(");")
    for name in outputs:
        for instance, _ in copies:
            lines.append(f"  logic [{ports[name][1] - 1}:0] {instance}_{name};")
    for instance, module in copies:
        # the cast lets an enumerated port take a plain vector
        connections = [f"      .{name}({{>>{{{name}}}}})" for name in inputs]
        connections += [f"      .{name}({instance}_{name})" for name in outputs]
        # parameters of both copies, such as a reduced size
        overrides = ", ".join(f".{key}({value})" for key, _, value in (item.partition("=") for item in args.param))
        lines.append(f"  {module} {'#(' + overrides + ') ' if overrides else ''}{instance} (\n"
                     + ",\n".join(connections) + "\n  );")
    lines.append("  logic started = 1'b0;")
    lines.append("  always_ff @(posedge i_clk) started <= 1'b1;")
    # with reset, the copies are compared from the cycle after the first reset on
    lines.append("  logic reset_seen = 1'b0;")
    lines.append("  always_ff @(posedge i_clk) if (!i_rst_n) reset_seen <= 1'b1;")
    if args.reset:
        lines.append("  always_comb if (!started) assume (!i_rst_n);")
        lines.append("  always_comb assert (!started || reset_seen);")
    if kind == "lemma":
        return lines
    check = "if (reset_seen) " if args.reset else ""
    # the state outside the fault's forward cone is the same logic with the same inputs, so it is
    # equal in every cycle; the state inside it starts equal and is proved equal
    outside = [name for name in registers if name not in cone and not name.endswith("mem_r")]
    lines.append("  always_comb begin")
    lines += [f"    assume ({hierarchical('gold', name)} == {hierarchical('gate', name)});" for name in outside]
    lines.append("    if (!started) begin")
    lines += [f"      assume ({hierarchical('gold', name)} == {hierarchical('gate', name)});" for name in cone]
    lines.append("    end")
    lines.append("  end")
    lines.append(f"  always_comb {check}begin")
    lines += [f"    assert ({hierarchical('gold', name)} == {hierarchical('gate', name)});"
              for name in cone if name.split(".")[-1] not in differs]
    lines += [f"    assert (gold_{name} == gate_{name});" for name in outputs if name not in args.ignore]
    lines.append("  end")
    return lines


PROVERS = {"eqy": eqy, "induct": induct, "sby": sby}


def prove(args):
    """Rerun the proofs of dv/mutants_equivalent.txt: each line is id, module, prover[:options]
    and the reason; options are no-struct, deep, map-only, seq=N, blacklist=a+b and P=V, and for sby also
    reset, differs=a+b, ignore=a+b, engine=e and lemma-engine=e (words joined by +)."""
    failed = []
    for line in EQUIVALENT.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        row_id, top, how = line.split()[:3]
        if args.ids and row_id not in args.ids:
            continue
        name, _, options = how.partition(":")
        sub = argparse.Namespace(id=row_id, top=top, seq=4, param=[], deep=False, no_struct=False,
                                 map_only=False, blacklist=[], differs=[], ignore=[], engine="smtbmc bitwuzla",
                                 reset=False, lemma_engine=None)
        for option in filter(None, options.split(",")):
            key, _, value = option.partition("=")
            if key == "no-struct":
                sub.no_struct = True
            elif key == "deep":
                sub.deep = True
            elif key == "map-only":
                sub.map_only = True
            elif key == "seq":
                sub.seq = int(value)
            elif key == "blacklist":
                sub.blacklist += value.split("+")
            elif key == "reset":
                sub.reset = True
            elif key == "differs":
                sub.differs += value.split("+")
            elif key == "ignore":
                sub.ignore += value.split("+")
            elif key == "engine":
                sub.engine = value.replace("+", " ")
            elif key == "lemma-engine":
                sub.lemma_engine = value.replace("+", " ")
            else:
                sub.param.append(option)
        if name not in PROVERS:
            print(f"{row_id}: unknown prover {name}")
            failed.append(row_id)
            continue
        if PROVERS[name](sub) != 0:
            failed.append(row_id)
    if failed:
        print(f"not proved: {' '.join(failed)}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("unit")
    d.add_argument("count", type=int)
    d.add_argument("test")
    d.add_argument("--control", action="store_true")
    d.add_argument("--seed", default="mohair")
    c = sub.add_parser("choose")
    c.add_argument("file")
    c.add_argument("line", type=int)
    c.add_argument("old_op")
    c.add_argument("new_op")
    c.add_argument("test")
    c.add_argument("target")
    c.add_argument("--control", action="store_true")
    c.add_argument("--nth", type=int, default=1, help="which occurrence of the operator")
    sub.add_parser("prune")
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    r.add_argument("-j", type=int, default=2)
    r.add_argument("--single", action="store_true", help="one copy and one build per row")
    q = sub.add_parser("eqy")
    q.add_argument("id")
    q.add_argument("top")
    i = sub.add_parser("induct")
    i.add_argument("id")
    i.add_argument("top")
    i.add_argument("--seq", type=int, default=4)
    i.add_argument("--param", action="append", default=[], help="NAME=VALUE for the top module")
    i.add_argument("--deep", action="store_true", help="elaborate the submodules too")
    i.add_argument("--map-only", action="store_true",
                   help="memories mapped to flip-flops without merging their output registers")
    i.add_argument("--blacklist", action="append", default=[], help="internal signal left unpaired")
    i.add_argument("--no-struct", action="store_true",
                   help="no structural merging, which pairs cells whose inputs differ by the fault")
    m = sub.add_parser("sby")
    m.add_argument("id")
    m.add_argument("top")
    m.add_argument("--seq", type=int, default=4, help="k-induction depth")
    m.add_argument("--engine", default="smtbmc bitwuzla")
    m.add_argument("--lemma-engine", help="engine of the lemma pass, when not that of the miter")
    m.add_argument("--differs", action="append", default=[], help="register left out of the state equality")
    m.add_argument("--ignore", action="append", default=[], help="output left out of the comparison")
    m.add_argument("--param", action="append", default=[], help="NAME=VALUE for the top module")
    m.add_argument("--reset", action="store_true", help="compare from the cycle after the first reset")
    v = sub.add_parser("prove")
    v.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "prove":
        return prove(args)
    if args.command == "induct":
        return induct(args)
    if args.command == "eqy":
        return eqy(args)
    if args.command == "sby":
        return sby(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "choose":
        choose(args)
        return 0
    if args.command == "prune":
        prune(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
