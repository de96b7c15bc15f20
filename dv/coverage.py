"""Runs the top-level tests on Verilator with line and branch coverage and reports the totals."""
import os
import re
import subprocess
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

root = Path(__file__).resolve().parents[1]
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
    build_args=["--coverage-line", "--assert", "-Wno-fatal", "-Wno-lint",
                "-Wno-style", "-O2"],
    always=False,
)
# The runner hands its own sys.path to the simulator as PYTHONPATH
sys.path[:0] = [str(root / "dv" / "tb"), str(root / "dv" / "tests")]
data = []
failed = []
for module in modules:
    try:
        runner.test(hdl_toplevel="mdr_rast", test_module=module, build_dir=build,
                    test_dir=build, plusargs=["+verilator+rand+reset+0"],
                    results_xml=str(build / f"results_{module}.xml"))
    except RuntimeError as error:
        failed.append(module)
        print(f"{module}: {error}")
    produced = build / "coverage.dat"
    if produced.exists():
        target = build / f"coverage_{module}.dat"
        produced.rename(target)
        data.append(str(target))
if not data:
    print("no coverage data written")
    sys.exit(1)
subprocess.run(["verilator_coverage", "--write", str(build / "merged.dat"), *data], check=True)
annotate = build / "annotate"
out = subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-points",
                      str(build / "merged.dat")], check=True, capture_output=True, text=True).stdout
print(out)
match = re.search(r"Total coverage \((\d+)/(\d+)\) ([\d.]+)%", out)
print(f"line and branch coverage: {match.group(3) if match else 'unparsed'}%")
if failed:
    print(f"test modules that failed under coverage: {' '.join(failed)}")
sys.exit(0 if match and not failed else 1)
