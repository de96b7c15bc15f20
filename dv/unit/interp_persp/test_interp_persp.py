import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import fp_model

LATENCY = 18


def f32(value):
    return struct.unpack("<f", struct.pack("<f", value))[0]


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def mask(value, width):
    return value & ((1 << width) - 1)


class Prim:
    """A triangle (or line or point) with perspective attributes and its binary32 planes."""

    def __init__(self, rng, kind="tri", nattr=8):
        self.kind = kind
        while True:
            base = (rng.randint(-2000, 6000), rng.randint(-2000, 6000))
            size = rng.choice([20, 200, 3000])
            self.X = [base[0]] + [base[0] + rng.randint(-size, size) for _ in range(2)]
            self.Y = [base[1]] + [base[1] + rng.randint(-size, size) for _ in range(2)]
            if kind == "line":
                self.X[2], self.Y[2] = self.X[0], self.Y[0]
            if kind == "point":
                self.X = [base[0]] * 3
                self.Y = [base[1]] * 3
            area2 = (self.X[1] - self.X[0]) * (self.Y[2] - self.Y[0]) - \
                (self.X[2] - self.X[0]) * (self.Y[1] - self.Y[0])
            if kind != "tri" or area2 > 0:
                break
        self.area2 = area2
        self.w = [f32(rng.uniform(0.02, 1.0)) for _ in range(3)]
        self.nattr = nattr
        scale = rng.choice([1.0, 100.0, 0.01])
        self.a = [[f32(rng.uniform(-scale, scale)) for _ in range(8)] for _ in range(3)]
        if kind == "point":
            self.w = [self.w[0]] * 3
            self.a = [self.a[0]] * 3
        self.planes = []
        dx1, dy1 = self.X[1] - self.X[0], self.Y[1] - self.Y[0]
        dx2, dy2 = self.X[2] - self.X[0], self.Y[2] - self.Y[0]
        for p in range(9):
            q = [self.w[k] if p == 0 else self.a[k][p - 1] * self.w[k] for k in range(3)]
            d1, d2 = q[1] - q[0], q[2] - q[0]
            if kind == "tri":
                gx = (d1 * dy2 - d2 * dy1) / area2
                gy = (d2 * dx1 - d1 * dx2) / area2
            elif kind == "line":
                length = dx1 * dx1 + dy1 * dy1
                gx, gy = d1 * dx1 / length, d1 * dy1 / length
            else:
                gx = gy = 0.0
            self.planes.append((f32(q[0]), f32(gx), f32(gy)))

    def plane_bits(self):
        bits = 0
        for p, (v0, gx, gy) in enumerate(self.planes):
            bits |= (f32_bits(v0) | f32_bits(gx) << 32 | f32_bits(gy) << 64) << (96 * p)
        return bits

    def geom_bits(self):
        if self.kind == "tri":
            bits = 0
            for k in range(3):
                bits |= mask(self.X[k], 20) << (40 * k) | mask(self.Y[k], 20) << (40 * k + 20)
            return bits
        bits = mask(self.X[0], 20) | mask(self.Y[0], 20) << 20 | mask(self.X[1], 20) << 40 | \
            mask(self.Y[1], 20) << 60
        if self.kind == "point":
            bits |= 1 << 92
        return bits

    def kind_code(self):
        return 0 if self.kind == "tri" else 1

    def expected(self, dx, dy, attr):
        """Exact perspective-correct value in double precision, clamped to the vertex range."""
        verts = 3 if self.kind == "tri" else 2 if self.kind == "line" else 1
        values = [self.a[k][attr] for k in range(verts)]
        X, Y = self.X[0] + dx, self.Y[0] + dy
        if self.kind == "tri":
            l1 = ((X - self.X[0]) * (self.Y[2] - self.Y[0]) - (self.X[2] - self.X[0]) * (Y - self.Y[0])) / self.area2
            l2 = ((self.X[1] - self.X[0]) * (Y - self.Y[0]) - (X - self.X[0]) * (self.Y[1] - self.Y[0])) / self.area2
            lam = [1 - l1 - l2, l1, l2]
        elif self.kind == "line":
            dx1, dy1 = self.X[1] - self.X[0], self.Y[1] - self.Y[0]
            t = (dx * dx1 + dy * dy1) / (dx1 * dx1 + dy1 * dy1)
            lam = [1 - t, t, 0.0]
        else:
            lam = [1.0, 0.0, 0.0]
        num = sum(lam[k] * self.a[k][attr] * self.w[k] for k in range(3))
        den = sum(lam[k] * self.w[k] for k in range(3))
        value = num / den
        return min(max(value, min(values)), max(values)), max(1.0, max(abs(v) for v in values))

    def sample(self, rng):
        """A point inside the primitive, or near it, relative to v0."""
        if self.kind == "tri":
            while True:
                l1, l2 = rng.random(), rng.random()
                if l1 + l2 <= 1:
                    break
        else:
            l1, l2 = rng.random(), 0.0
        X = self.X[0] + l1 * (self.X[1] - self.X[0]) + l2 * (self.X[2] - self.X[0])
        Y = self.Y[0] + l1 * (self.Y[1] - self.Y[0]) + l2 * (self.Y[2] - self.Y[0])
        return int(round(X)) - self.X[0], int(round(Y)) - self.Y[0]


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    for name in ("rst_ni", "stall_i", "prim_load_i", "in_valid_i", "planes_i", "nplanes_i",
                 "geom_i", "kind_i", "pos_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    assert dut.out_valid_o.value == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def run(dut, schedule, stall_rate=0.0, seed=0):
    """schedule: list of ('load', prim, nplanes) or ('quad', prim, nplanes, [(dx, dy)] * 4)."""
    rng = random.Random(seed)
    expected = []
    results = []

    async def monitor():
        while True:
            await RisingEdge(dut.clk_i)
            if dut.out_valid_o.value == 1 and dut.stall_i.value == 0:
                results.append(int(dut.attr_o.value))

    mon = cocotb.start_soon(monitor())
    for item in schedule:
        await FallingEdge(dut.clk_i)
        while rng.random() < stall_rate:
            dut.stall_i.value = 1
            dut.prim_load_i.value = rng.randint(0, 1)
            dut.in_valid_i.value = rng.randint(0, 1)
            await FallingEdge(dut.clk_i)
        dut.stall_i.value = 0
        dut.prim_load_i.value = 0
        dut.in_valid_i.value = 0
        if item[0] == "load":
            _, prim, nplanes = item
            dut.prim_load_i.value = 1
            dut.planes_i.value = prim.plane_bits()
            dut.nplanes_i.value = nplanes
            dut.geom_i.value = prim.geom_bits()
            dut.kind_i.value = prim.kind_code()
        elif item[0] == "quad":
            _, prim, nplanes, pos = item
            dut.in_valid_i.value = 1
            bits = 0
            for lane, (dx, dy) in enumerate(pos):
                bits |= (mask(dx, 21) | mask(dy, 21) << 21) << (42 * lane)
            dut.pos_i.value = bits
            expected.append((prim, nplanes, pos))
            dut.planes_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.prim_load_i.value = 0
    dut.in_valid_i.value = 0
    dut.stall_i.value = 0
    await ClockCycles(dut.clk_i, LATENCY + 4)
    mon.cancel()
    assert len(results) == len(expected), f"{len(results)} quads out for {len(expected)} in"
    worst = 0.0
    for index, ((prim, nplanes, pos), got) in enumerate(zip(expected, results)):
        for lane, (dx, dy) in enumerate(pos):
            for attr in range(8):
                word = (got >> (256 * lane + 32 * attr)) & 0xFFFFFFFF
                if attr + 1 >= nplanes:
                    assert word == 0, f"quad {index} lane {lane} attr {attr}: {word:#x} beyond nplanes"
                    continue
                value = bits_f32(word)
                want, scale = prim.expected(dx, dy, attr)
                err = abs(value - want) / scale
                worst = max(worst, err)
                assert err <= 2**-12, \
                    f"quad {index} lane {lane} attr {attr} at ({dx},{dy}): {value} want {want} ({prim.kind})"
    dut._log.info(f"worst error {worst / 2**-12:.4f} of the tolerance")


def schedule_for(prims, rng, quads_per_prim=6):
    schedule = []
    for prim in prims:
        nplanes = rng.choice([9, 9, 1, 4, 0])
        schedule.append(("load", prim, nplanes))
        for _ in range(rng.randint(0, quads_per_prim)):
            schedule.append(("quad", prim, nplanes, [prim.sample(rng) for _ in range(4)]))
    return schedule


@cocotb.test()
async def test_triangles(dut):
    """Triangles back to back with quads, against double precision."""
    await start(dut)
    rng = random.Random(3)
    prims = [Prim(rng) for _ in range(60)]
    await run(dut, schedule_for(prims, rng))


@cocotb.test()
async def test_lines_points(dut):
    """Line and point planes with two and one vertex clamp ranges."""
    await start(dut)
    rng = random.Random(4)
    prims = [Prim(rng, kind=rng.choice(["line", "point"])) for _ in range(40)]
    await run(dut, schedule_for(prims, rng))


@cocotb.test()
async def test_vertices_and_outside(dut):
    """Evaluation at the vertices and outside the primitive is clamped to the vertex range."""
    await start(dut)
    rng = random.Random(5)
    schedule = []
    for _ in range(30):
        prim = Prim(rng)
        schedule.append(("load", prim, 9))
        verts = [(0, 0), (prim.X[1] - prim.X[0], prim.Y[1] - prim.Y[0]),
                 (prim.X[2] - prim.X[0], prim.Y[2] - prim.Y[0])]
        schedule.append(("quad", prim, 9, verts + [(0, 0)]))
        outside = []
        for _ in range(4):
            dx, dy = prim.sample(rng)
            outside.append((dx + rng.randint(-8, 8), dy + rng.randint(-8, 8)))
        schedule.append(("quad", prim, 9, outside))
    await run(dut, schedule)


@cocotb.test()
async def test_stall(dut):
    """Random stalls with random inputs held ignored while stalled."""
    await start(dut)
    rng = random.Random(6)
    prims = [Prim(rng) for _ in range(30)]
    await run(dut, schedule_for(prims, rng), stall_rate=0.3, seed=9)


# BINARY32 HELPERS
def rand_word(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001, 0x3F800000,
                           0x00800000, 0x80800000, 0x7F7FFFFF])
    if choice < 0.15:
        return rng.randrange(1 << 32)
    exp = rng.randint(100, 154)
    return rng.randint(0, 1) << 31 | exp << 23 | rng.randrange(1 << 23)


