#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs each against the test named in its row."""

import argparse
import ast
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
from run_tests import find_benches, list_tests  # noqa: E402

COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
HEADER = """\
# Mutants: deliberate one-line test bugs. make mutants applies each row to a copy of rtl/ under
# build/mutants and runs the test of its row; the design in rtl/ is never changed.
# Rows are drawn once by scripts/mutants.py draw (shuf, seed below) and later draws only add rows.
# A row leaves the table only when it no longer builds or its line is gone.
"""
EXCLUDED = re.compile(r"hdp_(top|ram_sp|ram_1r1w)\.sv$|_(if|pkg|rom)\.sv$")
CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*_state|next_\w+|\w*count\w*|\w*cnt\w*|\w*valid\w*|\w*ready\w*|\w*req\w*|"
    r"\w*ack\w*|\w*busy\w*|\w*done\w*|\w*start\w*|\w*last\w*|\w*armed\w*|\w*grant\w*|\w*full\w*|"
    r"\w*empty\w*|\w*ptr\w*|\w*head\w*|\w*tail\w*|\w*_en|\w*enable\w*|\w*swap\w*|\w*timeout\w*|"
    r"\w*finish\w*|\w*staged\w*|\w*shadow\w*|\w*converged\w*|\w*lease\w*|\w*abort\w*)\b"
    r"|1'b[01]\s*;"
)
# Constant table entries and reset branches make weak mutants, and a line needs an assignment or a
# condition for any operator to mean something.
TABLE_ENTRY = re.compile(r"^\s*\d+'[dhb][0-9a-fA-F_]+\s*:")
STATEMENT = re.compile(r"(<=|(?<![=!<>])=(?!=)|\bif\s*\()")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
    r"inout\b|logic\b|bit\b|int\b|genvar\b|end\b|endcase|begin\b|else\s*begin\s*$|default\s*:\s*;|"
    r"assert\b|assume\b|cover\b|\)|\.)"
)


# OPERATORS
# Each takes a line and returns the faulty line or None when it does not apply.
def split_assignment(line):
    """Splits a statement into its target with the assignment operator, its expression and its comment."""
    code, _, comment = line.partition("//")
    comment = "//" + comment if comment else ""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", code)
    if not match:
        return None
    return code[: match.end()], code[match.end():], comment


def swap_operator(line):
    parts = split_assignment(line)
    if not parts:
        return None
    target, expression, comment = parts
    pairs = [(" + ", " - "), (" - ", " + "), (" && ", " || "), (" || ", " && "), (" & ", " | "),
             (" | ", " & "), (" ^ ", " & "), (" < ", " <= "), (" > ", " >= "), (" >= ", " > "),
             (" == ", " != "), (" != ", " == "), (" << ", " >> "), (" >> ", " << ")]
    for old, new in pairs:
        if old in expression:
            return target + expression.replace(old, new, 1) + comment
    return None


def constant_off_by_one(line):
    code, _, comment = line.partition("//")
    comment = "//" + comment if comment else ""
    sized = re.search(r"(\d+)'d(\d+)\b", code)
    if sized:
        width, value = int(sized.group(1)), int(sized.group(2))
        value = value + 1 if value + 1 < (1 << width) else value - 1
        return code[: sized.start()] + f"{width}'d{value}" + code[sized.end():] + comment
    plain = re.search(r"(?<![\w'.])(\d+)(?![\w'.])", code)
    if plain:
        return code[: plain.start()] + str(int(plain.group(1)) + 1) + code[plain.end():] + comment
    return None


def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\((.*)\)\s*(begin)?\s*$", line.split("//")[0])
    if match:
        start, end = match.span(2)
        return line[:start] + "!(" + match.group(2) + ")" + line[end:]
    parts = split_assignment(line)
    if parts and "?" in parts[1]:
        target, expression, comment = parts
        condition, _, rest = expression.partition("?")
        return f"{target} !({condition.strip()}) ?{rest}{comment}"
    return None


def swap_index(line):
    indexes = list(re.finditer(r"\[([^\[\]:]+)\]", line.split("//")[0]))
    for first in range(len(indexes)):
        for second in range(first + 1, len(indexes)):
            a, b = indexes[first], indexes[second]
            if a.group(1).strip() != b.group(1).strip():
                return (line[: a.start(1)] + b.group(1) + line[a.end(1): b.start(1)] + a.group(1)
                        + line[b.end(1):])
    return None


