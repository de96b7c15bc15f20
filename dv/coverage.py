"""Runs the top-level tests on Verilator with line and branch coverage and reports the totals."""
import multiprocessing
import os
import re
import subprocess
from concurrent.futures import ProcessPoolExecutor
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

root = Path(__file__).resolve().parents[1]
TARGET = 90.0
build = Path(sys.argv[1]).resolve()
modules = sys.argv[2:]


def filelist_sources(path):
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("-", "+")):
            sources.append(str((path.parent / line).resolve()))
    return sources


runner = get_runner("verilator")
runner.build(
    sources=filelist_sources(root / "rtl" / "mdr_rast.f"),
    hdl_toplevel="mdr_rast",
    build_dir=build,
    build_args=["--coverage-line", "--coverage-user", "--assert", "-Wno-fatal", "-Wno-lint",
                "-Wno-style", "-O2"],
    always=False,
)
# The runner hands its own sys.path to the simulator as PYTHONPATH
sys.path[:0] = [str(root / "dv" / "tb"), str(root / "dv" / "tests")]


def run(module):
    """One test module in a folder of its own, so that the modules run side by side. Each worker is
    forked with its own copy of the built runner."""
    run_dir = build / f"run_{module}"
    run_dir.mkdir(exist_ok=True)
    produced = run_dir / "coverage.dat"
    produced.unlink(missing_ok=True)
    error = None
    try:
        runner.test(hdl_toplevel="mdr_rast", test_module=module, build_dir=build, test_dir=run_dir,
                    plusargs=["+verilator+rand+reset+0"], results_xml=str(build / f"results_{module}.xml"))
    except RuntimeError as caught:
        error = str(caught)
    return module, str(produced) if produced.exists() else None, error


data = []
failed = []
jobs = int(os.environ.get("COVERAGE_JOBS", os.cpu_count() or 2))
with ProcessPoolExecutor(max_workers=jobs, mp_context=multiprocessing.get_context("fork")) as pool:
    for module, produced, error in pool.map(run, modules):
        if error is not None:
            failed.append(module)
            print(f"{module}: {error}")
        if produced is not None:
            data.append(produced)
if not data:
    print("no coverage data written")
    sys.exit(1)
subprocess.run(["verilator_coverage", "--write", str(build / "merged.dat"), *data], check=True)
annotate = build / "annotate"
out = subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-points",
                      str(build / "merged.dat")], check=True, capture_output=True, text=True).stdout
print(out)
# Cover points of the test plan: every one must be hit
points = {}
for line in (build / "merged.dat").read_text(errors="replace").splitlines():
    found = re.search(r"\x01o\x02([^\x01']*).*' (\d+)$", line)
    if "v_user/" in line and found and found.group(1).startswith("c_"):
        points[found.group(1)] = points.get(found.group(1), 0) + int(found.group(2))
for name, hits in sorted(points.items()):
    print(f"cover {name}: {hits}")
missed = [name for name, hits in points.items() if hits == 0]
if not points:
    print("no cover points found in the coverage data")
    sys.exit(1)
figures = {kind: re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", out, re.M)
           for kind in ("line", "branch")}
if not all(figures.values()):
    print("line or branch total not found in the report")
    sys.exit(1)
for kind, match in figures.items():
    print(f"{kind} coverage: {match.group(1)}% ({match.group(2)} of {match.group(3)} points), target {TARGET}%")
total = min(float(match.group(1)) for match in figures.values())
if failed:
    print(f"test modules that failed under coverage: {' '.join(failed)}")
if missed:
    print(f"cover points never hit: {' '.join(sorted(missed))}")
    sys.exit(1)
if total < TARGET:
    # A missed target fails unless the known-issues list names it
    listed = "``make coverage``" in (root / "doc" / "known_issues.rst").read_text()
    print("below target" + (", listed in doc/known_issues.rst" if listed else ""))
    sys.exit(0 if listed else 1)
sys.exit(0)
