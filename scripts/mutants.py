#!/usr/bin/env python3

import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = ROOT / "build/mutants"
SEED = "sanxenxo-mutants-1"
COLUMNS = "id file line unit class operator old new test waiver".split()
RUN_TIMEOUT = 600
CONTROL = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case)\b|(\b|\.)\w*(valid|ready|take|push|pop|state|count|"
                     r"full|empty|busy|done|last|grant|fire|credit|ptr|head|tail|free|drain)\w*\s*(<?=|\()")
SKIP = re.compile(r"^\s*(//|$|input|output|logic|localparam|parameter|typedef|module|endmodule|"
                  r"function|endfunction|always|initial|for\b|generate|import|assert|cover|assume|"
                  r"`|\)|\.\w+\s*\(\s*\w+\s*\)\s*,?$)|\bunused\w*\s*=|\bbegin\s*:\s*g_")
OPERATORS = {
    "eq": (r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "logic": (r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "bitwise": (r"(?<=[\w)\]] )[&|](?= [\w(~!])", {"&": "|", "|": "&"}),
    "relation": (r"(?<=[\w)\]] )(<=|>=|<|>)(?= [\w(])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "arith": (r"(?<=[\w)\]] )[+-](?= [\w(])", {"+": "-", "-": "+"}),
    "shift": (r"<<|>>", {"<<": ">>", ">>": "<<"}),
    "not": (r"!(?!=)|~(?![&|^])", None),
    "const": (r"1'b[01]|'[01]\b", None),
    "literal": (r"(?<![\w'.\[:])\d+(?![\w'.\]:])(?!\)+')", None),
    "ternary": (r"\? ([^:?]+) : ([^;:?]+)(?=;)", None),
    "negate": (r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$", None),
}


# DRAW

def sites(code):
    """Every (operator, new line) that one fault on this line can give."""
    found = []
    target = re.match(r"\s*(assign\s+)?[\w.\[\]:+\-' ]+?\s*<?=(?!=)\s*", code)
    start = target.end() if target and not re.match(r"\s*(if|else|end|case)\b", code) else 0
    for name, (pattern, table) in OPERATORS.items():
        for m in re.finditer(pattern, code):
            if m.start() < start and name != "negate":
                continue
            if name == "ternary":
                new = f"? {m.group(2)} : {m.group(1)}"
            elif name == "negate":
                new = f"{m.group(1)}(!({m.group(2)})){m.group(3) or ''}"
            elif name == "not":
                new = ""
            elif name == "const":
                new = m.group()[:-1] + ("1" if m.group().endswith("0") else "0")
            elif name == "literal":
                new = str(int(m.group()) + 1)
            else:
                new = table[m.group()]
            found.append((name, code[:m.start()] + new + code[m.end():]))
    return [(name, new) for name, new in found if new.strip() != code.strip()]


def scan(path):
    """(line, text, class, sites) of every line with logic a fault can change."""
    skip = 0  # depth inside `ifdef SYNTHESIS, initial and reset blocks
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0].rstrip()
        if skip or re.match(r"\s*(`ifn?def SYNTHESIS|initial\b|if \(!rst_n\))", code):
            for token in re.findall(r"\bbegin\b|\bend\b|`ifn?def\b|`endif\b", code):
                skip += 1 if token in ("begin", "`ifdef", "`ifndef") else -1
                if not skip:
                    break
            continue
        found = [] if SKIP.search(code) else sites(code)
        if found:
            yield number, text, "control" if CONTROL.search(code) else "datapath", found


def changed(path, since):
    """Line numbers of the file that were added or changed after commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    lines = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(m.group(1))
        lines.update(range(start, start + int(m.group(2) or 1)))
    return lines


def candidates(units, since=None):
    rows = []
    for path in sorted(ROOT.glob("rtl/*.sv")) + sorted(ROOT.glob("rtl/common/*.sv")):
        unit = path.stem[3:] if path.parent.name == "common" else path.stem[3:].split("_")[0]
        if path.name not in ("sx_pkg.sv", "sx_nvme.sv") and unit in units:
            keep = changed(path, since) if since else None
            rows += [(path.relative_to(ROOT).as_posix(), number, unit, cls, text, found)
                     for number, text, cls, found in scan(path) if keep is None or number in keep]
    return rows


def draw(args):
    existing = read_table()
    units = args.units.split(",")
    # A unit is drawn once over all its lines. A draw with --since takes only
    # the lines changed after that commit, with a seed of its own.
    if not args.since and {row["unit"] for row in existing} & set(units):
        sys.exit("a unit is drawn once, and later draws only add rows for new units or changed lines")
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [row for row in candidates(units, args.since) if (row[0], str(row[1])) not in taken]
    seed = f"{SEED}:{args.since}" if args.since else SEED
    source = BUILD / "random_source.bin"
    BUILD.mkdir(parents=True, exist_ok=True)
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(1 << 15)))
    listing = "".join(f"{row[0]}:{row[1]}\n" for row in pool)
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                           capture_output=True, check=True).stdout.split()
    pool.sort(key=lambda row: order.index(f"{row[0]}:{row[1]}"))

    # half of the draw is control, the rest datapath, in shuffled order
    control = (args.count + 1) // 2
    picked = [row for row in pool if row[3] == "control"][:control]
    picked += [row for row in pool if row[3] == "datapath"][:args.count - len(picked)]
    number = max([int(row["id"][1:]) for row in existing] + [0])
    with open(TABLE, "a") as out:
        for path, line, unit, cls, text, found in sorted(picked, key=lambda row: row[:2]):
            operator, new = random.Random(f"{SEED}:{path}:{line}").choice(found)
            number += 1
            test = unit if (ROOT / "dv/unit" / unit / "tb.f").exists() else "top:smoke"
            row = [f"m{number:02d}", path, str(line), unit, cls, operator, text.strip(), new.strip(), test, ""]
            out.write("\t".join(row) + "\n")
            print("\t".join(row[:6]))


def pick(args):
    """A row chosen by hand on one line, with the same candidate rules and faults as a draw."""
    existing = read_table()
    name, line = args.place.rsplit(":", 1)
    path = ROOT / name
    if (name, line) in {(row["file"], row["line"]) for row in existing}:
        sys.exit(f"{args.place} already has a row")
    found = [(number, text, cls, sites) for number, text, cls, sites in scan(path) if number == int(line)]
    if not found:
        sys.exit(f"{args.place} holds no line a fault can change")
    _, text, cls, sites = found[0]
    faults = [new for operator, new in sites if operator == args.operator]
    if args.site >= len(faults):
        sys.exit(f"{args.place} has {len(faults)} {args.operator} faults")
    unit = path.stem[3:] if path.parent.name == "common" else path.stem[3:].split("_")[0]
    number = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    row = [f"m{number:02d}", name, line, unit, cls, args.operator, text.strip(), faults[args.site].strip(), args.test, ""]
    with open(TABLE, "a") as out:
        out.write("\t".join(row) + "\n")
    print("\t".join(row[:6]))


# RUN

def read_table():
    lines = TABLE.read_text().splitlines()
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith(("#", "id\t"))]


def folder(name):
    dest = BUILD / name
    shutil.rmtree(dest, ignore_errors=True)
    dest.mkdir(parents=True)
    return dest


def prepare(name, row):
    """Copy the tree and put the row's fault in. Returns the folder and a note."""
    dest = folder(name)
    for part in ("rtl", "dv", "syn", "scripts"):
        shutil.copytree(ROOT / part, dest / part)
    path = dest / row["file"]
    lines = path.read_text().split("\n")
    line = int(row["line"])
    note = ""
    if line > len(lines) or lines[line - 1].strip() != row["old"]:
        same = [i for i, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(same) > 1:
            drawable = {number for number, _, _, _ in scan(path)}
            same = [i for i in same if i in drawable]
        if len(same) > 1:
            # Lines drift by the edits above them, so the nearest copy is the drawn line
            distance = sorted(abs(i - line) for i in same)
            if distance[0] != distance[1]:
                same = [i for i in same if abs(i - line) == distance[0]]
        if len(same) != 1:
            return dest, None
        line = same[0]
        note = f" (moved to line {line})"
    text = lines[line - 1]
    lines[line - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return dest, note


def timed(label, command):
    """The command under a job slot of the calling make, its times appended to TIME_LOG when that is set."""
    if os.environ.get("TIME_LOG"):
        command = ["/usr/bin/time", "-a", "-o", os.environ["TIME_LOG"], "-f", f"{label} %e %U %S"] + command
    return [str(ROOT / "scripts/slot")] + command


def simulate(dest, test, tree):
    """'pass', 'fail', 'build error' or 'timeout' of the test, built in tree and run in dest.

    The build is the one of make test, with coverage, in the same place under
    build/. The baseline uses the tree itself, so make test and make mutants
    share one build, and a copy builds the same C++ files, so ccache serves
    every file the fault leaves alone."""
    log = open(dest / "run.log", "w")
    if test.startswith("top:"):
        command = ["make", "-C", "dv/tb", f"BUILD={tree / 'build/tb'}", "COVERAGE=1", str(tree / "build/tb/tb/Vtb_top")]
        binary, name = tree / "build/tb/tb/Vtb_top", test[4:]
        runs = [["+test=" + name, "+seed=1", "+verilator+rand+reset+2"]]
        passed = rf"^PASS {name} 1$"
    else:
        # unit or unit.boot, as run_tests.sh names the two builds
        unit = test.removesuffix(".boot")
        command = ["scripts/run_tests.sh", "--build", test]
        binary = tree / ("build/unit_boot" if test.endswith(".boot") else "build/unit") / unit / "Vtb"
        seeds = ROOT / "dv/unit" / unit / "seeds"
        seeds = re.findall(r"^\s*(\d+)", seeds.read_text(), re.M) if seeds.exists() else ["1", "2"]
        runs = [["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] for seed in seeds]
        passed = r"^TEST PASSED"
    build = subprocess.run(timed(f"build mutants/{dest.name}", command), cwd=tree, stdout=log,
                           stderr=subprocess.STDOUT, env=dict(os.environ, COVERAGE="1"))
    if build.returncode or not binary.exists():
        return "build error"
    for plusargs in runs:
        try:
            result = subprocess.run(timed(f"run mutants/{dest.name}", [str(binary)] + plusargs), cwd=dest,
                                    capture_output=True, text=True, errors="replace", timeout=RUN_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "timeout"
        log.write(result.stdout + result.stderr)
        output = result.stdout + result.stderr
        if result.returncode < 0 or result.returncode > 128:
            return "crash"
        if result.returncode or re.search(r"%Error|%Fatal|Assertion failed|TEST FAILED", output) or \
                not re.search(passed, output, re.M):
            return "fail"
    return "pass"


def equivalent(dest, row):
    """eqy on the mutated module against the original, on the synthesis view."""
    module = re.search(r"^module\s+(\w+)", (dest / row["file"]).read_text(), re.M).group(1)
    files = [name for name in (ROOT / "rtl/sx_nvme_client.f").read_text().split() if name.endswith(".sv")]
    sections = [f"[{side}]\nread_verilog -lib {ROOT / 'syn/macros_bb.v'}\nread_slang -D SYNTHESIS "
                f"{' '.join(str(tree / name) for name in files)} --top {module}\nprep -top {module}\n"
                for side, tree in (("gold", ROOT), ("gate", dest))]
    (dest / "check.eqy").write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    with open(dest / "eqy.log", "w") as log:
        rc = subprocess.run(timed(f"eqy mutants/{dest.name}", ["eqy", "-f", "check.eqy"]), cwd=dest, stdout=log, stderr=subprocess.STDOUT).returncode
    return rc == 0 and "Successfully proved designs equivalent" in (dest / "eqy.log").read_text()


def judge(row, baseline):
    tag = f"{row['id']} {row['unit']} {row['class']} {row['test']}"
    if baseline != "pass":
        return False, f"FAIL {tag}: unmutated test gives {baseline}"
    dest, note = prepare(row["id"], row)
    if note is None:
        return False, f"FAIL {tag}: line gone, so the row leaves the table with that reason"
    outcome = simulate(dest, row["test"], dest)
    if outcome == "fail":
        return True, f"PASS {tag}: killed{note}"
    if outcome == "pass" and row["waiver"].startswith("equivalent"):
        if equivalent(dest, row):
            return True, f"PASS {tag}: survived, proved equivalent by eqy{note}"
        return False, f"FAIL {tag}: survived, eqy found no proof{note}"
    if outcome == "pass" and row["waiver"]:
        return True, f"PASS {tag}: survived, waived ({row['waiver']}){note}"
    return False, f"FAIL {tag}: {'survived' if outcome == 'pass' else outcome}{note}"


def run(args):
    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    waived = [row for row in read_table() if row["waiver"] and not row["waiver"].startswith("equivalent")]
    if len(waived) > 2 or not rows:
        sys.exit("more than two waived rows" if rows else "no rows to run")
    jobs = int(os.environ.get("JOBS", "2"))
    # Baselines go first in the queue, so no row waits on one that has not started.
    with concurrent.futures.ThreadPoolExecutor(max(1, jobs)) as pool:
        baseline = {test: pool.submit(lambda test: simulate(folder("base_" + test.replace(":", "_")), test, ROOT),
                                      test) for test in sorted({row["test"] for row in rows})}
        futures = [pool.submit(lambda row: judge(row, baseline[row["test"]].result()), row) for row in rows]
        results = [future.result() for future in futures]
    for killed, line in results:
        print(line)
    failed = sum(not killed for killed, _ in results)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Draw or pick one-line RTL faults into a table, or run them on copies.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--since", help="draw only lines added or changed after this commit")
    pick_parser = commands.add_parser("pick")
    pick_parser.add_argument("place", help="file:line")
    pick_parser.add_argument("operator", choices=OPERATORS)
    pick_parser.add_argument("--site", type=int, default=0, help="which fault of that operator on the line, from 0")
    pick_parser.add_argument("--test", required=True)
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    return {"draw": draw, "pick": pick, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