def drop_term(line):
    code, _, comment = line.partition("//")
    match = re.search(r"(\s[-+|&^]\s[^-+|&^;]+?)(\)*\s*;)\s*$", code)
    if not match or "=" not in code[: match.start()]:
        return None
    if match.group(1).count("(") != match.group(1).count(")"):
        return None
    return code[: match.start(1)] + match.group(2) + (("//" + comment) if comment else "")


def flip_bit(line):
    for old, new in (("1'b0", "1'b1"), ("1'b1", "1'b0")):
        if old in line.split("//")[0]:
            return line.replace(old, new, 1)
    return None


OPERATORS = [swap_operator, constant_off_by_one, invert_condition, swap_index, drop_term, flip_bit]


def unit_files():
    """Maps each RTL file to its unit by the unit file lists rtl/hdp_<unit>.f."""
    owner = {}
    for file_list in sorted(Path("rtl").glob("hdp_*.f")):
        unit = file_list.stem[len("hdp_"):]
        if unit == "top":
            continue
        for entry in file_list.read_text().split():
            name = Path(entry).name
            if name.startswith(f"hdp_{unit}") or name not in owner:
                owner[name] = unit
    return owner


def read_table(path):
    rows = []
    seed = None
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.startswith("# seed "):
                seed = line.split()[2]
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, seed


