#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status"]
SEED_STRING = "anahuac-tiadc mutants"
COPY_DIRS = ["rtl", "dv", "include", "scripts", "formal", "doc"]
RESULT_LINE = re.compile(r"^(?:[A-Za-z-]+: *)?(\d+) passed, (\d+) failed")
TEST_DIR = re.compile(r"^dv(/eq)?(/unit/[a-z0-9_]+)?$")

HEADER = """\
# Deliberate test bugs. Each row is one fault that scripts/mutants.py applies
# to a copy of rtl/ under build/mutants/<id>/, never to rtl/ itself, to show
# that the named test catches it. The test column is a make call run in the
# copy (directory, target, variables). Status is pending, killed, survived,
# build error, timeout, error, "equivalent" followed by the reason the fault
# cannot be seen, or "waived" followed by the reason it is left uncaught.
# ready:
"""

# identifier parts that mark a control signal
CONTROL_PARTS = {
    "valid", "tag", "start", "done", "we", "en", "pending", "ready", "sel", "cnt", "count",
    "mode", "apply", "irq", "flag", "rst", "enable", "busy", "phase", "idx", "ptr", "wstart",
    "bypass", "tracking", "freeze", "verdict", "pass", "eligible", "sticky", "psel", "penable",
    "pwrite", "paddr", "pready", "pslverr", "step", "win", "epoch", "swap", "cancel", "reasons",
    "err", "last", "first", "xfer", "setup", "access", "legal", "req", "ack", "hit", "clear",
    "load", "converged", "fsm", "wr", "rd", "issuing", "take", "accept", "gate", "fire",
}
SKIP_LINE = re.compile(
    r"^\s*(//|`|logic\b|wire\b|reg\b|input\b|output\b|localparam\b|parameter\b|"
    r"typedef\b|genvar\b|import\b|for\b|module\b|endmodule\b|function\b|endfunction\b|"
    r"\.|\)|assert\b|assume\b|cover\b|a_\w+\s*:|\$)"
)

# fault operators
SWAPS = [
    ("eq_ne", " == ", " != "),
    ("ne_eq", " != ", " == "),
    ("land_lor", " && ", " || "),
    ("lor_land", " || ", " && "),
    ("and_or", " & ", " | "),
    ("or_and", " | ", " & "),
    ("add_sub", " + ", " - "),
    ("sub_add", " - ", " + "),
    ("lt_le", " < ", " <= "),
    ("gt_ge", " > ", " >= "),
]
OPERATORS = [name for name, _, _ in SWAPS] + ["invert_if", "const_plus_one", "drop_reset"]


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def seed_file():
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / "seed.bin"
    block = SEED_STRING.encode()
    data = bytearray()
    while len(data) < 1 << 20:
        block = hashlib.sha256(block).digest()
        data += block
    path.write_bytes(bytes(data))
    return path


def shuf(items, count, seed):
    if not items:
        return []
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return out.stdout.splitlines()


def matching_paren(text, start):
    depth = 0
    for pos in range(start, len(text)):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos
    return -1


def apply_operator(op, text, in_reset):
    code = code_part(text)
    for name, old, new in SWAPS:
        if op == name:
            if old in code:
                return code.replace(old, new, 1)
            return None
    if op == "invert_if":
        match = re.search(r"\bif \(", code)
        if not match:
            return None
        open_pos = match.end() - 1
        close_pos = matching_paren(code, open_pos)
        if close_pos < 0:
            return None
        return code[: open_pos + 1] + "!(" + code[open_pos + 1 : close_pos] + "))" + code[close_pos + 1 :]
    if op == "const_plus_one":
        for match in re.finditer(r"(?<![\w'\[:])(\d+'[sS]?[dDhHbB])?([0-9a-fA-F_]+)(?![\w'\]:])", code):
            prefix, digits = match.group(1), match.group(2)
            base = 10
            if prefix:
                base = {"d": 10, "h": 16, "b": 2}[prefix[-1].lower()]
            try:
                value = int(digits.replace("_", ""), base)
            except ValueError:
                continue
            if not prefix and not digits.isdigit():
                continue
            before = code[: match.start()]
            if before.count("[") > before.count("]"):
                continue
            value += 1
            if prefix:
                width = int(prefix.split("'")[0])
                if value >= 1 << width:
                    continue
                digits_new = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
                literal = prefix + digits_new
            else:
                literal = str(value)
            return code[: match.start()] + literal + code[match.end() :]
        return None
    if op == "drop_reset":
        if in_reset and re.match(r"^\s*[\w.\[\]]+\s*<=\s*[^;]+;$", code):
            return re.match(r"^(\s*)", code).group(1) + ";"
        return None
    return None


