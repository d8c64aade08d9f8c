#!/usr/bin/env python3
# ============================================================================
# mutate.py : draw, apply and run one-line RTL mutants
# ============================================================================
"""Deliberate one-line faults in the RTL, each run against one test.

  mutate.py draw UNIT   add the unit's share of mutants to the table
  mutate.py run [ID..]  run every mutant in the table, or the named ones,
                        and record results
  mutate.py prune       drop rows whose line is gone or that do not build
"""

import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.rst"
WORK = ROOT / "build" / "mutants"
RUN_TEST = ROOT / "dv" / "run_test.sh"

# ----------------------------------------------------------------------------
# Shares per unit, as (control, data)
# ----------------------------------------------------------------------------
SHARES = {
    "rbt_buffer": (3, 2),
    "rbt_sched": (2, 3),
    "rbt_ingress": (2, 2),
    "rbt_psfp": (2, 2),
    "rbt_frer": (2, 2),
    "rbt_admit": (2, 1),
    "rbt_edit": (1, 2),
    "rbt_regs": (1, 1),
}

COLUMNS = ["Id", "Unit", "Line", "Logic", "Old text", "New text", "Test", "Result"]
TOP_TEST_DEFAULT = "smoke"

# ----------------------------------------------------------------------------
# Operators, in a fixed order
# ----------------------------------------------------------------------------
# Each entry is a name, a pattern whose group 1 is replaced, and the
# replacement. Patterns are tried on the code part of a line only.
CMP_GUARD = r"(?<![<>=!|&])"
OPERATORS = [
    ("eq-to-ne", re.compile(CMP_GUARD + r"(==)(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"(!=)(?!=)"), "=="),
    ("lt-to-le", re.compile(r"(?<=[\w\)\]\s])(<)(?![<=])"), "<="),
    ("le-to-lt", re.compile(r"(?<=[\w\)\]\s])(<=)"), "<"),
    ("gt-to-ge", re.compile(r"(?<=[\w\)\]\s])(?<![-=|])(>)(?![>=])"), ">="),
    ("ge-to-gt", re.compile(r"(?<=[\w\)\]\s])(?<![>])(>=)"), ">"),
    ("and-to-or", re.compile(r"(&&)"), "||"),
    ("or-to-and", re.compile(r"(\|\|)"), "&&"),
    ("band-to-bor", re.compile(r"(?<![&(~\s])\s(&)\s(?!&)"), "|"),
    ("bor-to-band", re.compile(r"(?<![|(~\s])\s(\|)\s(?![|-])"), "&"),
    ("add-to-sub", re.compile(r"(?<=[\w\)\]'])\s*(\+)\s*(?![+:=])"), "-"),
    ("sub-to-add", re.compile(r"(?<=[\w\)\]'])\s*(-)\s*(?![-:>=])"), "+"),
    ("one-to-zero", re.compile(r"(1'b1)"), "1'b0"),
    ("zero-to-one", re.compile(r"(1'b0)"), "1'b1"),
    ("drop-not", re.compile(r"(!)(?!=)"), ""),
    ("negate-if", re.compile(r"\bif\s*(\((.*)\))\s*(begin)?\s*$"), None),
    ("nxt-to-r", re.compile(r"\b\w+(_nxt)\b"), "_r"),
]

CONTROL_WORDS = re.compile(
    r"(valid|ready|vld|rdy|state|mode|_en\b|_en_|req|ack|grant|busy|done|full|"
    r"empty|push|pop|start|last|first|hold|pending|stall|flush|sel|_we\b|wr_en|"
    r"rd_en|take|fire|calc|phase|init|error|drop|open|swap|commit)",
    re.I,
)

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|input|output|inout|parameter|"
    r"localparam|typedef|import|package|endpackage|module|endmodule|function|"
    r"endfunction|task|endtask|genvar|enum|struct|union|automatic|"
    r"[A-Za-z_]\w*_[te]\s+\w)"
)
SKIP_WORDS = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|\$error|\$display|"
    r"\$fatal|\$warning|\$info|\$finish|\$clog2)\b"
)


def code_of(line):
    """The line without its trailing comment."""
    return line.split("//", 1)[0].rstrip()


def unit_dir(unit):
    return ROOT / "rtl" / unit.removeprefix("rbt_")


