#!/usr/bin/env python3

import argparse
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = ROOT / "build/mutants"
SEED = "sanxenxo-mutants-1"
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py\n"
          "# applies to a copy of the tree under build/mutants, never to rtl/ itself.\n")
SKIP_FILES = {"sx_pkg.sv", "sx_nvme.sv"}
# Catching tests of units without a testbench of their own
TESTS = {"ram_1p": "buf", "ram_1r1w": "prp", "ctl": "top:reset_mid", "irq": "top:masked_fill"}
TOP_DEFAULT = "top:smoke"
CONTROL_WORDS = set("valid ready take push pop state st count cnt full empty busy done last grant "
                    "req ack move stall idle flush clear en enable fire credit credits ptr head "
                    "tail phase pending live start hold wait free alloc abort drain".split())
DECL = re.compile(r"^(input|output|inout|logic|bit|wire|reg|int|integer|genvar|localparam|"
                  r"parameter|typedef|function|task|import|module|endmodule|package|struct|"
                  r"enum|automatic|always\w*|initial|for|assert|assume|cover|generate|"
                  r"endgenerate|endfunction)\b")
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign",
             "unique", "--x-initial", "unique", "-j", "2", "-CFLAGS", "-O1"]
RUN_TIMEOUT = 600


# LINE SCANNER

def mask_text(code):
    """Blank string literals so that no operator is found inside them."""
    return re.sub(r'"[^"]*"', lambda m: " " * len(m.group()), code)


def depth_walk(text, start, end, depth=0):
    """Yield (index, depth before the character) over text[start:end]."""
    for i in range(start, end):
        yield i, depth
        if text[i] in "([{":
            depth += 1
        elif text[i] in ")]}":
            depth -= 1


def region_to(text, start, stop, depth=0):
    """End of a region at its closing bracket (stop=")") or at ';', and the depth there."""
    level = 1 if stop == ")" else 0
    for i, d in depth_walk(text, start, len(text), depth):
        if text[i] == stop and d == level:
            return i, None
    last = depth + sum(1 if c in "([{" else -1 if c in ")]}" else 0 for c in text[start:])
    return len(text), last


def assignment_op(text, start):
    """Index after the first '=' or '<=' at depth 0, or None."""
    for i, d in depth_walk(text, start, len(text)):
        if d or text[i] != "=":
            continue
        if text[i - 1] in "=!>" or text[i + 1:i + 2] == "=":
            continue
        return i + 1
    return None


def names_of(path):
    """Single-bit and enum signals, which count as control, and struct signals."""
    names = {"control": set(), "struct": set()}
    for line in path.read_text().splitlines():
        code = line.split("//")[0]
        for kind, pattern in (("control", r"\b(?:logic|bit|\w+_e)\s+([A-Za-z_]\w*)"),
                              ("struct", r"\b\w+_t\s+([A-Za-z_]\w*)")):
            names[kind].update(m.group(1) for m in re.finditer(pattern, code))
    return names


def is_control_name(name, names):
    parts = re.split(r"[\[\s]", name.strip())[0].split(".")
    if len(parts) == 1 and parts[0] in names["struct"]:
        return False
    words = set(parts[-1].split("_"))
    return bool(words & CONTROL_WORDS) or len(parts) == 1 and parts[0] in names["control"]


def is_condition(expression):
    """True for a boolean right-hand side such as a && b or x == y."""
    if "?" in expression:
        return False
    flat = re.sub(r"\([^()]*\)", "()", expression)
    return bool(re.search(r"&&|\|\||[=!]=|[<>]=?", flat.replace("<<", "").replace(">>", "")))