def logic_lines(path):
    lines = path.read_text().splitlines()
    skip_depth = 0
    reset_indent = None
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef"):
            skip_depth += 1
        elif stripped.startswith("`endif") and skip_depth:
            skip_depth -= 1
            continue
        if skip_depth:
            continue
        indent = len(text) - len(text.lstrip())
        in_reset = reset_indent is not None
        if reset_indent is not None and stripped.startswith("end") and indent <= reset_indent:
            reset_indent = None
            in_reset = False
        if re.search(r"\bif \(!i_rst_n\)", stripped):
            reset_indent = indent
            continue
        if not stripped or SKIP_LINE.match(text) or re.search(r"begin : g_", stripped):
            continue
        yield number, text, in_reset


def kind_of(text):
    code = code_part(text).strip()
    if code.startswith(("if ", "end else if", "else if", "case", "unique case", "priority case")):
        return "control"
    lhs = re.split(r"<=|=", code, maxsplit=1)[0]
    for name in re.findall(r"[A-Za-z_]\w*", lhs):
        if CONTROL_PARTS & set(name.lower().split("_")):
            return "control"
    return "data"


def read_table(path):
    header, rows = [], []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                header.append(text)
                continue
            fields = text.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: malformed row in {path}: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(path, header, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    body = ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(header) + "\n" + "\n".join(body) + "\n")


def ready_units(header):
    for text in header:
        match = re.match(r"^# ready:(.*)$", text)
        if match:
            return match.group(1).split()
    return []


def changed_lines(rev):
    out = subprocess.run(
        ["git", "diff", "-U0", rev, "--", "rtl"], cwd=ROOT, capture_output=True, text=True, check=True
    ).stdout
    changed, current = {}, None
    for text in out.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
            continue
        match = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if match and current:
            first, count = int(match.group(1)), int(match.group(2) or "1")
            changed.setdefault(current, set()).update(range(first, first + count))
    for path in (ROOT / "rtl").glob("*.sv"):
        rel = path.relative_to(ROOT).as_posix()
        known = subprocess.run(["git", "cat-file", "-e", f"{rev}:{rel}"], cwd=ROOT, capture_output=True)
        if known.returncode != 0:
            changed[rel] = set(range(1, len(path.read_text().splitlines()) + 1))
    return changed


def relocate(args):
    table = Path(args.table)
    header, rows = read_table(table)
    moved = 0
    for row in rows:
        path = ROOT / row["file"]
        if not path.exists():
            print(f"{row['id']}: {row['file']} no longer exists")
            continue
        codes = [code_part(text).strip() for text in path.read_text().splitlines()]
        index = int(row["line"]) - 1
        if index < len(codes) and codes[index] == row["old"]:
            continue
        hits = [number for number, code in enumerate(codes, start=1) if code == row["old"]]
        if len(hits) == 1:
            print(f"{row['id']}: line {row['line']} -> {hits[0]}")
            row["line"] = str(hits[0])
            moved += 1
        else:
            print(f"{row['id']}: {len(hits)} lines read {row['old']!r}, left as it is")
    write_table(table, header, rows)
    print(f"mutants: {moved} rows relocated")