def write_table(path, rows, seeds):
    lines = [HEADER.rstrip()]
    lines += [f"# seed {seed}" for seed in seeds]
    lines.append("\t".join(COLUMNS))
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def shuf(lines, count, seed, scratch):
    """Draws with shuf, fed by a key stream from the seed so that the draw can be repeated."""
    scratch.write_text("\n".join(lines) + "\n")
    stream = f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 < /dev/zero 2> /dev/null"
    command = f"shuf -n {count} --random-source=<({stream}) {scratch}"
    result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def changed_lines(revision):
    """(file, line) of every RTL line that is new or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], check=True,
                          capture_output=True, text=True).stdout
    lines = set()
    current = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and current:
            added = text.split()[2][1:].split(",")
            first, count = int(added[0]), int(added[1]) if len(added) > 1 else 1
            lines.update((current, number) for number in range(first, first + count))
    return lines


def draw(args):
    table = Path(args.table)
    rows, _ = read_table(table)
    seeds = [line.split()[2] for line in (table.read_text().splitlines() if table.is_file() else [])
             if line.startswith("# seed ")]
    taken = {(row["file"], row["line"]) for row in rows}
    owner = unit_files()
    picker = random.Random(args.seed)

    # CANDIDATE LINES
    # With --since, only lines added or changed after that revision are drawn, so that new logic
    # joins the table by added rows.
    # With --units, only the files of those units are drawn, so that every unit gets its share.
    recent = changed_lines(args.since) if args.since else None
    units = args.units.split() if args.units else None
    candidates = {"control": [], "datapath": []}
    drawable = set()
    for path in sorted(Path("rtl").glob("hdp_*.sv")):
        if EXCLUDED.search(path.name):
            continue
        unit = owner.get(path.name, path.stem[len("hdp_"):].split("_")[0])
        if units is not None and unit not in units:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or not text.strip() or (str(path), str(number)) in taken:
                continue
            if recent is not None and (str(path), number) not in recent:
                continue
            if TABLE_ENTRY.match(text) or not STATEMENT.search(text) or "rst_n" in text:
                continue
            if re.match(r"^\s*for\s*\(", text):
                continue
            if not any(operator(text) for operator in OPERATORS):
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "datapath"
            candidates[kind].append(f"{path}:{number}")
            drawable.add(unit)
    for kind, lines in candidates.items():
        print(f"{len(lines)} {kind} lines to draw from")
    missing = sorted(set(units or []) - drawable)
    if missing:
        print(f"mutants: no line of {' '.join(missing)} to draw from; nothing drawn")
        return 1

    # DRAW
    scratch = Path(args.scratch)
    scratch.mkdir(parents=True, exist_ok=True)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind in ("control", "datapath"):
        share = args.count // 2 + (args.count % 2 if kind == "control" else 0)
        if not candidates[kind]:
            continue
        for entry in sorted(shuf(candidates[kind], share, args.seed, scratch / f"{kind}.txt"),
                            key=lambda item: (item.split(":")[0], int(item.split(":")[1]))):
            file, number = entry.rsplit(":", 1)
            text = Path(file).read_text().splitlines()[int(number) - 1]
            usable = [operator for operator in OPERATORS if operator(text)]
            mutated = picker.choice(usable)(text)
            unit = owner.get(Path(file).name, Path(file).stem[len("hdp_"):].split("_")[0])
            bench = Path("dv/unit") / unit
            test = f"test_{unit}" if (bench / f"test_{unit}.py").is_file() else "test_*"
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": file,
                         "line": number, "old": text.strip(), "new": mutated.strip(), "test": test})
            next_id += 1
    write_table(table, rows, seeds + [str(args.seed)])
    print(f"{table}: {len(rows)} rows; review the test column before the first run")
    return 0


def apply(row, root):
    """Copies the repository's sources into root and replaces the row's line there."""
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    for name in ("rtl", "dv", "lint", "syn", "tools", "scripts", "formal"):
        if Path(name).exists():
            shutil.copytree(name, root / name, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy("Makefile", root / "Makefile")
    target = root / row["file"]
    lines = target.read_text().split("\n")
    number = int(row["line"]) - 1
    # Edits above the line move it; a line whose text appears once elsewhere in its file has moved.
    if number >= len(lines) or lines[number].strip() != row["old"]:
        places = [k for k, line in enumerate(lines) if line.strip() == row["old"]]
        if len(places) != 1:
            return False
        number = places[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    target.write_text("\n".join(lines))
    return True


def module_tests(module):
    """Tests of a module as make test splits them, in the order of its source."""
    benches, _ = find_benches([])
    for bench, modules in benches.items():
        if module in modules:
            return list_tests(bench, module)
    return []


def run_test(root, test, args, venv):
    """Verdict of one make test run in a mutated copy, and its output."""
    # BUILD is named, because a calling make passes its own on to this one.
    command = ["make", "-s", "--no-print-directory", "-C", str(root), "test", "BUILD=build", f"SIM={args.sim}",
               f"VENV={venv}", f"ONLY={test}", "KNOWN_FAILURES=/dev/null", f"TIMEOUT={args.timeout}",
               f"JOBS={args.inner_jobs}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout + 300)
    except subprocess.TimeoutExpired:
        return "time-out", f"{test}: time-out\n"
    output = f"=== {test}\n{result.stdout}{result.stderr}"
    summary_file = root / "build/test" / args.sim / "summary.json"
    summary = json.loads(summary_file.read_text()) if summary_file.is_file() else []
    statuses = {entry["status"] for entry in summary}
    failed = any(outcome == "failed" for entry in summary for _, outcome in entry["cases"])
    if not summary or "build" in statuses:
        return "build error", output
    if "timeout" in statuses:
        return "time-out", output
    if failed or "error" in statuses:
        return "killed", output
    return "survived", output


PROOF_COLUMNS = ["id", "top", "parameters", "sources", "control_line", "control_old", "control_new", "result",
                 "digest"]
PROOF_TABLE = Path("formal/mutants/proofs.tsv")
OPEN_LIST = Path("dv/mutants_open.txt")
SAT_STRATEGY = re.compile(r"^\s*use\s+sat\b", re.MULTILINE)


def read_proofs(path):
    proofs = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] != "id":
                proofs[fields[0]] = dict(zip(PROOF_COLUMNS, fields))
    return proofs


def replace_line(lines, number, old, new):
    """Puts new in place of old at the line number, or at the one line elsewhere that holds old."""
    index = number - 1
    if index >= len(lines) or lines[index].strip() != old:
        places = [k for k, line in enumerate(lines) if line.strip() == old]
        if len(places) != 1:
            return False
        index = places[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    return True


def record_proofs(path, verdicts, digests):
    """Writes the verdict of each row, with the digest of what its proof read when it started."""
    lines = path.read_text().split("\n")
    for index, line in enumerate(lines):
        fields = line.split("\t")
        fields += [""] * (len(PROOF_COLUMNS) - len(fields))
        if fields[0] == "id":
            lines[index] = "\t".join(PROOF_COLUMNS)
        elif fields[0] in verdicts:
            verdict = verdicts[fields[0]]
            fields[PROOF_COLUMNS.index("result")] = "proved" if verdict == "equivalent" else verdict
            fields[PROOF_COLUMNS.index("digest")] = digests.get(fields[0], "")
            lines[index] = "\t".join(fields)
    path.write_text("\n".join(lines))


def proof_sources(root, proof):
    """Source files of a proof job, with file lists expanded, each once and in order."""
    files = []
    for entry in proof["sources"].split():
        if entry.endswith(".f"):
            files += [word for word in re.sub(r"(//|#).*", "", (root / entry).read_text()).split()]
        else:
            files.append(entry)
    return list(dict.fromkeys(files))


def write_proof_jobs(root, row, proof):
    """Writes the gold, mutant and control files of a row and a job folder for the mutant and the control."""
    folder = root / "build/proof" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    design = (root / row["file"]).read_text().split("\n")
    # The copy holds the mutant, so the design is the row's line put back.
    gold = list(design)
    if not replace_line(gold, int(row["line"]), row["new"], row["old"]):
        return None, "row line not found"
    gate = list(design)
    control = list(gold)
    if not replace_line(control, int(proof["control_line"]), proof["control_old"], proof["control_new"]):
        return None, "control line not found"
    sources = proof_sources(root, proof)
    if row["file"] not in sources:
        return None, f"{row['file']} is not among the sources of the proof"
    jobs = {}
    for name, text in (("gold", gold), ("gate", gate), ("control", control)):
        copy = folder / "files" / name / Path(row["file"]).name
        copy.parent.mkdir(parents=True, exist_ok=True)
        copy.write_text("\n".join(text))
    for job, candidate in (("mutant", "gate"), ("control", "control")):
        job_folder = folder / job
        job_folder.mkdir(parents=True)
        for side, name in (("gold", "gold"), ("gate", candidate)):
            paths = [str((folder / "files" / name / Path(source).name).resolve()) if source == row["file"]
                     else str((root / source).resolve()) for source in sources]
            (job_folder / f"{side}.f").write_text("\n".join(paths) + "\n")
        jobs[job] = job_folder
    return jobs, None


def run_proof(root, job_folder, proof, threads, timeout):
    """Exit code of the equivalence check of one job folder: 0 equal, 1 not equal, other no answer."""
    parameters = "" if proof["parameters"] == "-" else proof["parameters"]
    command = ["make", "-s", "--no-print-directory", "-C", str(root), "mutant-proof", "BUILD=build",
               f"PROOF_DIR={job_folder.resolve()}", f"PROOF_TOP={proof['top']}", f"PROOF_PARAMS={parameters}",
               f"PROOF_THREADS={threads}", f"PROOF_WALL={timeout}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout + 600)
    except subprocess.TimeoutExpired:
        return None, "time-out\n"
    verdict = job_folder / "verdict"
    code = int(verdict.read_text().strip()) if verdict.is_file() else None
    return code, result.stdout + result.stderr


# RECORD DIGESTS
# A recorded proof or long-run kill stands only while what its run read is unchanged. The digest
# covers the row and job fields and the contents of every file, in path order.
def digest(files, fields=()):
    hashed = hashlib.sha256()
    for field in fields:
        hashed.update(f"field\0{field}\0".encode())
    for file in sorted(set(files)):
        path = Path(file)
        hashed.update(f"file\0{file}\0".encode())
        hashed.update(path.read_bytes() if path.is_file() else b"\0missing\0")
    return hashed.hexdigest()[:16]


def module_file(name, roots):
    """File of a dotted module name under the first root that has it, or None."""
    parts = name.split(".")
    for root in roots:
        for candidate in (root.joinpath(*parts).with_suffix(".py"), root.joinpath(*parts, "__init__.py")):
            if candidate.is_file():
                return candidate
    return None


def imported_files(start, roots):
    """The module at start and every project module it imports, transitively, found under roots in the
    order of the test's PYTHONPATH. Packages bring their __init__.py, and relative imports are resolved
    from the importing file."""
    found = []
    pending = [start]
    while pending:
        path = pending.pop()
        if path in found:
            continue
        found.append(path)
        tree = ast.parse(path.read_text(), filename=str(path))
        names = []
        for node in ast.walk(tree):
            if isinstance(node, ast.Import):
                names += [(alias.name, path.parent, 0) for alias in node.names]
            elif isinstance(node, ast.ImportFrom):
                base = node.module or ""
                names.append((base, path.parent, node.level))
                names += [(f"{base}.{alias.name}" if base else alias.name, path.parent, node.level)
                          for alias in node.names]
        for name, folder, level in names:
            if level:
                anchor = folder
                for _ in range(level - 1):
                    anchor = anchor.parent
                search = [anchor]
            else:
                search = roots
            parts = name.split(".") if name else []
            # Each leading package of a dotted name is imported too.
            for depth in range(1, len(parts) + 1):
                file = module_file(".".join(parts[:depth]), search)
                if file is not None and file not in found:
                    pending.append(file)
            if not parts and level:
                file = folder.joinpath(*([".."] * (level - 1)), "__init__.py").resolve()
                if file.is_file():
                    pending.append(file.relative_to(Path.cwd().resolve()))
    return found


def long_digest(row):
    """Digest of a long-run kill: the test's module, the project modules it imports and the row's RTL
    file, as the design has it."""
    module = row["test"].partition(".")[0]
    sources = sorted(Path("dv").rglob(f"{module}.py"))
    if len(sources) != 1:
        return ""
    # The simulator runs the test with its bench folder, dv and dv/model on PYTHONPATH, in that order.
    roots = [sources[0].parent, Path("dv"), Path("dv/model")]
    files = [str(path) for path in imported_files(sources[0], roots)] + [row["file"]]
    return digest(files, [row[column] for column in ("file", "line", "old", "new", "test")])


def recipe(make_file, target):
    """The rule of one make target: its line and the recipe lines below it."""
    lines = Path(make_file).read_text().splitlines() if Path(make_file).is_file() else []
    for index, line in enumerate(lines):
        if line.startswith(f"{target}:"):
            end = index + 1
            while end < len(lines) and lines[end].startswith("\t"):
                end += 1
            return "\n".join(lines[index:end])
    return ""


JOB_FILE = re.compile(r"(?<![\w/.-])((?:rtl|formal|dv|syn|scripts)/[\w/.-]+\.(?:sv|svh|v|f|py))\b")


def proof_digest(row, proof):
    """Digest of a proof: every file of the repository that its job reads, the row's RTL file as the
    design has it, and the row's and the control's fields. An eqy job is read with the files that its
    scripts name, apply.py among them, and an equivalence job with its sources and the make rule that
    runs the checker."""
    fields = [row[column] for column in ("file", "line", "old", "new", "test")]
    fields += [proof.get(column, "") for column in PROOF_COLUMNS[1:7]]
    files = [row["file"]]
    if row["test"].startswith("eqy:"):
        job = row["test"][len("eqy:"):]
        text = Path(job).read_text() if Path(job).is_file() else ""
        files += [job] + [name for name in JOB_FILE.findall(text) if not name.startswith("build/")]
    else:
        files += [entry for entry in proof["sources"].split()] + proof_sources(Path("."), proof)
        fields.append(recipe("tools/flow.mk", "mutant-proof"))
    return digest(files, fields)


def line_holds(row):
    """True when the row's line number still holds its old text in rtl/."""
    lines = Path(row["file"]).read_text().split("\n") if Path(row["file"]).is_file() else []
    number = int(row["line"]) - 1
    return number < len(lines) and lines[number].strip() == row["old"]