def scan(path):
    """Yield (line number, text, spans, class) for every line with logic on it."""
    names = names_of(path)
    lines = path.read_text().splitlines()
    skip = []  # macro, directive and left-out flag of every open `ifdef
    header = False
    initial_depth = 0
    case_depth = 0
    reset_depth = 0
    cont = None  # (stop, depth, class) of a statement running onto the next line

    for number, raw in enumerate(lines, 1):
        code = mask_text(raw.split("//")[0])
        word = code.strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", word)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                skip.append([macro, kind, macro == "SYNTHESIS"])
            elif kind == "else" and skip:
                skip[-1][2] = skip[-1][0] == "SYNTHESIS" and skip[-1][1] == "ifndef"
            elif kind == "endif" and skip:
                skip.pop()
            continue
        if any(entry[2] for entry in skip) or not word:
            continue

        # module header and initial blocks
        if re.match(r"module\b", word):
            header = True
        if header:
            if word.endswith(");"):
                header = False
            continue
        if initial_depth or re.match(r"initial\b", word):
            initial_depth += len(re.findall(r"\bbegin\b", code))
            initial_depth -= len(re.findall(r"\bend\b", code))
            continue

        # reset branches
        if reset_depth:
            if re.match(r"end\b", word) and reset_depth == 1:
                reset_depth = 0
            else:
                reset_depth += len(re.findall(r"\bbegin\b", code))
                reset_depth -= len(re.findall(r"\bend\b", code))
                continue
        if re.match(r"(end\s+else\s+)?if\s*\(\s*[!~]\s*rst_n\s*\)\s*begin\b", word):
            reset_depth = 1
            continue

        spans = []
        if cont:
            stop, depth, cls = cont
            end, open_depth = region_to(code, 0, stop, depth)
            spans.append((0, end))
            cont = None if open_depth is None else (stop, open_depth, cls)
            if spans and code[:end].strip():
                yield number, raw, spans, cls
            continue

        if re.search(r"\bcase[xz]?\b", code):
            case_depth += 1
        if re.search(r"\bendcase\b", code):
            case_depth -= 1
            continue
        stripped = re.sub(r"^\s*(end\b\s*)?(else\b\s*)?", "", code)
        offset = len(code) - len(stripped)
        if DECL.match(stripped) or re.search(r"\bbegin\s*:\s*g_", code):
            continue
        if re.search(r"\bunused\w*\s*=", code):
            continue

        cls = "datapath"
        m = re.match(r"(if|(?:unique\s+|priority\s+)?case[xz]?|while)\s*\(", stripped)
        if m:
            start = offset + m.end()
            end, open_depth = region_to(code, start, ")", 1)
            spans.append((start, end))
            cls = "control"
            if open_depth is not None:
                cont = (")", open_depth, cls)
            else:
                rest = code[end + 1:]
                op = assignment_op(code, end + 1) if re.search(r"[^<>=!]=", rest) else None
                if op:
                    stop, _ = region_to(code, op, ";")
                    spans.append((op, stop))
        elif stripped.startswith("."):
            port = re.match(r"\.(\w+)\s*\(", stripped)
            if not port or port.group(1).upper() == port.group(1):
                continue
            start = offset + port.end()
            end, open_depth = region_to(code, start, ")", 1)
            spans.append((start, end))
            cls = "control" if is_control_name(port.group(1), names) else "datapath"
            if open_depth is not None:
                cont = (")", open_depth, cls)
        elif stripped.startswith("return"):
            start = offset + len("return")
            end, open_depth = region_to(code, start, ";")
            spans.append((start, end))
            if open_depth is not None:
                cont = (";", open_depth, cls)
        else:
            label = None
            if case_depth and not re.match(r"(assign\b|default\b)", stripped):
                label = re.match(r"([^:?=]+?)\s*:(?!:)", stripped)
            if label and "=" not in label.group(1):
                spans.append((offset, offset + label.end(1)))
                cls = "control"
                stripped = stripped[label.end():]
                offset = len(code) - len(stripped)
            elif re.match(r"default\s*:", stripped):
                stripped = re.sub(r"^default\s*:", "", stripped)
                offset = len(code) - len(stripped)
            target = re.sub(r"^\s*assign\s+", "", stripped)
            op = assignment_op(code, len(code) - len(target))
            if op:
                lhs = code[len(code) - len(target):op].rstrip("<=").strip()
                if not spans:
                    cls = "control" if is_control_name(lhs, names) or \
                        is_condition(code[op:]) else "datapath"
                end, open_depth = region_to(code, op, ";")
                spans.append((op, end))
                if open_depth is not None:
                    cont = (";", open_depth, cls)
        if spans:
            yield number, raw, spans, cls


