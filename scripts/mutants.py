#!/usr/bin/env python3
"""Draw one-line RTL mutants into a table, apply them to copies and run their unit tests."""

import argparse
import collections
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants/mutants.tsv")
TOTAL = 30
MINIMUM_PER_UNIT = 2
MAXIMUM_WAIVED = 2
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test", "operator", "disposition"]
TABLE_TITLE = ("# Mutation table. Every row is a deliberate test bug: a one-line fault that is "
               "applied to a copy of the repository, never to the working tree, and run against "
               "the unit test named in its row.")

# Units: file patterns under rtl/ and the unit test that covers them
UNITS = {
    "journal": ["srr_journal*.sv"],
    "forward": ["srr_forward*.sv"],
    "drain": ["srr_drain*.sv", "srr_mem_port*.sv"],
    "coreside": ["srr_core_port*.sv", "srr_lockstep_axi.sv", "srr_commit_*.sv"],
    "checkpoint": ["srr_checkpoint*.sv"],
    "hsiao": ["srr_hsiao_enc.sv", "srr_hsiao_dec.sv"],
    "sequencer": ["srr_sequencer*.sv", "srr_apb_*.sv"],
}

# Units whose unit test runs long enough to want an optimized model
SLOW_SIMULATION = ["forward"]

# Signals whose assignment counts as control logic
CONTROL_NAME = re.compile(
    r"state|valid|ready|enable|(^|_)en(_|$)|sel|select|grant|count|cnt|pointer|ptr|head|tail|"
    r"start|full|empty|idle|busy|pending|done|hold|stop|halt|squash|flush|take|accept|issue|"
    r"free|land|trigger|request|(^|_)req(_|$)|ack")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|input|output|inout|"
    r"localparam|parameter|typedef|import|package|endpackage|module|endmodule|function|"
    r"endfunction|task|endtask|always\w*|initial|final|assert|assume|cover|property|"
    r"endproperty|sequence|generate|endgenerate|for|foreach|\$|`)\b|^\w+_[te]\s+\w")

BOOLEAN = re.compile(r"&&|\|\||^\s*!|[=!<>]=|\s[<>]\s|^\s*1'b[01]\s*;")
ARITHMETIC = re.compile(r" [&|^+*-] |\?")
CONDITION_HEAD = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_HEAD = re.compile(r"^(unique0?\s+|priority\s+)?case[zx]?\s*\(")
CASE_LABEL = re.compile(r"^(default|[A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*|\d+'[bdh]\w+)\s*:\s+(?=\S)")
PORT_HEAD = re.compile(r"^\.(\w+)\s*\(")
ASSIGN_HEAD = re.compile(
    r"^(assign\s+)?(?P<lhs>(\{[^}]*\}|[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.\w+(\s*\[[^\]]*\])*)*))"
    r"\s*(?P<op><=|=)\s")
STATEMENT_END = re.compile(r"(;|\bbegin|\bbegin\s*:\s*\w+|\bend|\bendcase|\belse|\bjoin)$")

# Operators, in the fixed order used for the draw
OPERATORS = [
    "eq-ne", "ne-eq", "land-lor", "lor-land", "and-or", "or-and", "plus-minus", "minus-plus",
    "one-zero", "zero-one", "lt-le", "le-lt", "gt-ge", "ge-gt", "invert-if", "swap-ternary",
    "drop-or-term", "drop-not",
]

