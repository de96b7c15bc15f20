"""Collects cocotb results of a test run and compares failures with the known-issues list."""
import re
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

build = Path(sys.argv[1])
known_file = Path(sys.argv[2])
# Only a table row whose item is a test name by itself marks that test as a known failure
known = set(re.findall(r"^\s*\* - ``(test_\w+\.\w+)``\s*$", known_file.read_text(), re.M)) if known_file.exists() else set()

passed = failed = expected = 0
unexpected = []
files = sorted(build.rglob("results_*.xml"))
if not files:
    print(f"no results under {build}")
    sys.exit(1)
for path in files:
    for case in ET.parse(path).getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if not bad:
            passed += 1
        elif name in known:
            expected += 1
            print(f"KNOWN FAIL {name}")
        else:
            failed += 1
            unexpected.append(name)
for name in unexpected:
    print(f"FAIL {name}")
if expected:
    print(f"known failures: {expected}, listed in {known_file}")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed or passed == 0 else 0)