def candidate_lines(unit):
    """(path, number, text) of every line a mutant may be placed on."""
    lines = []
    for path in sorted(unit_dir(unit).glob("*.sv")):
        in_comment = False
        depth_off = 0
        for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
            stripped = line.strip()
            if in_comment:
                if "*/" in stripped:
                    in_comment = False
                continue
            if stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if re.match(r"`ifndef\s+SYNTHESIS", stripped):
                depth_off += 1
                continue
            if depth_off:
                if stripped.startswith("`if"):
                    depth_off += 1
                elif stripped.startswith("`endif"):
                    depth_off -= 1
                continue
            code = code_of(line).strip()
            if not code or code.startswith(("`", ".", "}", ")", "(", "#")):
                continue
            if DECLARATION.match(code) or SKIP_WORDS.search(code) or "``" in code:
                continue
            if re.match(r"(for|foreach|while|repeat|generate)\b", code):
                continue
            if code.endswith(",") and "=" not in code:
                continue
            if not choices_for(code):
                continue
            lines.append((path, number, line))
    return lines


def is_control(code):
    if re.search(r"\b(if|case|else)\b|\?", code):
        return True
    if code.startswith(("&&", "||")) or code.endswith(") begin"):
        return True
    target = re.match(r"\s*([\w\.\[\]]+)\s*(<=|=)[^=]", code)
    return bool(target and CONTROL_WORDS.search(target.group(1)))


def rhs_start(code):
    """Index after the assignment operator, so that <= is not a compare."""
    match = re.match(r"\s*(assign\s+)?[\w\.\[\]\{\}:, !~+\-*']+?\s*(<=|=)(?!=)", code)
    return match.end() if match else 0


def choices_for(code):
    """Every (operator name, start, end, new text) that applies to the code."""
    choices = []
    start = rhs_start(code)
    for name, pattern, replacement in OPERATORS:
        if name == "negate-if":
            match = pattern.search(code)
            if match:
                cond = match.group(1)
                choices.append((name, match.start(1), match.end(1), f"(!{cond})"))
            continue
        for match in pattern.finditer(code):
            if match.start(1) < start:
                continue
            if name == "nxt-to-r" and start == 0:
                continue
            if name in ("add-to-sub", "sub-to-add") and re.search(r"\[[^\]]*$", code[: match.start(1)]):
                if ":" in code[match.start(1):].split("]", 1)[0]:
                    continue
            choices.append((name, match.start(1), match.end(1), replacement))
    return choices


def mutate(code, seed):
    choices = choices_for(code)
    if not choices:
        return None
    digest = int(hashlib.sha256(seed.encode()).hexdigest(), 16)
    name, begin, end, text = choices[digest % len(choices)]
    return name, code[:begin] + text + code[end:]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
HEADER = """\
.. ============================================================================
.. mutants.rst : one-line RTL mutants and their results
.. ============================================================================

Mutants
=======

Every row is a deliberate bug, placed in a copy of the tree under
build/mutants and never in the RTL itself. Lines are drawn with shuf from a
unit's own files, skipping comments, blank lines, declarations and
assertions, and each fault comes from a fixed list of operators. A mutant is
killed when its test fails by an assertion, a check or the testbench
watchdog. A build error, a line that is gone and a wall-clock time-out are
not kills. A row whose test is a proof script (.sby) is run as a SymbiYosys
proof on the mutated copy, and its waiver holds only while that proof
completes. A refuted or undecided proof fails the run. A row leaves the table
only when its mutant does not build or its line is gone, and later draws only
add rows.

The table below lists each mutant with the test that must catch it.

.. list-table::
   :header-rows: 1

"""


def lit(text):
    return f"``{text}``" if text else "(empty)"


def unlit(text):
    text = text.strip()
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return "" if text == "(empty)" else text


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    row = None
    for line in TABLE.read_text(encoding="utf-8").splitlines():
        if line.startswith("   * - "):
            row = [line[7:]]
            rows.append(row)
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:])
    return [dict(zip(COLUMNS, [unlit(cell) for cell in r])) for r in rows[1:] if len(r) == len(COLUMNS)]


