import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PLATFORM = "ihp-sg13g2"

CORNER_LINE = re.compile(
    r"corner (\w+) setup_ws (-?[\d.]+) setup_tns (-?[\d.]+) hold_ws (-?[\d.]+) hold_tns (-?[\d.]+)$")
ROUTED_LINE = re.compile(r"routed ([01])$")
DRC_START = re.compile(r"violation type: (.+)$")
DRC_DETAIL = re.compile(r"(srcs|bbox|comment|layer|net|inst|pin)\b")
DRT_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
EQUIV_LINE = re.compile(r"exit (\d+)$")

# Sections of the finish report and the line that each must hold
FINISH_SECTIONS = {
    "finish report_tns": re.compile(r"tns max (-?[\d.]+)$"),
    "finish report_wns": re.compile(r"wns max (-?[\d.]+)$"),
    "finish report_worst_slack": re.compile(r"worst slack max (-?[\d.]+)$"),
    "finish setup_violation_count": re.compile(r"setup violation count (\d+)$"),
    "finish hold_violation_count": re.compile(r"hold violation count (\d+)$"),
    "finish max_slew_violation_count": re.compile(r"max slew violation count (\d+)$"),
    "finish max_cap_violation_count": re.compile(r"max cap violation count (\d+)$"),
    "finish max_fanout_violation_count": re.compile(r"max fanout violation count (\d+)$"),
}


class Unit:
    def __init__(self, build, name):
        self.name = name
        self.top = f"mdr_{name}"
        flow = build / name / "flow"
        self.reports = flow / "reports" / PLATFORM / self.top / "base"
        self.logs = flow / "logs" / PLATFORM / self.top / "base"
        self.equiv = build / name / "equivalence.txt"
        self.errors = []
        self.row = {}

    def fail(self, text):
        self.errors.append(f"{self.name}: {text}")

    def read(self, path):
        if not path.is_file():
            self.fail(f"missing {path}")
            return None
        return path.read_text(errors="replace")

    def check(self):
        self.check_corners()
        self.check_finish()
        self.check_drc()
        self.check_metrics()
        self.check_equivalence()

    # CORNERS
    def check_corners(self):
        text = self.read(self.reports / "6_corners.rpt")
        if text is None:
            return
        seen = {}
        routed = None
        for line in text.splitlines():
            if not line.strip():
                continue
            corner = CORNER_LINE.match(line)
            done = ROUTED_LINE.match(line)
            if corner:
                seen[corner.group(1)] = [float(v) for v in corner.groups()[1:]]
            elif done:
                routed = done.group(1) == "1"
            else:
                self.fail(f"unparsed line in 6_corners.rpt: {line!r}")
        if sorted(seen) != sorted(CORNERS):
            self.fail(f"corners {sorted(seen)} in 6_corners.rpt, expected {list(CORNERS)}")
        for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in seen.items():
            self.row[f"{corner} setup"] = setup_ws
            self.row[f"{corner} hold"] = hold_ws
            if setup_ws < 0 or setup_tns < 0:
                self.fail(f"setup slack {setup_ws} ns (total {setup_tns}) at the {corner} corner")
            if hold_ws < 0 or hold_tns < 0:
                self.fail(f"hold slack {hold_ws} ns (total {hold_tns}) at the {corner} corner")
        if routed is None:
            self.fail("no routing state in 6_corners.rpt")
        elif not routed:
            self.fail("unrouted nets in the finished layout")
        self.row["routed"] = "yes" if routed else "no"

    # FINISH REPORT
    def check_finish(self):
        text = self.read(self.reports / "6_finish.rpt")
        if text is None:
            return
        sections = {}
        blocks = re.split(r"^=+\n", text, flags=re.M)
        for block in blocks:
            head, _, body = block.partition("\n-")
            body = body.partition("\n")[2]
            sections[head.strip()] = body.strip()
        for name, pattern in FINISH_SECTIONS.items():
            if name not in sections:
                self.fail(f"section '{name}' missing from 6_finish.rpt")
                continue
            found = pattern.match(sections[name])
            if not found:
                self.fail(f"unparsed section '{name}' in 6_finish.rpt: {sections[name]!r}")
                continue
            value = float(found.group(1))
            if value < 0 or (name.endswith("count") and value > 0):
                self.fail(f"{name}: {value}")

    # ROUTER DRC
    def check_drc(self):
        text = self.read(self.reports / "5_route_drc.rpt")
        log = self.read(self.logs / "5_2_route.log")
        if text is None or log is None:
            return
        violations = 0
        for line in text.splitlines():
            stripped = line.strip()
            if not stripped:
                continue
            if DRC_START.match(stripped):
                violations += 1
            elif not (violations and DRC_DETAIL.match(stripped)):
                self.fail(f"unparsed line in 5_route_drc.rpt: {line!r}")
        counts = DRT_COUNT.findall(log)
        if not counts:
            self.fail("no violation count of the router in 5_2_route.log")
        else:
            final = int(counts[-1])
            if final != violations:
                self.fail(f"router log counts {final} violations, its report {violations}")
            violations = max(violations, final)
        self.row["DRC"] = violations
        if violations:
            self.fail(f"{violations} router DRC violations")

    # SIZE
    def check_metrics(self):
        text = self.read(self.logs / "6_report.json")
        if text is None:
            return
        try:
            metrics = json.loads(text)
            self.row["cells"] = int(metrics["finish__design__instance__count__stdcell"])
            self.row["macros"] = int(metrics["finish__design__instance__count__macros"])
            self.row["die mm2"] = float(metrics["finish__design__die__area"]) / 1e6
        except (ValueError, KeyError) as err:
            self.fail(f"6_report.json unreadable: {err!r}")

    # EQUIVALENCE
    def check_equivalence(self):
        text = self.read(self.equiv)
        if text is None:
            return
        found = EQUIV_LINE.match(text.strip())
        if not found:
            self.fail(f"unparsed equivalence result: {text.strip()!r}")
            return
        proved = found.group(1) == "0"
        self.row["equivalent"] = "yes" if proved else f"no ({text.strip()})"
        if not proved:
            self.fail(f"routed netlist not proved equal to its RTL ({text.strip()})")


def cell(value):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.3f}"
    return str(value)


def main():
    if len(sys.argv) < 3:
        print("usage: check_reports.py BUILD_DIR UNIT..")
        return 2
    build = Path(sys.argv[1])
    units = [Unit(build, name) for name in sys.argv[2:]]
    columns = ["cells", "macros", "die mm2", "slow setup", "slow hold", "fast setup", "fast hold",
               "DRC", "routed", "equivalent"]
    rows = [["unit"] + columns]
    errors = []
    for unit in units:
        unit.check()
        rows.append([unit.name] + [cell(unit.row.get(c)) for c in columns])
        errors += unit.errors
    widths = [max(len(r[i]) for r in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)))
    print("slack in ns, worst over the corner's paths")
    for error in errors:
        print(f"FAIL {error}")
    print("layout checks " + ("failed" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
