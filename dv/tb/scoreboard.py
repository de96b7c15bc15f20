import struct

import numpy as np

from ring import bits_f32


class QuadScoreboard:
    """Checks every sh_out quad against the model's quads of the pass, in tile and primitive order."""

    def __init__(self, log, max_errors=20):
        self.log = log
        self.passes = []
        self.errors = []
        self.max_errors = max_errors
        self.checked = 0
        self.last = None
        self.seen = {}
        self.partial = set()

    def expect(self, quads, partial=False):
        table = {}
        for q in quads:
            table[(q["seq"], q["x"], q["y"])] = q
        self.passes.append(table)
        if partial:
            self.partial.add(id(table))

    def drop_partial(self):
        """Forgets the quads an aborted pass never sent."""
        self.passes = [t for t in self.passes if id(t) not in self.partial]
        self.partial = set()
        self.last = None

    def _error(self, msg):
        if len(self.errors) < self.max_errors:
            self.log.error(msg)
        self.errors.append(msg)

    def _history(self, quad):
        prev = self.seen.get((quad["x"], quad["y"]))
        if prev is None:
            return ""
        return f" (last quad here: seq {prev[1]} cov {prev[2]:#06x}, {quad.get('cycle', 0) - prev[0]} cycles earlier)"

    def check(self, quad):
        self.checked += 1
        history = self._history(quad)
        self.seen[(quad["x"], quad["y"])] = (quad.get("cycle", 0), quad["seq"], quad["cov"])
        key = (quad["seq"], quad["x"], quad["y"])
        while self.passes and not self.passes[0]:
            self.passes.pop(0)
            self.last = None
            self.seen = {}
        if not self.passes or key not in self.passes[0]:
            self._error(f"unexpected sh_out quad seq {quad['seq']} at ({quad['x']}, {quad['y']}) cov {quad['cov']:#06x}"
                        + history)
            return
        exp = self.passes[0].pop(key)
        where = f"sh_out quad seq {exp['seq']} at ({exp['x']}, {exp['y']})"
        if self.last is not None:
            tile, seq = self.last
            if exp["tile"] < tile or (exp["tile"] == tile and exp["seq"] < seq):
                self._error(f"{where}: out of order after tile {tile} seq {seq}")
        self.last = (exp["tile"], exp["seq"])
        for name in ("cov", "draw", "front"):
            if quad[name] != exp[name]:
                self._error(f"{where}: {name} {quad[name]:#x}, expected {exp[name]:#x}" + history)
        if exp["attrs"] is not None:
            for p in range(4):
                if not (exp["cov"] >> (4 * p)) & 15:
                    continue
                for i in range(exp["attrs"].shape[1]):
                    got = bits_f32(quad["attr"] >> (256 * p + 32 * i))
                    want = exp["attrs"][p, i]
                    tol = 2.0 ** -12 * exp["bound"][i]
                    if not abs(got - want) <= tol:
                        self._error(f"{where}: pixel {p} attribute {i} = {got!r}, expected {want!r} within {tol:.3g}")

    def finish(self):
        left = sum(len(t) for t in self.passes)
        if left:
            first = next(q for t in self.passes for q in t.values())
            self._error(f"{left} expected sh_out quads never sent, first seq {first['seq']} at ({first['x']}, {first['y']})")
        self.passes = []


def compare_memory(actual, expected, exclude, targets, tolerance, log, max_report=12):
    """Compares two memory images outside the scratch ranges.

    targets lists (pass layout, tolerance dict) so differences are reported as pixels.
    Returns the list of mismatch descriptions.
    """
    a = np.frombuffer(bytes(actual), dtype=np.uint8)
    e = np.frombuffer(bytes(expected), dtype=np.uint8)
    diff = a != e
    for lo, hi in exclude:
        diff[lo:hi] = False
    errors = []
    addrs = np.nonzero(diff)[0]
    words = sorted(set(int(x) & ~3 for x in addrs))
    for w in words:
        got = struct.unpack_from("<I", actual, w)[0]
        want = struct.unpack_from("<I", expected, w)[0]
        pixel = None
        tol = (0, 0, 0, 0)
        for layout, tols in targets:
            off = w - layout.target_base
            if 0 <= off < layout.stride * layout.height and off % layout.stride < 4 * layout.width:
                pixel = ((off % layout.stride) // 4, off // layout.stride)
                found = tols.get(pixel, 0)
                found = (found,) * 4 if isinstance(found, int) else found
                tol = tuple(max(a, b) for a, b in zip(tol, found))
        if any(tol) and all(abs((got >> (8 * k) & 255) - (want >> (8 * k) & 255)) <= tol[k] for k in range(4)):
            continue
        what = f"pixel {pixel}" if pixel else f"word {w:#x}"
        errors.append(f"{what}: {got:#010x}, expected {want:#010x}")
    for msg in errors[:max_report]:
        log.error(msg)
    if len(errors) > max_report:
        log.error(f"... {len(errors)} mismatching words in all")
    return errors