def is_proof(row):
    return row["test"] == "equivalence" or row["test"].startswith("eqy:")


def standing_proof(row, proofs):
    """Verdict of an equivalence row in a run without proofs, from what the proof rests on."""
    if not line_holds(row):
        return f"not judged (line {row['line']} no longer holds the old text)"
    proof = proofs.get(row["id"])
    if proof is None or not all(proof.get(column) for column in PROOF_COLUMNS[:-1]):
        return "not judged (no proof job and control in formal/mutants/proofs.tsv)"
    if proof["result"] != "proved":
        return f"not proved (make mutant-proofs recorded: {proof['result']})"
    if not proof.get("digest"):
        return "not judged (make mutant-proofs recorded no digest)"
    control = dict(row, line=proof["control_line"], old=proof["control_old"])
    if not line_holds(control):
        return f"not judged (line {proof['control_line']} no longer holds the control's old text)"
    if row["test"].startswith("eqy:"):
        job = Path(row["test"][len("eqy:"):])
        text = job.read_text() if job.is_file() else ""
        if not text:
            return "not judged (no eqy job)"
        if SAT_STRATEGY.search(text):
            return "not proved (sat strategy refused)"
        if Path(row["file"]).name not in text:
            return f"not judged ({job} does not read {row['file']})"
    elif row["file"] not in proof_sources(Path("."), proof):
        return f"not judged ({row['file']} is not among the sources of the proof)"
    if proof["digest"] != proof_digest(row, proof):
        return "not judged (a file that the proof reads changed since make mutant-proofs recorded it)"
    return STANDING


