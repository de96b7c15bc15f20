import struct
from dataclasses import replace

import numpy as np

from ring import bits_f32
from sig import record_words, region_signatures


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


class RecordScoreboard:
    """Takes every signature record that the block writes on the fence client, with an image of its pass's
    target copied when the record's write address is accepted, and checks it against crc32 of that image and
    the model."""

    def __init__(self, memory, log):
        self.memory, self.log = memory, log
        self.pending = []          # model entries whose record is still to come
        self.bursts = []           # fence-client writes awaiting their response, a capture or None
        self.captures = []         # dict per record written
        self.unchecked = []
        self.errors = []
        self.last_store_response = None
        self.tolerance_all = False
        self.watch = lambda: False  # whether the scene holds a SIGNATURE
        memory.event_hooks.append(self._on_event)
        memory.write_hooks.append(self._on_beat)

    def reset(self):
        self.pending, self.bursts, self.unchecked = [], [], []
        self.last_store_response = None

    def expect(self, entries):
        self.pending.extend(entries)

    def _error(self, msg):
        self.log.error(msg)
        self.errors.append(msg)

    # CAPTURE

    def _on_event(self, channel, aid, addr):
        cycle = self.memory.cycle
        if channel == "b" and aid == 2:
            self.last_store_response = (cycle, self.memory.stall_cycles)
        elif channel == "aw" and aid == 1:
            length = self.memory.log["aw"][-1][3]
            capture = self._start(addr, cycle) if length == 3 else None
            self.bursts.append(capture)
        elif channel == "b" and aid == 1 and self.bursts:
            capture = self.bursts.pop(0)
            if capture is not None:
                capture["response"] = (cycle, self.memory.stall_cycles)

    def _start(self, addr, cycle):
        match = next((k for k, e in enumerate(self.pending) if e["address"] == addr), None)
        if match is None:
            if self.watch():
                self._error(f"four-beat fence-client write at {addr:#x} matches no expected signature record")
            return None
        for missed in self.pending[:match]:
            self._error(f"signature record of pass {missed['pass_number']} at {missed['address']:#x} not written "
                        f"before a record at {addr:#x}")
        entry = self.pending[match]
        self.pending = self.pending[match + 1:]
        layout = entry["info"]["layout"]
        lo = layout.target_base
        capture = dict(entry=entry, address=addr, cycle=cycle, beats=[], strobes=[], response=None,
                       image=bytes(self.memory.mem[lo:lo + layout.stride * layout.height]),
                       after_store=self.last_store_response)
        self.captures.append(capture)
        self.unchecked.append(capture)
        return capture

    def _on_beat(self, wid, addr, raw, strb):
        if wid != 1:
            return
        for capture in reversed(self.captures[-4:]):
            if len(capture["beats"]) < 4 and addr == capture["address"] + 16 * len(capture["beats"]):
                capture["beats"].append(bytes(raw))
                capture["strobes"].append(strb)
                return

    # CHECKS

    def missing(self):
        """Reports every expected record not written by now."""
        for entry in self.pending:
            self._error(f"signature record of pass {entry['pass_number']} at {entry['address']:#x} not written")
        self.pending = []

    def check(self, model):
        """Checks the records captured since the last call; tolerance regions take crc32 of the block's image."""
        for capture in self.unchecked:
            self._check(model, capture)
        self.unchecked = []

    def _check(self, model, capture):
        entry = capture["entry"]
        pn = entry["pass_number"]
        tag = f"signature record of pass {pn} at {capture['address']:#x}"
        if len(capture["beats"]) != 4 or any(s != 0xFFFF for s in capture["strobes"]):
            self._error(f"{tag}: {len(capture['beats'])} beats with strobes "
                        f"{[hex(s) for s in capture['strobes']]}, expected four full beats")
            return
        words = list(struct.unpack("<16I", b"".join(capture["beats"])))
        capture["words"] = words
        if words[0] != pn or words[15] != pn:
            self._error(f"{tag}: pass numbers {words[0]} and {words[15]}, expected {pn}")

        # every enabled region against crc32 of the image taken at the record's address
        if entry["valid"]:
            info = entry["info"]
            layout = replace(info["layout"], target_base=0)
            image = region_signatures(capture["image"], layout, info["rendered"], entry["regions"])
            capture["image_values"] = image
            values = list(entry["values"])
            for r, rect in enumerate(entry["regions"]):
                if rect is None:
                    continue
                if words[2 + r] != image[r]:
                    self._error(f"{tag}: region {r} {rect} signature {words[2 + r]:#010x}, crc32 of the memory "
                                f"image {image[r]:#010x}")
                if r in entry["tolerance"] or self.tolerance_all:
                    values[r] = image[r]
                elif image[r] != entry["values"][r]:
                    self._error(f"{tag}: region {r} {rect}: crc32 of the memory image {image[r]:#010x}, model "
                                f"{entry['values'][r]:#010x}")
            if values != entry["values"]:
                model.settle_signatures(entry, values)

        # bit-exact against the model's record
        want = record_words(pn, entry["status_word"], entry["values"])
        if words != want:
            bad = [k for k in range(16) if words[k] != want[k]]
            self._error(f"{tag}: words {bad} are {[hex(words[k]) for k in bad]}, expected "
                        f"{[hex(want[k]) for k in bad]}")

    def response_delays(self):
        """Cycles from the last store response to each record's response, with the memory stalls between."""
        out = []
        for capture in self.captures:
            entry = capture["entry"]
            if entry["status"] or not entry["info"]["layout"].store or not entry["info"]["rendered"]:
                continue
            if capture["after_store"] is None or capture["response"] is None:
                continue
            (store, store_stall), (response, response_stall) = capture["after_store"], capture["response"]
            out.append((entry["pass_number"], response - store, response_stall - store_stall))
        return out