SIMPLE_PATTERNS = {
    "eq-ne": (re.compile(r"(?<=\s)==(?=\s)"), "!="),
    "ne-eq": (re.compile(r"(?<=\s)!=(?=\s)"), "=="),
    "land-lor": (re.compile(r"(?<=\s)&&(?=\s)"), "||"),
    "lor-land": (re.compile(r"(?<=\s)\|\|(?=\s)"), "&&"),
    "and-or": (re.compile(r"(?<=\s)&(?=\s)"), "|"),
    "or-and": (re.compile(r"(?<=\s)\|(?=\s)"), "&"),
    "one-zero": (re.compile(r"(?<![\w'])1'b1(?!\w)"), "1'b0"),
    "zero-one": (re.compile(r"(?<![\w'])1'b0(?!\w)"), "1'b1"),
    "lt-le": (re.compile(r"(?<=\s)<(?=\s)"), "<="),
    "le-lt": (re.compile(r"(?<=\s)<=(?=\s)"), "<"),
    "gt-ge": (re.compile(r"(?<=\s)>(?=\s)"), ">="),
    "ge-gt": (re.compile(r"(?<=\s)>=(?=\s)"), ">"),
}
ONE = r"(\d*'[bBdDhH]0*1|1|\w+'\(1\))(?![\w'.(])"
STEP_PATTERNS = {
    "plus-minus": (re.compile(r"(?<=\s)\+(?= " + ONE + ")"), "-"),
    "minus-plus": (re.compile(r"(?<=\s)-(?= " + ONE + ")"), "+"),
}
NEGATION = re.compile(r"(?<![\w)\]~^!=<>&|])[!~](?=[A-Za-z_(])")
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}


def say(message):
    print(message, flush=True)


def code_part(text):
    """Strip a trailing line comment; lines with strings are not candidates."""
    position = text.find("//")
    return text if position < 0 else text[:position]


def unit_files(root, unit):
    files = set()
    for pattern in UNITS[unit]:
        files.update(path.relative_to(root).as_posix() for path in (root / "rtl").glob(pattern))
    return sorted(files)


def depth_map(text):
    """Nesting depth of every character (parentheses, brackets, braces)."""
    depths = []
    depth = 0
    for char in text:
        if char in CLOSERS:
            depth -= 1
        depths.append(depth)
        if char in OPENERS:
            depth += 1
    return depths