def draw(args):
    table = Path(args.table)
    header, rows = read_table(table)
    if not header:
        header = HEADER.rstrip("\n").splitlines()
    taken = {(row["file"], row["line"]) for row in rows}
    seed = seed_file()
    only = changed_lines(args.changed_since) if args.changed_since else None

    pools = {}
    candidates = {}
    files = sorted(p for p in (ROOT / "rtl").glob("tic_*.sv") if not p.name.endswith("_pkg.sv"))
    if args.units:
        files = [p for p in files if p.stem in args.units.split(",")]
    for path in files:
        rel = path.relative_to(ROOT).as_posix()
        for number, text, in_reset in logic_lines(path):
            ops = [op for op in OPERATORS if apply_operator(op, text, in_reset) is not None]
            if not ops or (rel, str(number)) in taken:
                continue
            if only is not None and number not in only.get(rel, set()):
                continue
            key = f"{rel}:{number}"
            candidates[key] = (rel, number, text, in_reset, ops)
            group = path.stem if args.per_unit else "all"
            pool = pools.setdefault(group, {"control": [], "data": [], "reset": []})
            pool["reset" if in_reset else kind_of(text)].append(key)

    # with --per-unit every unit draws an even share, so that a large unit cannot take the whole draw
    shares = {group: args.count // len(pools) for group in pools} if pools else {}
    for group in sorted(pools, key=lambda g: -sum(len(v) for v in pools[g].values()))[: args.count % max(1, len(pools))]:
        shares[group] += 1

    # reset lines outnumber the rest, so they get a tenth of the draw
    picked = []
    for group in sorted(pools):
        count = shares[group]
        resets = count // 10
        half = (count - resets) // 2
        drawn = (
            shuf(pools[group]["control"], half, seed)
            + shuf(pools[group]["data"], count - resets - half, seed)
            + shuf(pools[group]["reset"], resets, seed)
        )
        if len(drawn) < count:
            print(f"mutants: {group} gave {len(drawn)} of its {count} rows")
        picked += drawn
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for key in picked:
        rel, number, text, in_reset, ops = candidates[key]
        op = shuf(ops, 1, seed)[0]
        new = apply_operator(op, text, in_reset).strip()
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": Path(rel).stem,
                "file": rel,
                "line": str(number),
                "kind": kind_of(text),
                "old": code_part(text).strip(),
                "new": new,
                "test": "-",
                "status": "pending",
            }
        )
        next_id += 1
    write_table(table, header, rows)
    print(f"mutants: {len(picked)} rows appended to {table}")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("build", "__pycache__", "*.pyc", "obj_dir")
    for name in COPY_DIRS:
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, dest / name, ignore=ignore)


def run_make(directory, args, log, timeout):
    with open(log, "w") as out:
        proc = subprocess.run(
            ["make", "-C"] + args, cwd=directory, stdout=out, stderr=subprocess.STDOUT, timeout=timeout
        )
    return proc.returncode


def run_test(directory, test, timeout, settings):
    words = test.split()
    if len(words) < 2 or not TEST_DIR.match(words[0]):
        return "error", f"test column is not '<dv dir> <target> [VAR=value]': {test!r}"
    variables = settings + [word for word in words[2:] if "=" in word]
    words = words[:2] + variables
    start = time.time()

    # build on its own first, so that a build failure is never taken for a kill
    try:
        if run_make(directory, [words[0], "build"] + variables, directory / "build.log", timeout):
            return "build error", f"see {directory.relative_to(ROOT)}/build.log"
        rc = run_make(directory, words, directory / "test.log", timeout)
    except subprocess.TimeoutExpired:
        return "timeout", f"no result within {timeout} s"
    elapsed = f"{time.time() - start:.0f} s"

    counts = [RESULT_LINE.match(text) for text in (directory / "test.log").read_text(errors="replace").splitlines()]
    counts = [match for match in counts if match]
    if not counts:
        return "error", f"no result line, exit {rc}, {elapsed}"
    passed, failed = int(counts[-1].group(1)), int(counts[-1].group(2))
    if failed:
        return "killed", f"{passed} passed, {failed} failed, {elapsed}"
    if rc:
        return "error", f"exit {rc} with no failing test, {elapsed}"
    return "survived", f"{passed} passed, 0 failed, {elapsed}"