# OPERATORS
# Each finder returns (start, end, replacement) sites in one code line.

def operand_before(code, i):
    j = i - 1
    while j >= 0 and code[j] == " ":
        j -= 1
    return j >= 0 and (code[j].isalnum() or code[j] in "_)]}'")


def constant_mask(code):
    """Characters of part-select bounds and cast widths, which are left alone."""
    mask = [False] * len(code)
    stack = []
    for i, ch in enumerate(code):
        if ch in "([{":
            stack.append(i)
        elif ch in ")]}" and stack:
            start = stack.pop()
            inner = code[start + 1:i]
            select = ch == "]" and re.search(r"[^+\-]:|\+:|-:", inner)
            cast = ch == ")" and code[i + 1:i + 2] == "'"
            if select or cast:
                for k in range(start, i + 1):
                    mask[k] = True
    return mask


def swap(pattern, table, binary=False):
    def find(code):
        sites = []
        for m in re.finditer(pattern, code):
            if binary and not operand_before(code, m.start()):
                continue
            sites.append((m.start(), m.end(), table[m.group()]))
        return sites
    return find


def find_not(code):
    return [(m.start(), m.end(), "") for m in re.finditer(r"!(?!=)|~(?![&|^])", code)]


def find_const(code):
    sites = [(m.start(1), m.end(1), "1" if m.group(1) == "0" else "0")
             for m in re.finditer(r"\b1'b([01])\b", code)]
    sites += [(m.start(1), m.end(1), "1" if m.group(1) == "0" else "0")
              for m in re.finditer(r"(?<![\w'])'([01])(?!\w)", code)]
    return sites


def find_literal(code):
    sites = []
    for m in re.finditer(r"\b(\d+)'([dhb])([0-9a-fA-F_]+)\b", code):
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        if base == "b" and width == 1:
            continue
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = int(digits, radix) + 1
        if value >= 1 << width:
            value -= 2
        text = {"d": str(value), "h": format(value, "X"), "b": format(value, "b")}[base]
        if base != "d":
            text = text.rjust(len(digits), "0")
        sites.append((m.start(3), m.end(3), text))
    for m in re.finditer(r"(?<![\w'.$])(\d+)(?![\w'.])", code):
        sites.append((m.start(1), m.end(1), str(int(m.group(1)) + 1)))
    return sites


def find_ternary(code):
    q = code.find("?")
    if q < 0:
        return []
    nest, depth, colon = 0, 0, None
    for i in range(q + 1, len(code)):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
            if depth < 0:
                return []
        elif depth == 0 and ch == "?":
            nest += 1
        elif depth == 0 and ch == ":":
            if nest == 0:
                colon = i
                break
            nest -= 1
    if colon is None:
        return []
    depth, end = 0, None
    for i in range(colon + 1, len(code)):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        if depth < 0 or (depth == 0 and ch in ",;"):
            end = i
            break
    tail = code.rstrip()
    if end is None and depth == 0 and tail and (tail[-1].isalnum() or tail[-1] in "_)]}'"):
        end = len(tail)
    if end is None:
        return []
    first, second = code[q + 1:colon].strip(), code[colon + 1:end].strip()
    if not first or not second or first == second:
        return []
    return [(q, end, f"? {second} : {first}")]


def find_negate(code):
    m = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*\()", code)
    if not m:
        return []
    end, open_depth = region_to(code, m.end(), ")", 1)
    condition = code[m.end():end]
    if open_depth is not None or condition.lstrip().startswith("!"):
        return []
    return [(m.end(), end, f"!({condition})")]


