"""Draws, applies and runs the one-line RTL mutants of dv/mutants/table.tsv.

draw N SEED [REV]  add N rows drawn with shuf from lines not yet in the table, half of them control lines;
                   with REV only from the lines added or changed since that commit
run BUILD [ID..]  apply each row (or the named ones) to a copy of the tree and run its test; a row is killed
                 when the test fails
"""
import csv
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]
# Seconds a mutant run may take. A mutant that stalls the command processor leaves each of its 35
# tests to run into the bench's cycle watchdog, which took 331 s with eight mutants running at once.
WALL_LIMIT = 900
ARGUED_LIMIT = 2  # survivors waived by argument alone

# Unit of each RTL file prefix, and the unit test that exercises it
UNIT_OF = [
    ("mdr_cmd_", "cmd_proc"), ("mdr_draw_table", "cmd_proc"), ("mdr_mem_arb", "mem_arb"),
    ("mdr_prim_", "prim_asm"), ("mdr_index_fetch", "prim_asm"), ("mdr_vertex_", "prim_asm"),
    ("mdr_beat_buf", "prim_asm"), ("mdr_setup_route", "setup_route"), ("mdr_line_", "line_setup"),
    ("mdr_recip", "recip"), ("mdr_tri_", "tri_setup"), ("mdr_interp_persp", "interp_persp"),
    ("mdr_bin", "binner"), ("mdr_tile_state", "binner"), ("mdr_tile_sched", "tile_sched"),
    ("mdr_sched_", "tile_sched"), ("mdr_tile_", "tile_buf"), ("mdr_sig", "tile_buf"), ("mdr_raster_hiz", "raster_hiz"),
    ("mdr_raster", "raster"), ("mdr_ahead_queue", "ahead_queue"),
    ("mdr_interp", "interp"), ("mdr_depth", "depth"), ("mdr_color", "color"),
]

# Fault operators, tried in order on a drawn line; the first that applies is used
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"), (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="), (r"(?<![<>=!-])>=", ">"), (r"\+ 1'b1", "- 1'b1"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"(?<![&|])&(?![&])", "|"), (r"\s-\s", " + "),
    (r"\s\+\s", " - "), (r"!(?=[a-z_(])", ""), (r"~(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"\b(valid|ready|state|_q\b|count|ptr|busy|idle|abort|last|full|empty|grant|gnt|"
                     r"stall|done|pending|credit|if\s*\()")


def unit_of(name):
    for prefix, unit in UNIT_OF:
        if name.startswith(prefix):
            return unit
    return None


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("mdr_*.sv")):
        unit = unit_of(path.name)
        if unit is None:
            continue
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if stripped.startswith("`endif"):
                in_assert = False
            if in_assert or stripped.startswith("//") or not stripped:
                continue
            if not re.search(r"(assign|<=|=|if\s*\()", stripped) or stripped.startswith(("input", "output")):
                continue
            if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((path.name, number, kind, text, unit))
    return rows


def changed_lines(rev):
    """Lines of each RTL file that were added or changed since commit rev."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl"], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout
    lines = {}
    name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            name = None if text.endswith("/dev/null") else Path(text[6:]).name
        found = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if found and name:
            first, length = int(found.group(1)), int(found.group(2) or 1)
            lines.setdefault(name, set()).update(range(first, first + length))
    return lines


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def shuffled(items, seed):
    out = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {seed})"], input="\n".join(items) + "\n",
                         capture_output=True, text=True, check=True)
    return [line for line in out.stdout.splitlines() if line]


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def draw(count, seed, since=None):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for c in candidates() if (c[0], c[1]) not in taken]
    if since:
        fresh = changed_lines(since)
        pool = [c for c in pool if c[1] in fresh.get(c[0], ())]
    keys = {f"{c[0]}:{c[1]}": c for c in pool}
    order = shuffled(sorted(keys), seed)
    want = {"control": count // 2, "data": count - count // 2}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)
    for key in order:
        name, number, kind, text, unit = keys[key]
        if want[kind] == 0:
            continue
        new = mutate(text)
        if new is None or new == text:
            continue
        rows.append({"id": str(next_id), "file": name, "line": str(number), "kind": kind,
                     "old": text.strip(), "new": new.strip(), "test": unit})
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def known_failures():
    """Tests that the known-issues list names as failing on the unmutated design."""
    text = (ROOT / "doc" / "known_issues.rst").read_text()
    return set(re.findall(r"^\s*\* - ``(test_\w+\.\w+)``\s*$", text, re.M))


def failures(results):
    """Failed test cases of a mutant's run, leaving out the known failures, which fail without the fault."""
    known = known_failures()
    failed = []
    for path in results:
        for case in ET.parse(path).getroot().iter("testcase"):
            name = f"{case.get('classname')}.{case.get('name')}"
            if (case.find("failure") is not None or case.find("error") is not None) and name not in known:
                failed.append(name)
    return failed