STANDING = "equivalent (proved by make mutant-proofs)"

LONG_COLUMNS = ["id", "file", "line", "old", "new", "test", "digest", "result", "seconds"]
LONG_TABLE = Path("dv/mutants_long.tsv")
LONG_STANDING = "killed (recorded by make mutants-long)"


def is_long(row, patterns):
    """True when the row's test is one of the make test-long selection."""
    module, _, name = row["test"].partition(".")
    for pattern in patterns:
        module_pattern, _, test_pattern = pattern.partition(".")
        if fnmatch.fnmatch(module, module_pattern) and (not test_pattern or fnmatch.fnmatch(name, test_pattern)):
            return True
    return False


def read_long(path):
    records = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if line.strip() and not line.startswith("#") and fields[0] != "id":
                records[fields[0]] = dict(zip(LONG_COLUMNS, fields))
    return records


def record_long(path, row, verdict, seconds, started_digest):
    """Keeps one record per row, the last run's, with the digest of what it read when it started."""
    records = read_long(path)
    records[row["id"]] = dict({column: row[column] for column in LONG_COLUMNS[:6]},
                              digest=started_digest, result=verdict, seconds=f"{seconds:.0f}")
    lines = ["\t".join(LONG_COLUMNS)]
    lines += ["\t".join(record.get(column, "") for column in LONG_COLUMNS)
              for _, record in sorted(records.items(), key=lambda item: int(item[0][1:]))]
    path.write_text("\n".join(lines) + "\n")