OPERATORS = [
    ("eq", swap(r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("logic", swap(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("bitwise", swap(r"(?<![&|^~])[&|](?![&|])", {"&": "|", "|": "&"}, binary=True)),
    ("relation", swap(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=",
                                                            ">=": ">"})),
    ("arith", swap(r"(?<![+\-])[+\-](?![+\-:=])", {"+": "-", "-": "+"}, binary=True)),
    ("shift", swap(r"(?<![<>])(<<|>>)(?![<>=])", {"<<": ">>", ">>": "<<"})),
    ("not", find_not),
    ("const", find_const),
    ("literal", find_literal),
    ("ternary", find_ternary),
    ("negate", find_negate),
]


def mutations(raw, spans):
    """Operator name to its sites inside the spans of one line."""
    code = mask_text(raw.split("//")[0])
    fixed = constant_mask(code)
    found = {}
    for name, finder in OPERATORS:
        sites = [s for s in finder(code)
                 if any(a <= s[0] and s[1] <= b or name == "negate" and a <= s[0] <= b
                        for a, b in spans) and not fixed[s[0]]]
        if sites:
            found[name] = sites
    return found


# DRAW

def unit_of(path):
    stem = path.stem[3:]
    return stem if path.parent.name == "common" else stem.split("_")[0]


def test_of(unit):
    if unit in TESTS:
        return TESTS[unit]
    return unit if (ROOT / "dv/unit" / unit / "tb.f").exists() else TOP_DEFAULT


def candidates():
    rows = []
    files = sorted((ROOT / "rtl").glob("*.sv")) + sorted((ROOT / "rtl/common").glob("*.sv"))
    for path in files:
        if path.name in SKIP_FILES:
            continue
        for number, raw, spans, cls in scan(path):
            found = mutations(raw, spans)
            if found:
                rows.append((path.relative_to(ROOT).as_posix(), number, unit_of(path), cls, raw,
                             found))
    return rows


def random_source(name):
    """A fixed byte stream for shuf, SHA-256 of the seed and a counter."""
    BUILD.mkdir(parents=True, exist_ok=True)
    path = BUILD / name
    with open(path, "wb") as out:
        for block in range(1 << 15):
            out.write(hashlib.sha256(f"{SEED}:{block}".encode()).digest())
    return path


def shares(counts, total):
    """Largest remainder split of total in proportion to counts."""
    whole = sum(counts.values())
    exact = {u: total * c / whole for u, c in counts.items()}
    share = {u: int(x) for u, x in exact.items()}
    order = sorted(counts, key=lambda u: (share[u] - exact[u], u))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return share


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def draw(args):
    table = Path(args.table)
    existing = read_table(table)
    drawn_units = {row["unit"] for row in existing}
    pool = candidates()
    units = sorted({row[2] for row in pool})
    if args.units:
        units = args.units.split(",")
    if existing and not args.units:
        sys.exit("the table exists: a later draw only adds rows, so name new units with --units")
    if drawn_units & set(units):
        sys.exit("already drawn: " + ",".join(sorted(drawn_units & set(units))))
    pool = [row for row in pool if row[2] in units]

    # shuffle every candidate once
    listing = "".join(f"{row[0]}:{row[1]}\n" for row in pool)
    source = random_source("random_source.bin")
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                           capture_output=True, check=True).stdout.split()
    position = {line: i for i, line in enumerate(order)}
    pool.sort(key=lambda row: position[f"{row[0]}:{row[1]}"])

    # quotas per unit and class
    counts = {}
    for row in pool:
        counts[row[2]] = counts.get(row[2], 0) + 1
    share = shares(counts, args.count)
    odd = []
    for row in pool:
        if share[row[2]] % 2 and row[2] not in odd:
            odd.append(row[2])
    quota = {}
    for unit in counts:
        control = share[unit] // 2 + (unit in odd[:len(odd) // 2])
        quota[unit, "control"] = control
        quota[unit, "datapath"] = share[unit] - control
    for unit in counts:
        for cls, other in (("control", "datapath"), ("datapath", "control")):
            have = sum(1 for r in pool if r[2] == unit and r[3] == cls)
            if have < quota[unit, cls]:
                quota[unit, other] += quota[unit, cls] - have
                quota[unit, cls] = have
                print(f"note: {unit} has only {have} {cls} lines")

    picked = []
    for row in pool:
        key = (row[2], row[3])
        if quota[key]:
            quota[key] -= 1
            picked.append(row)
    picked.sort(key=lambda row: (row[0], row[1]))

    # one fault per line
    lines = []
    number = max([int(r["id"][1:]) for r in existing] + [0])
    for path, line, unit, cls, raw, found in picked:
        pick = random.Random(f"{SEED}:{path}:{line}")
        operator = pick.choice(sorted(found))
        start, end, text = pick.choice(found[operator])
        new = raw[:start] + text + raw[end:]
        number += 1
        lines.append([f"m{number:02d}", path, str(line), unit, cls, operator, raw.strip(),
                      new.strip(), test_of(unit), ""])

    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, "a") as out:
        if not existing:
            out.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in lines:
            out.write("\t".join(row) + "\n")
    for row in lines:
        print("\t".join(row[:6]))
    print(f"{len(lines)} rows added to {table}")


# RUN

def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / name, dest / name)
    shutil.copy2(ROOT / "Makefile", dest / "Makefile")