@cocotb.test()
async def test_fp_helpers(dut):
    """fp_mul, fp_add, fp_sub, fp_from_int and fp_mul_int against exact rounding."""
    rng = random.Random(12)
    for index in range(6000):
        a = rand_word(rng)
        b = rand_word(rng)
        if index % 3 == 0:
            # Near cancellation
            b = (a ^ 0x80000000) + rng.randint(-3, 3)
            b &= 0xFFFFFFFF
        if index % 7 == 0:
            # Results near the flush limit and overflow
            a = rng.randint(0, 1) << 31 | rng.choice([1, 2, 3, 252, 253, 254]) << 23 | rng.randrange(1 << 23)
            b = rng.randint(0, 1) << 31 | rng.choice([1, 60, 127, 128, 200]) << 23 | rng.randrange(1 << 23)
        width = rng.randint(1, 63)
        value = rng.randrange(-(1 << width), 1 << width)
        frac = rng.randint(0, 80)
        ib = rng.randrange(-(1 << 23), 1 << 23)
        dut.fp_a_i.value = a
        dut.fp_b_i.value = (b & 0xFF000000) | (ib & 0xFFFFFF) if index % 5 == 4 else b
        dut.fp_int_i.value = value & ((1 << 64) - 1)
        dut.fp_frac_i.value = frac
        await Timer(1, unit="ns")
        bb = int(dut.fp_b_i.value)
        for name, got, want in (
            ("mul", dut.fp_mul_o, fp_model.mul(a, bb)),
            ("add", dut.fp_add_o, fp_model.add(a, bb)),
            ("sub", dut.fp_sub_o, fp_model.sub(a, bb)),
            ("from_int", dut.fp_from_int_o, fp_model.from_int(value, frac)),
            ("mul_int", dut.fp_mul_int_o, fp_model.mul(a, fp_model.from_int(to_signed24(bb), 0))),
        ):
            g = int(got.value)
            assert fp_model.same(g, want), \
                f"{name}({a:#010x}, {bb:#010x}, {value}, {frac}) = {g:#010x}, want {want if want == 'nan' else hex(want)}"


def to_signed24(word):
    word &= 0xFFFFFF
    return word - (1 << 24) if word >> 23 else word