def matching_close(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in OPENERS:
            depth += 1
        elif text[index] in CLOSERS:
            depth -= 1
            if depth == 0:
                return index
    return -1


Line = collections.namedtuple("Line", "path number text head region_start control kind")


def classify_lines(path, lines):
    """Find the mutable region and the class of every statement line."""
    result = []
    previous_code = ""
    head_control = False
    head_kind = ""
    in_block_comment = False
    for number, raw in enumerate(lines, start=1):
        text = raw.rstrip("\n")
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        code = code_part(text).rstrip()
        code_stripped = code.strip()
        if not code_stripped:
            continue
        indent = len(code) - len(code.lstrip())
        continuation = bool(previous_code) and not STATEMENT_END.search(previous_code)
        if continuation and previous_code.endswith(")"):
            continuation = not (CONDITION_HEAD.match(previous_code) or
                                CASE_HEAD.match(previous_code))
        if PORT_HEAD.match(code_stripped):
            continuation = False
        region_start = indent
        kind = ""
        control = False
        if continuation:
            control = head_control
            kind = head_kind
        else:
            body = code_stripped
            offset = indent
            label = CASE_LABEL.match(body)
            if label and not CONDITION_HEAD.match(body):
                offset += label.end()
                body = body[label.end():]
            if CONDITION_HEAD.match(body) or CASE_HEAD.match(body):
                kind = "condition" if CONDITION_HEAD.match(body) else "case"
                control = True
                region_start = offset + body.index("(")
            elif PORT_HEAD.match(body):
                name = PORT_HEAD.match(body).group(1)
                kind = "port"
                control = bool(CONTROL_NAME.search(name.lower()))
                region_start = offset + PORT_HEAD.match(body).end()
            elif body.startswith("return "):
                kind = "return"
                region_start = offset + len("return ")
            else:
                assign = ASSIGN_HEAD.match(body)
                if assign:
                    kind = "assign"
                    lhs = assign.group("lhs")
                    region_start = offset + assign.end()
                    control = bool(CONTROL_NAME.search(lhs.lower()) or
                                   BOOLEAN.search(code[region_start:]) and
                                   not ARITHMETIC.search(code[region_start:]))
                elif DECLARATION.match(body):
                    kind = "declaration"
                else:
                    kind = "other"
            head_control = control
            head_kind = kind
        result.append(Line(path, number, text, not continuation, region_start, control, kind))
        previous_code = code_stripped
    return result


def excluded(line):
    code = code_part(line.text).strip()
    if line.kind in ("declaration", "other", ""):
        return True
    if "rst_ni" in code or '"' in code or "$" in code:
        return True
    if re.search(r"\bbegin\s*:\s*g_", code):
        return True
    if re.match(r"^(for|foreach)\b", code):
        return True
    return False


def mutations(line):
    """Every (operator, new text) that the operator list gives for one line."""
    text = code_part(line.text).rstrip()
    tail = line.text[len(text):]
    start = line.region_start
    region = text[start:]
    found = []

    def add(operator, new_region):
        found.append((operator, text[:start] + new_region + tail))

    for operator, (pattern, replacement) in list(SIMPLE_PATTERNS.items()) + list(
            STEP_PATTERNS.items()):
        for match in pattern.finditer(region):
            add(operator, region[:match.start()] + replacement + region[match.end():])

    # Invert a condition written whole on the line
    if line.head and line.kind == "condition":
        if region.startswith("("):
            close = matching_close(region, 0)
            if close > 0:
                condition = region[1:close]
                add("invert-if", "(!(" + condition + "))" + region[close + 1:])

    # Swap the branches of a ternary written whole on the line
    depths = depth_map(region)
    for question in [index for index, char in enumerate(region) if char == "?"]:
        level = depths[question]
        colon = -1
        for index in range(question + 1, len(region)):
            if depths[index] < level:
                break
            if depths[index] == level and region[index] == "?":
                break
            if depths[index] == level and region[index] == ":":
                colon = index
                break
        if colon < 0:
            continue
        end = -1
        for index in range(colon + 1, len(region)):
            if depths[index] < level or (depths[index] == level and region[index] in ";,"):
                end = index
                break
            if depths[index] == level and region[index] == "?":
                break
        if end < 0:
            continue
        true_branch = region[question + 1:colon].strip()
        false_branch = region[colon + 1:end].strip()
        if not true_branch or not false_branch or true_branch == false_branch:
            continue
        add("swap-ternary",
            region[:question + 1] + " " + false_branch + " : " + true_branch + region[end:])

    # Drop one term of an OR chain
    for match in re.finditer(r"(?<=\S) (\|\|?) (?=\S)", region):
        operator = match.group(1)
        term_start = match.end()
        index = term_start
        while index < len(region) and region[index] in "!~":
            index += 1
        if index < len(region) and region[index] in "({":
            close = matching_close(region, index)
            if close < 0:
                continue
            index = close + 1
        else:
            word = re.match(r"[\w.']+", region[index:])
            if not word:
                continue
            index += word.end()
            while index < len(region) and region[index] in "[(":
                close = matching_close(region, index)
                if close < 0:
                    break
                index = close + 1
                member = re.match(r"\.\w+", region[index:])
                if member:
                    index += member.end()
        rest = region[index:]
        follow = rest.lstrip()
        if follow == "" or follow[0] in ";),}?:" or (
                follow.startswith(operator + " ") or follow == operator):
            add("drop-or-term", region[:match.start()] + region[index:])

    # Remove a negation
    for match in NEGATION.finditer(region):
        add("drop-not", region[:match.start()] + region[match.end():])

    # Keep only real changes
    unique = []
    for operator, new_text in found:
        if new_text.strip() and new_text != line.text and (operator, new_text) not in unique:
            unique.append((operator, new_text))
    return unique


def candidates(root):
    """Candidate lines per unit: (unit, class, Line, mutations)."""
    result = []
    sizes = {}
    for unit in UNITS:
        sizes[unit] = 0
        for file in unit_files(root, unit):
            lines = (root / file).read_text().splitlines()
            stripped_count = {}
            for text in lines:
                stripped_count[text.strip()] = stripped_count.get(text.strip(), 0) + 1
            for line in classify_lines(file, lines):
                if line.kind != "declaration":
                    sizes[unit] += 1
                if excluded(line) or stripped_count[line.text.strip()] != 1:
                    continue
                options = mutations(line)
                if options:
                    result.append((unit, "control" if line.control else "data", line, options))
    return result, sizes


def quotas(sizes, total):
    units = sorted(sizes)
    share = {unit: MINIMUM_PER_UNIT for unit in units}
    spare = total - MINIMUM_PER_UNIT * len(units)
    weight = sum(sizes.values())
    exact = {unit: spare * sizes[unit] / weight for unit in units}
    for unit in units:
        share[unit] += int(exact[unit])
    left = total - sum(share.values())
    for unit in sorted(units, key=lambda unit: (-(exact[unit] - int(exact[unit])), unit))[:left]:
        share[unit] += 1
    return share


def split_classes(share, rng):
    control = {unit: share[unit] // 2 for unit in share}
    odd = sorted(unit for unit in share if share[unit] % 2)
    rng.shuffle(odd)
    for unit in odd[:len(odd) // 2]:
        control[unit] += 1
    return {(unit, "control"): control[unit] for unit in share} | {
        (unit, "data"): share[unit] - control[unit] for unit in share}


def seeded_shuffle(items, seed):
    """Shuffle with GNU shuf, fed a random source derived from the seed."""
    source = hashlib.shake_256(f"srr-mutants-{seed}".encode()).digest(1 << 16)
    with tempfile.NamedTemporaryFile(delete=False) as handle:
        handle.write(source)
        source_path = handle.name
    try:
        output = subprocess.run(["shuf", f"--random-source={source_path}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True).stdout
    finally:
        os.unlink(source_path)
    return output.splitlines()


def read_table(path):
    comments = []
    rows = []
    if not path.exists():
        return comments, rows
    for text in path.read_text().splitlines():
        if text.startswith("#"):
            comments.append(text)
        elif text.startswith("id\t") or not text.strip():
            continue
        else:
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return comments, rows


def write_table(path, comments, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w") as handle:
        for comment in comments:
            handle.write(comment + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def next_id(comments, rows):
    used = [int(row["id"][1:]) for row in rows]
    for comment in comments:
        used += [int(value) for value in re.findall(r"\bM(\d+)\b", comment)]
    return max(used, default=0) + 1


def draw(args):
    root = Path(args.root).resolve()
    table = root / args.table if not Path(args.table).is_absolute() else Path(args.table)
    comments, rows = read_table(table)
    found, sizes = candidates(root)
    say(f"draw: {len(found)} candidate lines in {len(sizes)} units, seed {args.seed}")
    for unit in sorted(sizes):
        control = sum(1 for entry in found if entry[0] == unit and entry[1] == "control")
        data = sum(1 for entry in found if entry[0] == unit and entry[1] == "data")
        say(f"draw:   {unit:10s} {sizes[unit]:5d} lines, {control:3d} control and {data:3d} data "
            "candidates")

    # Quotas for the whole table, split as the first draw split them, less the rows it holds
    first = [int(seed) for comment in comments for seed in re.findall(r"seed (\d+)", comment)]
    rng = random.Random(first[0] if first else args.seed)
    wanted = split_classes(quotas(sizes, args.count), rng)
    for row in rows:
        key = (row["unit"], row["class"])
        if key in wanted:
            wanted[key] -= 1
    wanted = {key: max(0, value) for key, value in wanted.items()}
    missing = min(sum(wanted.values()), args.count - len(rows))
    if missing <= 0:
        say("draw: the table already holds its share for every unit, nothing added")
        return 0

    # Draw lines in shuffled order, first within the quotas, then any class of the unit
    taken = {(row["file"], row["old"]) for row in rows}
    by_key = {f"{line.path}:{line.number}": (unit, kind, line, options)
              for unit, kind, line, options in found}
    order = seeded_shuffle(sorted(by_key), args.seed)
    chosen = []
    for relaxed in (False, True):
        for key in order:
            if len(chosen) == missing:
                break
            unit, kind, line, options = by_key[key]
            if (line.path, line.text.strip()) in taken:
                continue
            slot = (unit, kind)
            if not relaxed and wanted.get(slot, 0) == 0:
                continue
            if relaxed:
                other = (unit, "data" if kind == "control" else "control")
                if wanted.get(slot, 0) == 0 and wanted.get(other, 0) > 0:
                    slot = other
                elif wanted.get(slot, 0) == 0:
                    continue
            wanted[slot] -= 1
            taken.add((line.path, line.text.strip()))
            chosen.append((unit, kind, line, options))
    if len(chosen) < missing:
        say(f"draw: {missing - len(chosen)} rows could not be filled")

    # Pick each line's operator, then one of its places on the line
    identifier = next_id(comments, rows)
    first = identifier
    for unit, kind, line, options in chosen:
        names = [name for name in OPERATORS if any(option[0] == name for option in options)]
        pick = random.Random(args.seed * 1000 + identifier)
        operator = pick.choice(names)
        new_text = pick.choice([option[1] for option in options if option[0] == operator])
        rows.append({
            "id": f"M{identifier:02d}",
            "unit": unit,
            "file": line.path,
            "line": line.number,
            "old": line.text.strip(),
            "new": new_text.strip(),
            "class": kind,
            "test": f"dv/unit/{unit}",
            "operator": operator,
            "disposition": "-",
        })
        say(f"draw: M{identifier:02d} {unit:10s} {kind:7s} {operator:12s} {line.path}:{line.number}")
        identifier += 1
    if not comments:
        comments = [TABLE_TITLE]
    comments.append(f"# Draw with seed {args.seed}: M{first:02d} to M{identifier - 1:02d}")
    write_table(table, comments, rows)
    say(f"draw: wrote {len(chosen)} rows to {table}")
    return 0


def locate(root, row):
    """Line index of the row's old text: its recorded line, or its one place when it moved."""
    path = root / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    hits = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    recorded = int(row["line"]) - 1
    if recorded in hits:
        return recorded
    return hits[0] if len(hits) == 1 else None


def apply(root, row):
    path = root / row["file"]
    index = locate(root, row)
    if index is None:
        return False
    lines = path.read_text().splitlines(keepends=True)
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + ("\n" if text.endswith("\n") else "")
    path.write_text("".join(lines))
    return True


def copy_tree(source, destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(source, destination, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))


def find_row(args):
    root = Path(args.root).resolve()
    _, rows = read_table(root / args.table)
    rows = [row for row in rows if row["id"] == args.id]
    if not rows:
        sys.exit(f"mutants: no row {args.id}")
    return root, rows[0]


def apply_command(args):
    root, row = find_row(args)
    destination = Path(args.destination).resolve()
    copy_tree(root, destination)
    if not apply(destination, row):
        say(f"mutants: {row['id']} is gone, its line is no longer in {row['file']}")
        return 1
    say(f"mutants: {row['id']} applied to {destination / row['file']}")
    return 0


def run_command(args):
    """Apply one row to a copy, run its unit test there and write the result file."""
    root, row = find_row(args)
    folder = Path(args.build).resolve() / row["id"]
    copy = folder / "root"
    copy_tree(root, copy)
    result = "gone"
    if apply(copy, row):
        say(f"mutants: {row['id']} building and running {row['test']}")

        # The unit's own test is the judge, so only the C++ optimization is lowered
        options = [] if row["unit"] in SLOW_SIMULATION else ["OPT_FAST=-O0", "OPT_SLOW=-O0"]
        command = ["timeout", str(args.timeout), "make",
                   "--no-print-directory", "-C", str(copy / row["test"]), "test",
                   f"ROOT={copy}", f"BUILD={folder / 'build'}"] + options
        with (folder / "run.log").open("w") as log:
            code = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        ran = re.search(rf"^{row['unit']}: running", (folder / "run.log").read_text(),
                        re.MULTILINE)
        if code == 0:
            result = "survived"
        elif code == 124:
            result = "timeout"
        else:
            result = "killed" if ran else "no-build"
    (folder.parent / f"{row['id']}.result").write_text(result + "\n")
    say(f"mutants: {row['id']} {result}")
    return 0


def prove(root, build, row):
    """Run the row's eqy proof between the tree and a mutated copy."""
    config = root / "dv" / "mutants" / f"{row['id']}.eqy"
    if not config.exists():
        say(f"{row['id']}: no equivalence proof {config.relative_to(root)}")
        return False
    folder = build / f"{row['id']}-eqy"
    gate = folder / "gate"
    copy_tree(root, gate)
    if not apply(gate, row):
        return False
    text = config.read_text().replace("@GOLD@", str(root)).replace("@GATE@", str(gate))
    (folder / "proof.eqy").write_text(text)
    process = subprocess.run(["eqy", "-f", "-d", "proof", "proof.eqy"], cwd=folder,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (folder / "eqy.log").write_text(process.stdout)
    return process.returncode == 0 and "PASS" in process.stdout


def judge_command(args):
    """Judge every row from its result file; at most two rows may be waived."""
    root = Path(args.root).resolve()
    build = Path(args.build).resolve()
    _, rows = read_table(root / args.table)
    passed = failed = 0
    waived = [row["id"] for row in rows if row["disposition"].startswith("waived")]
    if len(waived) > MAXIMUM_WAIVED:
        say(f"mutants: {len(waived)} rows are waived ({' '.join(waived)}), at most "
            f"{MAXIMUM_WAIVED} may be")
        failed += len(waived) - MAXIMUM_WAIVED
    for row in rows:
        path = build / f"{row['id']}.result"
        result = path.read_text().strip() if path.exists() else "not run"
        disposition = row["disposition"]
        if result == "survived" and disposition.startswith("equivalent"):
            ok = prove(root, build, row)
            verdict = "survived, proved equivalent" if ok else "survived, equivalence proof fails"
        elif result == "survived" and disposition.startswith("waived"):
            ok = True
            verdict = f"survived, {disposition}"
        else:
            ok = result == "killed"
            verdict = result
        passed += ok
        failed += not ok
        say(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {verdict}"
            f" ({'pass' if ok else 'FAIL'})")
    say(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


def drop_command(args):
    root = Path(args.root).resolve()
    comments, rows = read_table(root / args.table)
    kept = [row for row in rows if row["id"] != args.id]
    if len(kept) == len(rows):
        sys.exit(f"mutants: no row {args.id}")
    comments.append(f"# {args.id} left the table: {args.reason}")
    write_table(root / args.table, comments, kept)
    say(f"mutants: {args.id} removed, {len(kept)} rows left")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=str(ROOT), help="repository to read")
    parser.add_argument("--table", default=str(TABLE), help="mutation table")
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("draw", help="draw rows into the table")
    command.add_argument("--seed", type=int, required=True)
    command.add_argument("--count", type=int, default=TOTAL)
    command.set_defaults(handler=draw)

    command = commands.add_parser("apply", help="copy the tree and apply one row")
    command.add_argument("id")
    command.add_argument("destination")
    command.set_defaults(handler=apply_command)

    command = commands.add_parser("run", help="run one row against its unit test")
    command.add_argument("id")
    command.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    command.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds")
    command.set_defaults(handler=run_command)

    command = commands.add_parser("judge", help="judge every row from its result")
    command.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    command.set_defaults(handler=judge_command)

    command = commands.add_parser("drop", help="remove a row that does not build or is gone")
    command.add_argument("id")
    command.add_argument("reason", choices=["it does not build", "its line is gone"])
    command.set_defaults(handler=drop_command)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
