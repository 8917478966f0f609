#!/usr/bin/env python3
"""Draw one-line RTL mutants, apply them to copies and run their unit tests."""

import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
BUILD = ROOT / "build/mutants"
TOTAL = 30
MINIMUM_PER_UNIT = 2
MAXIMUM_WAIVED = 2
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "operator", "disposition"]

UNITS = {
    "journal": ["srr_journal*.sv"],
    "forward": ["srr_forward*.sv"],
    "drain": ["srr_drain*.sv", "srr_mem_port*.sv"],
    "coreside": ["srr_core_port*.sv", "srr_lockstep_axi.sv", "srr_commit_*.sv"],
    "checkpoint": ["srr_checkpoint*.sv"],
    "hsiao": ["srr_hsiao_enc.sv", "srr_hsiao_dec.sv"],
    "sequencer": ["srr_sequencer*.sv", "srr_apb_*.sv"],
}

CONTROL_NAME = re.compile(
    r"state|valid|ready|enable|(^|_)en(_|$)|sel|grant|count|pointer|ptr|head|tail|start|full|"
    r"empty|idle|busy|pending|done|hold|stop|squash|flush|take|accept|issue|free|land|trigger|"
    r"request|(^|_)req(_|$)|ack")
BOOLEAN = re.compile(r"&&|\|\||!|[=!<>]=|\s[<>]\s|^1'b[01];$")
SKIPPED = re.compile(
    r"^(logic|wire|bit|int|genvar|input|output|localparam|parameter|typedef|import|module|"
    r"function|task|always\w*|initial|assert|cover|property|for|foreach)\b|rst_ni|[$\"`]")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*(?=\()")
ASSIGNMENT = re.compile(
    r"^(assign\s+)?(?P<lhs>[\w.]+(\s*\[[^\]]*\])*(\.\w+(\[[^\]]*\])*)*)\s*<?=\s")
ONE = r"(1|\d*'[bdh]0*1|\w+'\(1\))\b"

# Fault operators in their fixed order: name, pattern on the mutable part, replacement
COMPARISONS = [("eq-ne", "==", "!="), ("ne-eq", "!=", "=="), ("land-lor", "&&", "||"),
               ("lor-land", "||", "&&"), ("and-or", "&", "|"), ("or-and", "|", "&"),
               ("lt-le", "<", "<="), ("le-lt", "<=", "<"), ("gt-ge", ">", ">="),
               ("ge-gt", ">=", ">")]
OPERATORS = [(name, r"(?<= )" + re.escape(old) + "(?= )", new)
             for name, old, new in COMPARISONS] + [
    ("plus-minus", r"(?<= )\+(?= " + ONE + ")", "-"),
    ("minus-plus", r"(?<= )-(?= " + ONE + ")", "+"),
    ("one-zero", r"(?<![\w'])1'b1\b", "1'b0"),
    ("zero-one", r"(?<![\w'])1'b0\b", "1'b1"),
    ("invert-if", r"^\((.*)\)( begin)?$", r"(!(\1))\2"),
    ("swap-ternary", r"\? ([^?:]+) : ([^?:;]+);$", r"? \2 : \1;"),
    ("drop-or-term", r" \|\|? [!~]?[\w.']+(\[[^\]]*\])*(?=[;)])", ""),
    ("drop-not", r"(?<![\w)\]])[!~](?=[\w(])", ""),
]


def say(message):
    print(message, flush=True)


def candidate(text):
    """Class and faults of one line, or None when the line is not a whole statement."""
    code = text.split("//")[0].strip()
    if not code or SKIPPED.search(code):
        return None
    condition = CONDITION.match(code)
    assignment = ASSIGNMENT.match(code)
    if condition:
        head, kind, control = code[:condition.end()], "condition", True
    elif assignment and code.endswith(";"):
        head, kind = code[:assignment.end()], "assignment"
        control = bool(CONTROL_NAME.search(assignment.group("lhs").lower()) or
                       BOOLEAN.search(code[assignment.end():]))
    else:
        return None
    body = code[len(head):]
    faults = []
    for name, pattern, replacement in OPERATORS:
        if name == "invert-if" and kind != "condition":
            continue
        for match in re.finditer(pattern, body):
            new = body[:match.start()] + match.expand(replacement) + body[match.end():]
            if new != body:
                faults.append((name, head + new))
    return ("control" if control else "data", faults) if faults else None


def unit_lines(unit):
    for pattern in UNITS[unit]:
        for path in sorted((ROOT / "rtl").glob(pattern)):
            yield path.relative_to(ROOT).as_posix(), path.read_text().splitlines()


def read_table(path):
    comments, rows = [], []
    for text in path.read_text().splitlines() if path.exists() else []:
        if text.startswith("#"):
            comments.append(text)
        elif text.strip() and not text.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return comments, rows


def shares(sizes, total):
    """Rows per unit in proportion to its lines of logic, at least two each."""
    spare = total - MINIMUM_PER_UNIT * len(sizes)
    exact = {unit: spare * size / sum(sizes.values()) for unit, size in sizes.items()}
    share = {unit: MINIMUM_PER_UNIT + int(value) for unit, value in exact.items()}
    by_remainder = sorted(exact, key=lambda unit: int(exact[unit]) - exact[unit])
    for unit in by_remainder[:total - sum(share.values())]:
        share[unit] += 1
    return share


def draw(seed):
    seed = int(seed)
    comments, rows = read_table(TABLE)

    # Collect the candidate lines and the lines of logic of every unit
    found, sizes = {}, {}
    for unit in UNITS:
        sizes[unit] = 0
        for file, lines in unit_lines(unit):
            counts = {}
            for text in lines:
                counts[text.strip()] = counts.get(text.strip(), 0) + 1
            for number, text in enumerate(lines, start=1):
                sizes[unit] += bool(text.split("//")[0].strip())
                entry = candidate(text) if counts[text.strip()] == 1 else None
                if entry:
                    found[f"{file}:{number}"] = (unit, file, number, text.strip()) + entry
    say(f"draw: {len(found)} candidate lines in {len(UNITS)} units, seed {seed}")

    # Fill what the table lacks of each unit's share and of each half
    wanted = shares(sizes, TOTAL)
    halves = {"control": TOTAL // 2, "data": TOTAL - TOTAL // 2}
    for row in rows:
        wanted[row["unit"]] -= 1
        halves[row["class"]] -= 1
    taken = {(row["file"], row["old"]) for row in rows}

    # Shuffle the candidates with shuf, fed a random source made from the seed
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}"], check=True,
                               input="\n".join(sorted(found)) + "\n", capture_output=True,
                               text=True).stdout.split()

    # Take lines in shuffled order and pick each one's fault
    used = [int(number) for text in comments + [row["id"] for row in rows]
            for number in re.findall(r"\bM(\d+)\b", text)]
    first = number = max(used, default=0) + 1
    for key in order:
        unit, file, line, old, kind, faults = found[key]
        if wanted[unit] <= 0 or halves[kind] <= 0 or (file, old) in taken:
            continue
        pick = random.Random(seed * 1000 + number)
        operator = pick.choice([name for name, _, _ in OPERATORS if name in dict(faults)])
        new = pick.choice([text for name, text in faults if name == operator])
        rows.append(dict(zip(COLUMNS, [f"M{number:02d}", unit, file, line, old, new, kind,
                                       f"dv/unit/{unit}", operator, "-"])))
        say(f"draw: M{number:02d} {unit:10s} {kind:7s} {operator:12s} {file}:{line}")
        wanted[unit] -= 1
        halves[kind] -= 1
        number += 1
    if number == first:
        say("draw: nothing to add")
        return 0
    if sum(halves.values()) > 0:
        say(f"draw: {sum(halves.values())} rows could not be filled")

    # Append the draw to the table, whose first line says what the rows are
    comments = comments or [
        "# Mutation table. Every row is a deliberate test bug: a one-line fault that is applied to "
        "a copy of the repository, never to the working tree, and run against the unit test named "
        "in its row."]
    comments.append(f"# Draw with seed {seed}: M{first:02d} to M{number - 1:02d}")
    text = "\n".join(comments + ["\t".join(COLUMNS)] +
                     ["\t".join(str(row[column]) for column in COLUMNS) for row in rows])
    TABLE.write_text(text + "\n")
    say(f"draw: wrote {number - first} rows to {TABLE}")
    return 0


