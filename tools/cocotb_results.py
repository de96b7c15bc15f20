"""Reads a cocotb results file and exits non-zero unless every test passed."""
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

results, log = Path(sys.argv[1]), Path(sys.argv[2])
if not results.exists():
    # A run that left no results counts as one failed test, so the summary cannot miss it.
    print(f"no results file {results}; simulator log tail:")
    print("\n".join(log.read_text(errors="replace").splitlines()[-40:]) if log.exists() else "(no log)")
    name = results.stem.removeprefix("results_")
    results.write_text(
        f'<testsuites><testsuite name="{name}"><testcase classname="{name}" name="run">'
        f'<error message="the simulator left no results"/></testcase></testsuite></testsuites>')
    sys.exit(1)
passed = failed = skipped = 0
for case in ET.parse(results).getroot().iter("testcase"):
    name = f"{case.get('classname')}.{case.get('name')}"
    if case.find("failure") is not None or case.find("error") is not None:
        failed += 1
        print(f"FAIL {name}")
    elif case.find("skipped") is not None:
        skipped += 1
        print(f"SKIP {name}")
    else:
        passed += 1
        print(f"PASS {name}")
print(f"{passed} passed, {failed} failed" + (f", {skipped} skipped" if skipped else ""))
sys.exit(1 if failed or passed == 0 else 0)