def run_one(row, build):
    work = build / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for part in ("rtl", "dv", "tools", "Makefile", "doc"):
        source = ROOT / part
        if source.is_dir():
            shutil.copytree(source, work / part, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, work / part)
    target = work / "rtl" / row["file"]
    if not target.exists():
        return row, "gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that moved is found again by its text when it occurs once in the file
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return row, "gone"
        number = places[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    try:
        result = subprocess.run(["make", "--no-print-directory", f"unit-{row['test']}", f"BUILD={work / 'build'}"],
                                cwd=work, capture_output=True, text=True, timeout=WALL_LIMIT)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        # A wall-clock time-out is no kill: only the testbench's own cycle watchdog counts
        shutil.rmtree(work / "rtl")
        return row, "time-out"

    (build / f"m{row['id']}.log").write_text(log)
    sim_logs = "".join(path.read_text(errors="replace") for path in (work / "build" / "test").rglob("*.log"))
    results = list((work / "build" / "test").rglob("results_*.xml"))
    if "cocotb.regression" not in sim_logs:
        verdict = "build error"
    elif failures(results):
        verdict = "killed"
    elif results:
        verdict = "survived"
    else:
        verdict = "no result"
    shutil.rmtree(work / "rtl")
    return row, verdict


def run(build, only=()):
    build = Path(build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = [row for row in read_table() if not only or row["id"] in only]
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, build), rows))
    killed = 0
    survivors = []
    for row, verdict in outcomes:
        print(f"{row['id']:>3} {row['kind']:<7} {row['file']}:{row['line']} {verdict}")
        if verdict == "killed":
            killed += 1
        elif verdict in ("survived", "no result", "time-out"):
            survivors.append(row["id"])
    disposition = waivers()
    unexpected = [mutant for mutant in survivors if mutant not in disposition]
    equivalent = [mutant for mutant in survivors if disposition.get(mutant) == "proved"]
    argued = [mutant for mutant in survivors if disposition.get(mutant) == "argued"]
    print(f"killed {killed} of {len(outcomes)}; survivors {' '.join(survivors) or 'none'}")
    print(f"proved equivalent {len(equivalent)} ({' '.join(equivalent) or 'none'}); "
          f"waived by argument {len(argued)} ({' '.join(argued) or 'none'}) against a limit of {ARGUED_LIMIT}; "
          f"not waived {len(unexpected)} ({' '.join(unexpected) or 'none'})")
    over = max(0, len(argued) - ARGUED_LIMIT)
    print(f"{killed} passed, {len(unexpected) + over} failed")
    sys.exit(1 if unexpected or over else 0)


def proved(result):
    """A proof counts only when every step of its kept result passed and the run ended with status zero."""
    path = ROOT / "dv" / "mutants" / result
    if not result or not path.is_file():
        return False
    lines = path.read_text().splitlines()
    done = [line for line in lines if "DONE (" in line]
    return (bool(lines) and lines[-1].strip() == "exit 0" and bool(done)
            and all("DONE (PASS, rc=0)" in line for line in done))


def waivers():
    """Disposition of each waived row: proved when its proof result passes, otherwise argued."""
    path = ROOT / "dv" / "mutants" / "waivers.tsv"
    if not path.exists():
        return {}
    with path.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    return {row["id"]: "proved" if proved(row.get("proof") or "") else "argued" for row in rows}


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(int(sys.argv[2]), int(sys.argv[3]), sys.argv[4] if len(sys.argv) > 4 else None)
    elif sys.argv[1] == "run":
        run(sys.argv[2], set(sys.argv[3:]))
    else:
        sys.exit(__doc__)
