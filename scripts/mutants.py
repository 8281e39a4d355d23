#!/usr/bin/env python3
"""Deliberate one-line RTL faults (test bugs), drawn with shuf and run on copies.

draw: python3 scripts/mutants.py draw <unit> <count> <test> [--control]
run:  python3 scripts/mutants.py run [id ...]
"""
import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
EQUIVALENT = ROOT / "dv" / "mutants_equivalent.txt"
FIELDS = ["id", "kind", "file", "line", "old", "new", "test"]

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
            if any(old in line.split("//")[0] for old, _ in OPERATORS):
                lines.append(f"{path}:{number}")
    return lines


def read_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t")]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the design, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.unit) if tuple(c.split(":")) not in taken]
    seed_source = subprocess.run(["bash", "-c", f"yes {args.seed} | head -c 65536"], capture_output=True).stdout
    seed_file = ROOT / "build" / "mutant_seed"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(seed_source)
    drawn = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={seed_file}"],
                           input="\n".join(pool), capture_output=True, text=True, check=True).stdout.split()
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for index, entry in enumerate(drawn):
        path, number = entry.split(":")
        line = (ROOT / path).read_text().splitlines()[int(number) - 1]
        code = line.split("//")[0]
        for step in range(len(OPERATORS)):
            old_op, new_op = OPERATORS[(next_id + index + step) % len(OPERATORS)]
            if old_op in code:
                new_line = code.replace(old_op, new_op, 1)
                if old_op == "!":
                    if "!=" in code:
                        continue
                    new_line = code.replace("!", "", 1)
                rows.append({"id": str(next_id + index), "kind": "control" if args.control else "datapath",
                             "file": path, "line": number, "old": code.strip(), "new": new_line.strip(),
                             "test": args.test})
                break
    write_table(rows)
    print(f"{len(drawn)} rows drawn into {TABLE.relative_to(ROOT)}")


def equivalent_rows():
    """Rows proved equivalent with eqy: id -> module the proof ran on."""
    proofs = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                row_id, top = line.split()[:2]
                proofs[row_id] = top
    return proofs


def apply_row(lines, row):
    """The file's lines with the row's fault applied, or None when its line is gone.

    A line that moved since the draw is followed when its text is still unique."""
    number = int(row["line"]) - 1
    if number >= len(lines) or row["old"] not in lines[number]:
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    lines = list(lines)
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    return lines


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]
    proofs = equivalent_rows()
    for row in selected:
        if row["id"] in proofs:
            print(f"{row['id']:>3} equivalent      {row['file']}:{row['line']}  proved on {proofs[row['id']]} "
                  f"by: python3 scripts/mutants.py eqy {row['id']} {proofs[row['id']]}", flush=True)
    selected = [row for row in selected if row["id"] not in proofs]
    counts = {"killed": 0, "SURVIVED": 0, "does not build": 0, "stale": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.j) as pool:
        for verdict in pool.map(run_one, selected):
            counts[verdict] += 1
    print(f"mutants: {counts['killed']} killed, {counts['SURVIVED']} survived, "
          f"{counts['does not build']} not built, {counts['stale']} stale, "
          f"{len([row for row in rows if row['id'] in proofs])} proved equivalent")
    return 1 if counts["SURVIVED"] or counts["does not build"] or counts["stale"] else 0


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ["rtl", "dv", "sw", "Makefile"]:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item)
        elif source.exists():
            shutil.copy(source, work / item)
    target = work / row["file"]
    lines = apply_row(target.read_text().splitlines(keepends=True), row)
    if lines is None:
        print(f"{row['id']}: line gone since the draw, row stale", flush=True)
        return "stale"
    target.write_text("".join(lines))
    test = row["test"]
    kind, _, name = test.partition("/")
    command = ["make", "-s", kind, f"T={name}"]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    binary = list((work / "build" / kind / name / "obj").glob("V*"))
    if not binary:
        verdict = "does not build"
    elif result.returncode != 0:
        verdict = "killed"
    else:
        verdict = "SURVIVED"
    print(f"{row['id']:>3} {verdict:15s} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}  [{test}]",
          flush=True)
    if verdict == "does not build":
        print(result.stdout[-2000:], result.stderr[-2000:])
    shutil.rmtree(work, ignore_errors=True)
    return verdict


def eqy(args):
    """Prove a surviving row equivalent to the design with eqy, on the module that holds it."""
    row = next(row for row in read_table() if row["id"] == args.id)
    work = ROOT / "build" / "eqy" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    lines = apply_row((ROOT / row["file"]).read_text().splitlines(keepends=True), row)
    if lines is None:
        print(f"{row['id']}: line gone since the draw")
        return 1
    gate_file = work / pathlib.Path(row["file"]).name
    gate_file.write_text("".join(lines))
    sources = file_list("rtl/mh.f")
    gold = [str(ROOT / name) for name in sources]
    gate = [str(gate_file) if name == row["file"] else str(ROOT / name) for name in sources]
    config = work / "mutant.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang {' '.join(gold)} --top {args.top} -D SYNTHESIS\n"
        f"prep -top {args.top}\n\n"
        "[gate]\n"
        f"read_slang {' '.join(gate)} --top {args.top} -D SYNTHESIS\n"
        f"prep -top {args.top}\n\n"
        "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc bitwuzla\n")
    result = subprocess.run(["eqy", "-f", str(config)], cwd=work, capture_output=True, text=True)
    proved = "Successfully proved designs equivalent" in result.stdout
    print(f"{row['id']}: {'proved equivalent' if proved else 'NOT proved'} on {args.top}")
    return 0 if proved else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("unit")
    d.add_argument("count", type=int)
    d.add_argument("test")
    d.add_argument("--control", action="store_true")
    d.add_argument("--seed", default="mohair")
    r = sub.add_parser("run")
    r.add_argument("ids", nargs="*")
    r.add_argument("-j", type=int, default=2)
    q = sub.add_parser("eqy")
    q.add_argument("id")
    q.add_argument("top")
    args = parser.parse_args()
    if args.command == "eqy":
        return eqy(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