def standing_long(row, records):
    """Verdict of a row judged by a long test in a run that leaves long tests out."""
    if not line_holds(row):
        return f"not judged (line {row['line']} no longer holds the old text)"
    record = records.get(row["id"])
    if record is None:
        return "not judged (no run recorded by make mutants-long)"
    if any(record.get(column) != row[column] for column in ("file", "line", "old", "new", "test")):
        return "not judged (the row changed since make mutants-long recorded it)"
    if not record.get("digest") or record["digest"] != long_digest(row):
        return ("not judged (the test, a module it imports or the row's file changed since make mutants-long "
                "recorded the row)")
    if not record["result"].startswith("killed"):
        return f"not killed (make mutants-long recorded: {record['result']})"
    return LONG_STANDING


def check(args):
    rows, _ = read_table(Path(args.table))
    moved = [row for row in rows if not line_holds(row)]
    for row in moved:
        print(f"{row['id']} {row['file']}:{row['line']} does not hold: {row['old']}")
    print(f"mutants: {len(rows) - len(moved)} of {len(rows)} rows hold their old text at their line")
    return 1 if moved or not rows else 0


def history_entries(summary_file):
    try:
        entries = json.loads(summary_file.read_text())
        return [entry for entry in entries if "id" in entry and "seconds" in entry]
    except (OSError, ValueError, TypeError):
        return []