def write_table(rows):
    out = [HEADER]
    for cells in [dict(zip(COLUMNS, COLUMNS))] + rows:
        header = cells is not None and cells["Id"] == "Id"
        values = [cells[c] if header or c in ("Id", "Unit", "Logic", "Result") else lit(cells[c])
                  for c in COLUMNS]
        out.append("   * - " + values[0] + "\n")
        out.extend("     - " + value + "\n" for value in values[1:])
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("".join(out), encoding="utf-8")


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def seeded_shuffle(items, seed):
    """Shuffle with shuf, fed a fixed random source made from the seed."""
    with tempfile.NamedTemporaryFile() as source:
        block = b""
        counter = 0
        while len(block) < 1 << 20:
            block += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            counter += 1
        source.write(block)
        source.flush()
        text = "".join(f"{index}\n" for index in range(len(items)))
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=text,
                               capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def list_text(listing):
    """Text of a file list with the lists it names by -f (from the tree top) or -F."""
    text = listing.read_text(encoding="utf-8")
    for option, nested in re.findall(r"^\s*(-[fF])\s+(\S+)", text, re.M):
        nested_path = (ROOT if option == "-f" else listing.parent) / nested
        if nested_path.is_file():
            text += list_text(nested_path)
    return text


def unit_test(unit, path):
    """The unit's own testbench whose file list holds the file, else a top-level test."""
    name = unit.removeprefix("rbt_")
    folder = ROOT / "dv" / "unit" / name
    benches = sorted(folder.glob("tb_*.sv"), key=lambda bench: bench.stem != f"tb_{name}")
    for bench in benches:
        listing = bench.with_suffix(".f")
        if not listing.is_file():
            listing = folder / "tb.f"
        if listing.is_file() and str(path.relative_to(ROOT)) in list_text(listing):
            return bench.stem
    return TOP_TEST_DEFAULT