def apply(row, copy):
    """Copy the repository and put the row's new text on its line, found by the old text."""
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    hits = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    recorded = int(row["line"]) - 1
    if recorded not in hits and len(hits) != 1:
        return False
    index = recorded if recorded in hits else hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(identifier, build=BUILD, timeout="1800"):
    """Run one row's unit test on a mutated copy and write the row's result file."""
    rows = [row for row in read_table(TABLE)[1] if row["id"] == identifier]
    if not rows:
        sys.exit(f"mutants: no row {identifier}")
    row = rows[0]
    folder = Path(build).resolve() / row["id"]
    result = "gone"
    if apply(row, folder / "root"):
        say(f"mutants: {row['id']} building and running {row['test']}")

        # Build with the unit's own flags, so that ccache serves every unchanged object
        command = ["timeout", timeout, "make", "--no-print-directory",
                   "-C", str(folder / "root" / row["test"]), "test",
                   f"ROOT={folder / 'root'}", f"BUILD={folder / 'build'}"]
        with (folder / "run.log").open("w") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode

        # A failure counts only after the build, where the unit test says it is running
        ran = re.search(rf"^{row['unit']}: running", (folder / "run.log").read_text(), re.M)
        if code == 0:
            result = "survived"
        elif code == 124:
            result = "timeout"
        else:
            result = "killed" if ran else "no-build"
    (folder.parent / f"{row['id']}.result").write_text(result + "\n")
    say(f"mutants: {row['id']} {result}")
    return 0