def run(args):
    rows, _ = read_table(Path(args.table))
    if not rows:
        print(f"mutants: {args.table} has no rows (draw them with make mutants-draw)")
        return 1
    if args.units:
        units = args.units.split()
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        ids = args.ids.split()
        rows = [row for row in rows if row["id"] in ids]
    # A row may be run against another test for a report. Such a verdict is not the row's, so it is
    # not recorded.
    if args.test:
        rows = [dict(row, test=args.test) for row in rows if not is_proof(row) and row["test"] != "waived"]
    # Rows judged by a long test run only in make mutants-long, which records each verdict. Any other
    # run accepts that record while the row's line holds its old text.
    long_patterns = args.long.replace(",", " ").split() if args.long else []
    if args.long_runs:
        rows = [row for row in rows if is_long(row, long_patterns)]
    # Proofs take up to 75 minutes a row, so they run only in make mutant-proofs. Any other run checks
    # that the line, the control and the job of a proved row are still those that were proved.
    if args.proofs:
        rows = [row for row in rows if is_proof(row)]
    if not rows:
        print("mutants: no row matches the units or ids asked for")
        return 1

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    proofs = read_proofs(PROOF_TABLE)
    long_records = read_long(LONG_TABLE)
    venv = Path(args.venv).resolve()
    # Rows run side by side and each takes what is left of the jobs, so two cores run two rows.
    side_by_side = max(1, min(args.jobs, len(rows)))
    args.inner_jobs = max(1, args.jobs // side_by_side)
    # An equivalence proof runs its partitions in parallel, on its share of the jobs.
    proof_jobs = args.inner_jobs
    args.jobs = side_by_side

    def judge(row):
        root = out / row["id"]
        if is_proof(row) and not args.proofs:
            return standing_proof(row, proofs)
        if is_long(row, long_patterns) and not args.long_runs and not args.test:
            return standing_long(row, long_records)
        if not apply(row, root):
            return "line gone"
        if row["test"] == "waived":
            return "waived"
        # A proof counts only when the same job, run on the control mutant of its row, finds the
        # difference. A job without a control, or one that settles partitions by the sat strategy,
        # whose induction from an unknown state has passed a mutant that is not equivalent, is refused.
        if row["test"] == "equivalence":
            proof = proofs.get(row["id"])
            if proof is None:
                return "not proved (no job in formal/mutants/proofs.tsv)"
            jobs, problem = write_proof_jobs(root, row, proof)
            if problem:
                return f"not proved ({problem})"
            log = []
            codes = {}
            for job in ("mutant", "control"):
                codes[job], output = run_proof(root, jobs[job], proof, proof_jobs, args.timeout)
                log.append(f"=== {job}\n{output}")
                if job == "mutant" and codes[job] != 0:
                    break
            (root / "test.log").write_text("".join(log))
            if codes["mutant"] == 1:
                return "not equivalent"
            if codes["mutant"] != 0:
                return f"not proved (no answer, exit {codes['mutant']})"
            if codes["control"] != 1:
                return f"not proved (control not refused, exit {codes['control']})"
            return "equivalent"
        if row["test"].startswith("eqy:"):
            job = row["test"][len("eqy:"):]
            text = (root / job).read_text() if (root / job).is_file() else ""
            if not text:
                return "not proved (no eqy job)"
            if SAT_STRATEGY.search(text):
                return "not proved (sat strategy refused)"
            if row["id"] not in proofs:
                return "not proved (no control in formal/mutants/proofs.tsv)"
            log = []
            codes = {}
            for side, environment in (("mutant", {}), ("control", {"MUTANT_CONTROL": "1"})):
                try:
                    result = subprocess.run(["eqy", "-f", "-j", str(proof_jobs), "-d", f"build/eqy/{side}", job],
                                            cwd=root, capture_output=True, text=True, timeout=args.timeout,
                                            env={**os.environ, **environment})
                except subprocess.TimeoutExpired:
                    return f"time-out ({side})"
                log.append(f"=== {side}\n{result.stdout}{result.stderr}")
                refused = "Failed to prove equivalence of partition" in result.stdout
                codes[side] = 0 if result.returncode == 0 else (1 if refused else 2)
                if side == "mutant" and codes[side] != 0:
                    break
            (root / "test.log").write_text("".join(log))
            if codes["mutant"] != 0:
                return "not proved"
            if codes["control"] != 1:
                return "not proved (control not refused)"
            return "equivalent"
        # A row that names a whole module runs its tests one at a time and stops at the first kill.
        tests = [row["test"]]
        if "." not in row["test"] and "*" not in row["test"]:
            tests = [f"{row['test']}.{name}" for name in module_tests(row["test"])] or tests
        log = []
        for test in tests:
            verdict, output = run_test(root, test, args, venv)
            log.append(output)
            if verdict != "survived":
                break
        (root / "test.log").write_text("".join(log))
        if verdict == "killed" and len(tests) > 1:
            return f"killed by {test}"
        return verdict

    def started_digest(row):
        """Digest of what a recorded run reads, taken before the copy is made."""
        if args.test:
            return ""
        if args.proofs and row["id"] in proofs:
            return proof_digest(row, proofs[row["id"]])
        if args.long_runs:
            return long_digest(row)
        return ""

    def timed(row):
        started = time.monotonic()
        started_with = started_digest(row)
        verdict = judge(row)
        return verdict, round(time.monotonic() - started, 1), started_with

    # Rows run side by side, each in its own copy of the sources. The rows that took longest in the
    # last run start first, and without a last run the proofs do.
    summary_file = out / "summary.json"
    history = {entry["id"]: entry["seconds"] for entry in history_entries(summary_file)}
    order = sorted(rows, key=lambda row: (-history.get(row["id"], 0.0), not is_proof(row),
                                          row["test"] == "waived"))
    results = []
    times = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (verdict, seconds, started_with) in zip(order, pool.map(timed, order)):
            results.append((row, verdict))
            times.append({"id": row["id"], "verdict": verdict, "seconds": seconds})
            print(f"{row['id']} {row['unit']:8} {row['file']}:{row['line']} {row['test']}: {verdict} "
                  f"({seconds:.0f} s)", flush=True)
            # A proof run records each verdict in the result column of its proof as it ends, which is
            # what a run without proofs accepts.
            if args.proofs and not args.test:
                record_proofs(PROOF_TABLE, {row["id"]: verdict}, {row["id"]: started_with})
            if args.long_runs and not args.test:
                record_long(LONG_TABLE, row, verdict, seconds, started_with)

    # A run without proofs keeps the times of the last proof run.
    kept = [entry for entry in history_entries(summary_file) if entry["id"] not in {row["id"] for row in rows}]
    summary_file.write_text(json.dumps(kept + times, indent=1))

    killed = sum(verdict.startswith("killed") for _, verdict in results)
    equivalent = sum(verdict == "equivalent" for _, verdict in results)
    standing = sum(verdict == STANDING for _, verdict in results)
    long_standing = sum(verdict == LONG_STANDING for _, verdict in results)
    waived = sum(verdict == "waived" for _, verdict in results)
    survived = sum(verdict == "survived" for _, verdict in results)
    other = len(results) - killed - equivalent - standing - waived - survived
    print(f"{killed} killed ({long_standing} of them by make mutants-long), {equivalent} proved equivalent "
          f"in this run, {standing} equivalent by "
          f"make mutant-proofs, {waived} waived, {survived} survived, "
          f"{other} not judged (build error, time-out, line gone, proof failed)")
    # The reasons for a waiver are in dv/mutants.rst, and the whole table may hold two at most.
    all_waived = sum(row["test"] == "waived" for row in read_table(Path(args.table))[0])
    if all_waived > 2:
        print(f"mutants: {all_waived} rows are waived, two are allowed")
        return 1
    # Rows listed as open, each with its reason, are reported but do not fail the run, as listed
    # test failures do not. A listed row that is now killed or proved is reported so that its line
    # can leave the list.
    listed = read_open(OPEN_LIST)
    accepted = ("killed", "equivalent", STANDING, "waived")
    open_rows = [row["id"] for row, verdict in results
                 if not verdict.startswith(accepted) and row["id"] in listed]
    for row, verdict in results:
        if row["id"] in listed and verdict.startswith(accepted):
            print(f"mutants: {row['id']} is listed in {OPEN_LIST} but is now {verdict}")
        if row["id"] in open_rows:
            print(f"open (listed): {row['id']} {verdict}: {listed[row['id']]}")
    judged = killed + equivalent + standing + waived + len(open_rows)
    return 0 if judged == len(results) else 1


def read_open(path):
    """Row id to reason, from the list of rows left open."""
    rows = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                row_id, _, reason = line.partition(" ")
                if not reason.strip():
                    raise SystemExit(f"mutants: {path}: {row_id} has no reason")
                rows[row_id] = reason.strip()
    return rows


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--table", required=True)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--scratch", default="build/mutants-draw")
    drawing.add_argument("--since", help="draw only from RTL lines changed after this git revision")
    drawing.add_argument("--units", help="draw only from the files of these units, space separated")
    running = commands.add_parser("run")
    running.add_argument("--table", required=True)
    running.add_argument("--out", required=True)
    running.add_argument("--sim", required=True)
    running.add_argument("--venv", required=True)
    running.add_argument("--units")
    running.add_argument("--ids")
    running.add_argument("--jobs", type=int, default=os.cpu_count())
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--proofs", action="store_true", help="run the equivalence proofs and nothing else")
    running.add_argument("--long", help="the make test-long selection, module or module.test patterns")
    running.add_argument("--long-runs", action="store_true", help="run the rows judged by a long test and nothing else")
    running.add_argument("--test", help="run the rows against this test instead, recording nothing")
    checking = commands.add_parser("check")
    checking.add_argument("--table", required=True)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