def draw(unit):
    if not unit.startswith("rbt_"):
        unit = "rbt_" + unit
    if unit not in SHARES:
        sys.exit(f"no share for {unit}; units with shares: {', '.join(SHARES)}")
    rows = read_table()

    # A unit drawn before only gets the rows that pruning took away.
    want = dict(zip(("control", "data"), SHARES[unit]))
    taken = set()
    for row in rows:
        if row["Unit"] == unit:
            want[row["Logic"]] -= 1
            taken.add(row["Line"].rpartition(":")[0] + ":" + row["Old text"])
    if not any(count > 0 for count in want.values()):
        sys.exit(f"{unit} holds its whole share already; its rows stay as they are")
    number = max((int(row["Id"][1:]) for row in rows), default=0)
    added = []
    for path, line_number, line in seeded_shuffle(candidate_lines(unit), unit):
        code = code_of(line).strip()
        logic = "control" if is_control(code) else "data"
        if want[logic] <= 0 or f"{path.relative_to(ROOT)}:{code}" in taken:
            continue
        number += 1
        ident = f"m{number:03d}"
        name, new = mutate(code, ident)
        want[logic] -= 1
        added.append({
            "Id": ident,
            "Unit": unit,
            "Line": f"{path.relative_to(ROOT)}:{line_number}",
            "Logic": logic,
            "Old text": code,
            "New text": new,
            "Test": unit_test(unit, path),
            "Result": "not run",
        })
        print(f"{ident} {logic:7s} {path.relative_to(ROOT)}:{line_number} ({name})")
        if not any(want.values()):
            break
    if any(want.values()):
        print(f"warning: {unit} has too few candidate lines for its share")
    write_table(rows + added)
    print(f"{len(added)} mutants added to {TABLE.relative_to(ROOT)}")


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def locate(lines, row):
    """Line index holding the old text, nearest the recorded line."""
    path, _, number = row["Line"].rpartition(":")
    number = int(number) - 1
    matches = [index for index, line in enumerate(lines) if code_of(line).strip() == row["Old text"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: [n for n in names
                                                  if Path(folder) == ROOT and n in ("build", ".git")])


def test_kind(root, test):
    if test.endswith(".sby"):
        return "proof", test
    found = sorted((root / "dv" / "unit").glob(f"*/{test}.sv"))
    if found:
        return "unit", f"{found[0].parent.name}/{test}"
    return "top", test


def run_proof(root, proof, result):
    """Run a SymbiYosys proof of the tree at root. Only a full proof passes."""
    script = root / proof
    work = result.with_suffix(".sby.d")
    result.parent.mkdir(parents=True, exist_ok=True)
    if not script.is_file():
        words = f"build no proof script {proof}"
    else:
        limit = int(os.environ.get("PROOF_TIMEOUT", "900"))
        try:
            done = subprocess.run(["sby", "-f", script.name, "-d", str(work)], cwd=script.parent,
                                  capture_output=True, text=True, timeout=limit, check=False)
            log = done.stdout + done.stderr
            result.with_suffix(".log").write_text(log, encoding="utf-8")
            if re.search(r"DONE \(PASS", log):
                words = "pass"
            elif re.search(r"DONE \(FAIL", log):
                words = "fail property refuted"
            elif re.search(r"DONE \(UNKNOWN", log):
                words = "undecided proof not complete"
            else:
                words = "build proof did not run"
        except subprocess.TimeoutExpired:
            words = f"timeout after {limit} s"
    result.write_text(words + "\n", encoding="utf-8")
    return words.split(" ", 1)[0], words


def run_one(root, test, result):
    kind, name = test_kind(root, test)
    if kind == "proof":
        return run_proof(root, name, result)
    subprocess.run([str(RUN_TEST), kind, name, str(result), str(root)], check=False)
    words = result.read_text(encoding="utf-8").strip()
    status = words.split(" ", 1)[0]
    if kind == "top" and status == "fail":
        log = result.with_suffix(".log").read_text(encoding="utf-8", errors="replace")
        if not re.search(r"^TEST (PASSED|FAILED)", log, re.M):
            status = "build"
    return status, words


def run_mutant(row, baseline):
    ident = row["Id"]
    if baseline.get(row["Test"], ("fail",))[0] != "pass":
        return "baseline fails"
    copy = WORK / ident
    copy_tree(copy)
    path = copy / row["Line"].rpartition(":")[0]
    if not path.is_file():
        return "line gone"
    lines = path.read_text(encoding="utf-8").splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return "line gone"
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    comment = line[len(code_of(line)):].rstrip("\n")
    lines[index] = indent + row["New text"] + comment + "\n"
    path.write_text("".join(lines), encoding="utf-8")

    status, _ = run_one(copy, row["Test"], WORK / "results" / f"{ident}.result")
    shutil.rmtree(copy, ignore_errors=True)
    # A proof row passes when the mutant is proved equivalent to the design.
    if row["Test"].endswith(".sby"):
        return {"pass": "proved", "fail": "not equivalent", "undecided": "undecided",
                "build": "no build", "timeout": "timeout"}.get(status, status)
    return {"pass": "survived", "fail": "killed", "build": "no build",
            "timeout": "timeout"}.get(status, status)


def run(only=()):
    rows = read_table()
    if not rows:
        print("no unit has drawn its share of mutants yet, so there is nothing to run")
        return 0
    all_rows = rows
    if only:
        rows = [row for row in rows if row["Id"] in only]
        if len(rows) != len(set(only)):
            sys.exit("unknown mutant id among: " + " ".join(only))
    WORK.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 2))

    # Every test must pass on the tree as it is, or its kills mean nothing.
    baseline = {}
    for test in sorted({row["Test"] for row in rows}):
        baseline[test] = run_one(ROOT, test, WORK / "baseline" / f"{test}.result")
        print(f"baseline {test}: {baseline[test][1]}")

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, baseline), rows))

    failed = 0
    for row, outcome in zip(rows, outcomes):
        waived = row["Result"].startswith("waived")
        if outcome == "proved" and waived:
            outcome = row["Result"]
        elif outcome in ("survived", "timeout", "baseline fails", "proved", "not equivalent",
                         "undecided"):
            failed += 1
        row["Result"] = outcome
        print(f"{row['Id']}  {row['Unit']:12s} {row['Line']:40s} {outcome}")
    write_table(all_rows)

    counts = {}
    for row in rows:
        key = "waived" if row["Result"].startswith("waived") else row["Result"]
        counts[key] = counts.get(key, 0) + 1
    print("mutants: " + ", ".join(f"{value} {key}" for key, value in sorted(counts.items())))
    return 1 if failed else 0


def prune():
    rows = read_table()
    kept = [row for row in rows if row["Result"] not in ("line gone", "no build")]
    for row in rows:
        if row not in kept:
            print(f"dropped {row['Id']} ({row['Result']})")
    write_table(kept)
    return 0


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "draw":
        draw(sys.argv[2])
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(tuple(sys.argv[2:]))
    if len(sys.argv) == 2 and sys.argv[1] == "prune":
        return prune()
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