def apply(dest, row):
    """Put the fault in the copy. Returns a note, or None when the line is gone."""
    path = dest / row["file"]
    lines = path.read_text().split("\n")
    line = int(row["line"])
    note = ""
    if not (line <= len(lines) and lines[line - 1].strip() == row["old"]):
        same = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(same) > 1:
            drawable = {number for number, _, _, _ in scan(path)}
            same = [number for number in same if number in drawable]
        if len(same) != 1:
            return None
        note = f" (line moved to {same[0]})"
        line = same[0]
    (dest / "gold").mkdir(exist_ok=True)
    shutil.copy2(path, dest / "gold" / path.name)
    text = lines[line - 1]
    lines[line - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    path.write_text("\n".join(lines))
    return note


def equivalent(dest, row):
    """Prove the mutated module equal to the original with eqy."""
    mutated = dest / row["file"]
    module = re.search(r"^module\s+(\w+)", mutated.read_text(), re.M).group(1)
    listing = (dest / "rtl/sx_nvme_client.f").read_text().split()
    sections = []
    for side in ("gold", "gate"):
        files = [str(dest / "gold" / mutated.name) if side == "gold" and name == row["file"]
                 else str(dest / name) for name in listing if name.endswith(".sv")]
        sections.append(f"[{side}]\nread_verilog -lib {ROOT / 'syn/macros_bb.v'}\n"
                        f"read_slang -D SYNTHESIS {' '.join(files)} --top {module}\n"
                        f"prep -top {module}\n")
    config = dest / "equivalence.eqy"
    config.write_text("\n".join(sections) + "\n[strategy sat]\nuse sat\ndepth 5\n")
    log = dest / "eqy.log"
    try:
        with open(log, "w") as out:
            rc = subprocess.run(["eqy", "-f", config.name], cwd=dest, stdout=out,
                                stderr=subprocess.STDOUT, timeout=1800,
                                env=dict(os.environ, TMPDIR="/tmp")).returncode
    except subprocess.TimeoutExpired:
        return False
    return rc == 0 and "Successfully proved designs equivalent" in log.read_text()


def seeds_of(test):
    path = ROOT / "dv/unit" / test / "seeds"
    if path.exists():
        return re.findall(r"^\s*(\d+)", path.read_text(), re.M)
    return ["1", "2"]


def build(dest, test):
    log = dest / "build.log"
    with open(log, "w") as out:
        if test.startswith("top:"):
            target = dest / "build/tb/Vtb_top"
            command = ["make", "-C", str(dest / "dv/tb"), f"BUILD={dest / 'build'}", str(target)]
        else:
            target = dest / "obj/Vtb"
            command = VERILATOR + ["--top-module", f"tb_{test}", "-f", f"dv/unit/{test}/tb.f",
                                   "--Mdir", "obj", "-o", "Vtb"]
        ok = subprocess.run(command, cwd=dest, stdout=out, stderr=subprocess.STDOUT).returncode == 0
    return target if ok and target.exists() else None


def simulate(dest, binary, test):
    """'pass', 'fail', 'crash' or 'timeout' over the test's seeds."""
    if test.startswith("top:"):
        name = test[4:]
        runs = [(["+test=" + name, "+seed=1", "+verilator+rand+reset+2"],
                 re.compile(rf"^PASS {name} 1$", re.M))]
    else:
        runs = [(["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                 re.compile(r"^TEST PASSED", re.M)) for seed in seeds_of(test)]
    for number, (plusargs, passed) in enumerate(runs):
        log = dest / f"run_{number}.log"
        try:
            with open(log, "w") as out:
                rc = subprocess.run([str(binary)] + plusargs, cwd=dest, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=RUN_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
        text = log.read_text(errors="replace")
        failed = re.search(r"%Error|%Fatal|Assertion failed|TEST FAILED", text)
        if rc < 0 or rc > 128:
            return "crash"
        if rc != 0 or failed or not passed.search(text):
            return "fail"
    return "pass"


def run(args):
    rows = read_table(Path(args.table))
    if not rows:
        sys.exit(f"no rows in {args.table}")
    waived = [row for row in rows if row["waiver"] and not row["waiver"].startswith("equivalent")]
    if len(waived) > 2:
        sys.exit("more than two waived rows")
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit("unknown ids: " + " ".join(sorted(unknown)))
        rows = [row for row in rows if row["id"] in args.ids]

    passed = failed = pending = 0
    baseline = {}
    started = time.time()
    for row in rows:
        test = row["test"]
        tag = f"{row['id']} {row['unit']} {row['class']} {test}"
        top = test.startswith("top:")
        missing = not (ROOT / "dv/tb/Makefile").exists() if top else \
            not (ROOT / "dv/unit" / test / "tb.f").exists()
        if (top and not args.top) or missing:
            why = "top-level rows run with --top" if not missing else "its test does not exist yet"
            print(f"PENDING {tag}: not run, {why}")
            pending += 1
            continue

        # the unmutated test must pass first
        if test not in baseline:
            dest = BUILD / ("base_" + test.replace(":", "_"))
            copy_tree(dest)
            binary = build(dest, test)
            baseline[test] = simulate(dest, binary, test) if binary else "build error"
        if baseline[test] != "pass":
            print(f"FAIL {tag}: unmutated test gives {baseline[test]}")
            failed += 1
            continue

        dest = BUILD / row["id"]
        copy_tree(dest)
        note = apply(dest, row)
        binary = build(dest, test) if note is not None else None
        if note is None:
            outcome = "line gone"
        elif binary is None:
            outcome = "build error"
        else:
            result = simulate(dest, binary, test)
            outcome = {"fail": "killed", "pass": "survived"}.get(result, result)
        if outcome == "survived" and row["waiver"].startswith("equivalent"):
            outcome = "equivalent" if equivalent(dest, row) else "survived, eqy found no proof"
        for scratch in ("obj", "build", "equivalence"):
            shutil.rmtree(dest / scratch, ignore_errors=True)
        if outcome == "killed":
            print(f"PASS {tag}: killed{note}")
            passed += 1
        elif outcome == "equivalent":
            print(f"PASS {tag}: survived, proved equivalent by eqy{note}")
            passed += 1
        elif outcome == "survived" and row["waiver"]:
            print(f"PASS {tag}: survived, waived ({row['waiver']})")
            passed += 1
        else:
            print(f"FAIL {tag}: {outcome}{note or ''}")
            failed += 1
        sys.stdout.flush()

    for test in baseline:
        dest = BUILD / ("base_" + test.replace(":", "_"))
        for scratch in ("obj", "build"):
            shutil.rmtree(dest / scratch, ignore_errors=True)
    if pending:
        print(f"{pending} rows not run")
    print(f"run time {time.time() - started:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


def main():
    parser = argparse.ArgumentParser(
        description="Draw one-line RTL faults into a table and run them on copies of the tree.")
    parser.add_argument("--table", default=str(TABLE))
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--top", action="store_true")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