def run_mutant(row, timeout, settings):
    dest = WORK / row["id"]
    copy_tree(dest)
    target = dest / row["file"]
    if not target.exists():
        return "error", f"{row['file']} no longer exists"
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or code_part(lines[index]).strip() != row["old"]:
        return "error", f"line {row['line']} of {row['file']} no longer reads {row['old']!r}"
    indent = re.match(r"^(\s*)", lines[index]).group(1)
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return run_test(dest, row["test"], timeout, settings)


def run_baseline(test, timeout, settings):
    dest = WORK / f"baseline-{hashlib.sha1(test.encode()).hexdigest()[:8]}"
    copy_tree(dest)
    return run_test(dest, test, timeout, settings)


def run(args):
    if not Path(args.table).exists():
        print(f"mutants: {args.table} does not exist, run the draw first")
        return 1
    header, rows = read_table(Path(args.table))
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids.split(",")]
    else:
        units = args.units.split(",") if args.units else ready_units(header)
        chosen = [row for row in rows if row["unit"] in units]
    proofs = [row for row in chosen if row["status"].startswith("equivalent")]
    waived = [row for row in chosen if row["status"].startswith("waived")]
    chosen = [row for row in chosen if not row["status"].startswith(("equivalent", "waived"))]
    for row in waived:
        print(f"{row['id']} not run, {row['status']}")
    if not chosen and not proofs:
        print("mutants: no rows selected (mark units in the '# ready:' line of the table)")
        return 1

    results = {}
    untested = [row for row in chosen if row["test"] == "-"]
    for row in untested:
        results[row["id"]] = ("error", "no catching test named")
    chosen = [row for row in chosen if row["test"] != "-"]

    # each named test must pass on the unchanged copy before a failure counts as
    # a kill, and the baselines share the pool with the mutants to keep it full
    groups = {}
    for row in chosen:
        words = row["test"].split()
        key = " ".join(word for word in words if not word.startswith("TEST="))
        names = [word[5:] for word in words if word.startswith("TEST=")]
        selection = groups.setdefault(key, set())
        if names and selection is not None:
            selection.update(",".join(names).split(","))
        elif not names:
            groups[key] = None
    tests = {key: key + (f" TEST={','.join(sorted(names))}" if names else "") for key, names in groups.items()}

    def group_of(row):
        return " ".join(word for word in row["test"].split() if not word.startswith("TEST="))

    threads = max(2, -(-(os.cpu_count() or 2) // args.jobs))
    settings = [f"JOBS={threads}"] + ([f"OPT={args.opt}"] if args.opt else [])
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline_futures = {
            key: pool.submit(run_baseline, test, args.timeout, settings) for key, test in sorted(tests.items())
        }
        mutant_futures = {row["id"]: pool.submit(run_mutant, row, args.timeout, settings) for row in chosen}
        proof_futures = {row["id"]: pool.submit(prove_row, row) for row in proofs}
        baseline = {test: future.result() for test, future in baseline_futures.items()}
        for key, (status, detail) in baseline.items():
            print(f"baseline {tests[key]}: {status}, {detail}", flush=True)
        for row in chosen:
            outcome = mutant_futures[row["id"]].result()
            if baseline[group_of(row)][0] != "survived":
                outcome = ("error", "test fails on the unchanged design")
            results[row["id"]] = outcome
            print(f"{row['id']} {outcome[0]}: {outcome[1]}", flush=True)
        for row in proofs:
            outcome = proof_futures[row["id"]].result()
            results[row["id"]] = outcome
            print(f"{row['id']} {outcome[0]}: {outcome[1]}", flush=True)

    report = ["\t".join(["id", "unit", "kind", "result", "detail"])]
    for row in rows:
        if row["id"] in results:
            status, detail = results[row["id"]]
            report.append("\t".join([row["id"], row["unit"], row["kind"], status, detail]))
            print(f"{row['id']} {row['unit']:<11} {row['kind']:<8} {status:<9} {detail}")
            if args.update and status != "equivalent":
                row["status"] = status
    WORK.mkdir(parents=True, exist_ok=True)
    (WORK / "results.tsv").write_text("\n".join(report) + "\n")
    if args.update:
        write_table(Path(args.table), header, rows)

    killed = sum(1 for status, _ in results.values() if status == "killed")
    proven = sum(1 for status, _ in results.values() if status == "equivalent")
    print(f"mutants: {killed} killed and {proven} proven equivalent of {len(results)}")
    return 0 if killed + proven == len(results) else 1


# parameters of the three CI builds for a unit's own proof
PROOF_SETS = {
    "NUM_CH": ["8", "4", "16"],
    "DATA_W": ["12", "10", "14"],
    "DIFF_TAPS": ["15", "7", "23"],
    "IN_W": ["16", "10", "16"],
    "EQ_SHAPES": ["3", "2", "3"],
    "BASIS_TAPS": ["15", "7", "23"],
}

# a basis filter takes its order from its parent, so its rows are proven in the parent
PROOF_TOPS = {"tic_eq_basis_fir": "tic_eq_basis"}


def unit_sources(row):
    for name in ("tic.f", "tic_eq.f"):
        listed = [text.strip() for text in (ROOT / "rtl" / name).read_text().splitlines() if text.strip()]
        if row["file"] in listed:
            return listed
    # the solve is in no file list until it is placed at the top
    return ["rtl/tic_eq_pkg.sv", "rtl/tic_loop_recip.sv"] + sorted(
        path.relative_to(ROOT).as_posix() for path in (ROOT / "rtl").glob("tic_eq_solve*.sv")
    )

EQUIV_SCRIPT = """\
read_slang -D SYNTHESIS {gold} --top {unit} {params}
hierarchy -top {unit}
proc
memory
flatten
rename {unit} gold
design -stash gold
read_slang -D SYNTHESIS {gate} --top {unit} {params}
hierarchy -top {unit}
proc
memory
flatten
rename {unit} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
"""


# a fault in a constant function can leave the netlist exactly as it was, which needs no equiv run
ELAB_SCRIPT = """\
read_slang -D SYNTHESIS {sources} --top {unit} {params}
hierarchy -top {unit}
proc
opt_clean
write_rtlil {out}
"""


def netlist(sources, unit, params, out, env):
    script = out.with_suffix(".ys")
    script.write_text(ELAB_SCRIPT.format(sources=sources, unit=unit, params=params, out=out))
    log = out.with_suffix(".log")
    try:
        proc = subprocess.run(
            ["yosys", "-q", "-l", str(log), "-s", str(script)], env=env, capture_output=True, timeout=1200
        )
    except subprocess.TimeoutExpired:
        return None
    if proc.returncode:
        return None
    return [text for text in out.read_text().splitlines() if "attribute \\src" not in text]


def unit_params(unit_file):
    text = unit_file.read_text()
    header = text[: text.find(");")]
    return [name for name in PROOF_SETS if re.search(rf"parameter\s+int\s+{name}\b", header)]


def prove_row(row):
    dest = WORK / f"{row['id']}-equiv"
    copy_tree(dest)
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or code_part(lines[index]).strip() != row["old"]:
        return "error", f"line {row['line']} of {row['file']} no longer reads {row['old']!r}"
    lines[index] = re.match(r"^(\s*)", lines[index]).group(1) + row["new"] + "\n"
    target.write_text("".join(lines))
    sources = unit_sources(row)
    gold = " ".join(str(ROOT / name) for name in sources)
    gate = " ".join(str(dest / name) for name in sources)
    top = PROOF_TOPS.get(row["unit"], row["unit"])
    names = unit_params(ROOT / (row["file"] if top == row["unit"] else f"rtl/{top}.sv"))
    # abc hangs under a long TMPDIR, so yosys runs with the default one
    env = {key: value for key, value in os.environ.items() if key != "TMPDIR"}
    same = True
    for n in range(3):
        params = " ".join(f"-G {name}={PROOF_SETS[name][n]}" for name in names)
        gold_netlist = netlist(gold, top, params, dest / f"gold{n}.il", env)
        gate_netlist = netlist(gate, top, params, dest / f"gate{n}.il", env)
        if gold_netlist is None or gate_netlist is None or gold_netlist != gate_netlist:
            same = False
            break
    if same:
        return "equivalent", "netlist identical to the design's for the three CI builds"
    for n in range(3):
        params = " ".join(f"-G {name}={PROOF_SETS[name][n]}" for name in names)
        script = dest / f"equiv{n}.ys"
        script.write_text(EQUIV_SCRIPT.format(gold=gold, gate=gate, unit=top, params=params))
        log = dest / f"equiv{n}.log"
        try:
            proc = subprocess.run(
                ["yosys", "-q", "-l", str(log), "-s", str(script)], env=env, capture_output=True, timeout=1200
            )
        except subprocess.TimeoutExpired:
            return "not proven", f"{params or 'no parameters'}, no result within 1200 s"
        if proc.returncode:
            return "not proven", f"{params or 'no parameters'}, see {log.relative_to(ROOT)}"
    return "equivalent", "proven for the three CI builds"


def equiv(args):
    _, rows = read_table(Path(args.table))
    chosen = [row for row in rows if row["id"] in args.ids.split(",")]
    if not chosen:
        print("mutants: no rows selected")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(prove_row, row) for row in chosen}
        outcomes = {row_id: future.result() for row_id, future in futures.items()}
    for row_id, (status, detail) in outcomes.items():
        print(f"{row_id} {status}: {detail}")
    return 0 if all(status == "equivalent" for status, _ in outcomes.values()) else 1


def main():
    global WORK
    parser = argparse.ArgumentParser(prog="mutants.py")
    parser.add_argument("--table", default=str(TABLE))
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--work", default=str(WORK), help="folder of the copies, default build/mutants")
    sub = parser.add_subparsers(dest="mode", required=True)
    draw_parser = sub.add_parser("draw", parents=[common])
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--changed-since", help="draw only from rtl lines changed since this git revision")
    draw_parser.add_argument("--units", help="comma-separated units to draw from, default every unit")
    draw_parser.add_argument("--per-unit", action="store_true", help="split the count evenly over the units")
    sub.add_parser("relocate", parents=[common], help="follow rows whose line moved to the one line that still reads the old text")
    run_parser = sub.add_parser("run", parents=[common])
    run_parser.add_argument("--units", help="comma-separated units, default the ready ones")
    run_parser.add_argument("--ids", help="comma-separated row ids")
    run_parser.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per test")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    run_parser.add_argument("--opt", default="-O1", help="C++ optimisation of the top-level builds, empty for the usual")
    run_parser.add_argument("--update", action="store_true", help="write results into the status column")
    equiv_parser = sub.add_parser("equiv", parents=[common], help="prove rows equivalent to the design with yosys")
    equiv_parser.add_argument("--ids", required=True, help="comma-separated row ids")
    equiv_parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    WORK = Path(args.work).resolve()
    if args.mode == "equiv":
        return equiv(args)
    if args.mode == "draw":
        draw(args)
        return 0
    if args.mode == "relocate":
        relocate(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