def prove(row, build):
    """Check a surviving row's eqy proof between the repository and a mutated copy."""
    config = ROOT / "dv/mutants" / f"{row['id']}.eqy"
    folder = build / f"{row['id']}-eqy"
    if not config.exists() or not apply(row, folder / "gate"):
        return False
    text = config.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(folder / "gate"))
    (folder / "proof.eqy").write_text(text)
    process = subprocess.run(["eqy", "-f", "-d", "proof", "proof.eqy"], cwd=folder, text=True,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    (folder / "eqy.log").write_text(process.stdout)
    return process.returncode == 0 and "PASS" in process.stdout


def judge(build=BUILD):
    """Pass a row that is killed, proved equivalent or waived; at most two may be waived."""
    build = Path(build).resolve()
    rows = read_table(TABLE)[1]
    waived = [row["id"] for row in rows if row["disposition"].startswith("waived")]
    failed = max(0, len(waived) - MAXIMUM_WAIVED)
    if failed:
        say(f"mutants: {len(waived)} rows are waived, at most {MAXIMUM_WAIVED} may be")
    passed = 0
    for row in rows:
        path = build / f"{row['id']}.result"
        result = path.read_text().strip() if path.exists() else "not run"
        verdict, ok = result, result == "killed"
        if result == "survived" and row["disposition"].startswith("equivalent"):
            ok = prove(row, build)
            verdict = "survived, " + ("proved equivalent" if ok else "equivalence proof fails")
        elif result == "survived" and row["disposition"].startswith("waived"):
            verdict, ok = f"survived, {row['disposition']}", True
        passed += ok
        failed += not ok
        say(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {verdict}"
            f" ({'pass' if ok else 'FAIL'})")
    say(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    command, *values = sys.argv[1:] or [""]
    handlers = {"draw": draw, "run": run, "judge": judge}
    if command not in handlers:
        sys.exit("usage: mutants.py draw SEED | run ID [BUILD [TIMEOUT]] | judge [BUILD]")
    return handlers[command](*values)


if __name__ == "__main__":
    sys.exit(main())
