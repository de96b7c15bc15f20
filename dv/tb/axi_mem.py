import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

READ_IDS = range(6)
WRITE_IDS = range(3)


def sig_int(handle, default=0):
    try:
        return int(handle.value)
    except ValueError:
        return default


class AxiMemory:
    """AXI4 subordinate with a flat memory, fixed latency and optional reordering and backpressure.

    Every transfer is checked against the AXI rules the block must keep. Violations are collected
    in errors and fail the test at the end.
    """

    def __init__(self, dut, clk, rst, mem, prefix="m_axi", latency=40, seed=0, autostart=True):
        self.dut, self.clk, self.rst = dut, clk, rst
        self.mem = mem
        self.p = {n: getattr(dut, f"{prefix}_{n}") for n in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot", "awvalid",
            "awready", "wdata", "wstrb", "wlast", "wvalid", "wready", "bid", "bresp", "bvalid", "bready",
            "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot", "arvalid",
            "arready", "rid", "rdata", "rresp", "rlast", "rvalid", "rready")}
        self.latency = latency
        self.rng = random.Random(seed)
        # knobs
        self.reorder = False
        self.extra_latency = 0        # up to this many cycles added per burst
        self.ar_stall = self.aw_stall = self.w_stall = 0.0   # probability of ready low
        self.errors = []
        self.stall_cycles = 0
        self.stall_hooks = []         # called on each stall with its edge, counted from this one
        self.write_hooks = []
        self.event_hooks = []         # called with (channel, id, address) on every AW, W, R and B transfer
        self.read_faults = []         # dict(addr, id, whole, left): SLVERR on reads covering addr
        self.faults_hit = []          # (cycle, id, burst address, address)
        self.log = dict(ar=[], aw=[])
        self.cycle = 0
        self.reset_state()
        if autostart:
            cocotb.start_soon(self._run())

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.p[name].value = value
            self.driven[name] = value

    def reset_state(self):
        self.driven = {}
        self.reads = []            # accepted bursts: dict(id, addr, beats, due, sent)
        self.writes = deque()      # accepted AW waiting for data
        self.bq = []               # responses: dict(id, due)
        self.r_cur = None
        self.b_cur = None
        self.ar_ready = self.aw_ready = self.w_ready = 0
        self.held = dict(ar=None, aw=None)
        for n in ("arready", "awready", "wready", "rvalid", "bvalid", "rlast", "rdata", "rid", "bid", "rresp",
                  "bresp"):
            self._drive(n, 0)

    def _check_addr(self, kind, aid, addr, length, size, burst, lock, cache, prot):
        ids = READ_IDS if kind == "ar" else WRITE_IDS
        where = f"{kind} id {aid} addr {addr:#x} len {length}"
        if aid not in ids:
            self.errors.append(f"{where}: unknown ID")
        if length > 15:
            self.errors.append(f"{where}: burst longer than 16")
        if size != 4:
            self.errors.append(f"{where}: size {size}, expected 4")
        if burst != 1:
            self.errors.append(f"{where}: burst type {burst}, expected INCR")
        if addr & 15:
            self.errors.append(f"{where}: unaligned address")
        if (addr & 0xFFF) + 16 * (length + 1) > 4096:
            self.errors.append(f"{where}: crosses a 4 KB boundary")
        if cache != 3 or prot != 0 or lock != 0:
            self.errors.append(f"{where}: cache {cache} prot {prot} lock {lock}")
        if addr + 16 * (length + 1) > len(self.mem):
            self.errors.append(f"{where}: outside memory")

    def _addr_fields(self, kind):
        p = self.p
        return tuple(sig_int(p[f"{kind}{n}"]) for n in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"))

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            self.step()

    def step(self):
        p = self.p
        self.cycle += 1
        if not sig_int(self.rst, 1):
            self.reset_state()
            return
        now = self.cycle
        stall = False        # a handshake held off at this edge
        read_late = False    # no read beat at the next edge where the nominal memory has one

        # AR
        arvalid = sig_int(p["arvalid"])
        if arvalid:
            f = self._addr_fields("ar")
            if self.held["ar"] is not None and self.held["ar"] != f:
                self.errors.append(f"ar changed while waiting: {self.held['ar']} -> {f}")
            if self.ar_ready:
                self._check_addr("ar", *f)
                self.log["ar"].append((now, f[0], f[1], f[2]))
                due = now + self.latency + (self.rng.randint(0, self.extra_latency) if self.extra_latency else 0)
                self.reads.append(dict(id=f[0], addr=f[1], beats=f[2] + 1, due=due, nominal=now + self.latency,
                                       sent=0, seq=len(self.log["ar"]), bad=self._fault_beats(now, f[0], f[1], f[2] + 1)))
                if len(self.reads) > 16:
                    self.errors.append(f"more than 16 reads outstanding at cycle {now}")
                self.held["ar"] = None
            else:
                self.held["ar"] = f
                stall = True
        else:
            if self.held["ar"] is not None:
                self.errors.append("arvalid dropped before arready")
            self.held["ar"] = None

        # AW
        awvalid = sig_int(p["awvalid"])
        if awvalid:
            f = self._addr_fields("aw")
            if self.held["aw"] is not None and self.held["aw"] != f:
                self.errors.append(f"aw changed while waiting: {self.held['aw']} -> {f}")
            if self.aw_ready:
                self._check_addr("aw", *f)
                self.log["aw"].append((now, f[0], f[1], f[2]))
                self._event("aw", f[0], f[1])
                self.writes.append(dict(id=f[0], addr=f[1], beats=f[2] + 1, got=0))
                if len(self.writes) + len(self.bq) > 16:
                    self.errors.append(f"more than 16 writes outstanding at cycle {now}")
                self.held["aw"] = None
            else:
                self.held["aw"] = f
                stall = True
        else:
            if self.held["aw"] is not None:
                self.errors.append("awvalid dropped before awready")
            self.held["aw"] = None

        # W
        if sig_int(p["wvalid"]):
            if self.w_ready:
                self._w_beat(now)
            elif self.writes:
                stall = True

        # R
        if self.r_cur is not None and sig_int(p["rready"], 1):
            burst = self.r_cur
            self._event("r", burst["id"], burst["addr"] + 16 * burst["sent"])
            burst["sent"] += 1
            if burst["sent"] == burst["beats"]:
                self.reads.remove(burst)
                self.r_cur = None
        if self.r_cur is None:
            self.r_cur = self._pick_read(now)
            if self.r_cur is None and any(b["nominal"] <= now for b in self._heads(self.reads)):
                read_late = True
        if self.r_cur is not None:
            b = self.r_cur
            addr = b["addr"] + 16 * b["sent"]
            self._drive("rdata", int.from_bytes(self.mem[addr:addr + 16], "little") if addr + 16 <= len(self.mem) else 0)
            self._drive("rid", b["id"])
            self._drive("rresp", 2 if b["sent"] in b["bad"] else 0 if addr + 16 <= len(self.mem) else 3)
            self._drive("rlast", int(b["sent"] == b["beats"] - 1))
            self._drive("rvalid", 1)
        else:
            self._drive("rvalid", 0)
            self._drive("rlast", 0)

        # B
        if self.b_cur is not None and sig_int(p["bready"]):
            self._event("b", self.b_cur["id"], None)
            self.bq.remove(self.b_cur)
            self.b_cur = None
        if self.b_cur is None:
            ready = [b for b in self._heads(self.bq) if b["due"] <= now]
            if ready:
                self.b_cur = self.rng.choice(ready) if self.reorder else ready[0]
        if self.b_cur is not None:
            self._drive("bid", self.b_cur["id"])
            self._drive("bresp", 0)
            self._drive("bvalid", 1)
        else:
            self._drive("bvalid", 0)

        # ready for the next cycle
        self.ar_ready = int(self.rng.random() >= self.ar_stall)
        self.aw_ready = int(self.rng.random() >= self.aw_stall)
        self.w_ready = int(bool(self.writes) and self.rng.random() >= self.w_stall)
        self._drive("arready", self.ar_ready)
        self._drive("awready", self.aw_ready)
        self._drive("wready", self.w_ready)
        if stall or read_late:
            self.stall_cycles += 1
        if stall:
            self._stall(0)
        if read_late:
            self._stall(1)

    def _stall(self, lag):
        for hook in self.stall_hooks:
            hook(lag)

    def _event(self, channel, aid, addr):
        for hook in self.event_hooks:
            hook(channel, aid, addr)

    def _fault_beats(self, now, aid, addr, beats):
        for fault in self.read_faults:
            if fault["left"] and fault.get("id") in (None, aid) and addr <= fault["addr"] < addr + 16 * beats:
                fault["left"] -= 1
                self.faults_hit.append((now, aid, addr, fault["addr"]))
                if fault.get("whole", True):
                    return set(range(beats))
                return {(fault["addr"] - addr) // 16}
        return set()

    @staticmethod
    def _heads(queue):
        seen, out = set(), []
        for b in queue:
            if b["id"] not in seen:
                seen.add(b["id"])
                out.append(b)
        return out

    def _pick_read(self, now):
        ready = [b for b in self._heads(self.reads) if b["due"] <= now]
        if not ready:
            return None
        return self.rng.choice(ready) if self.reorder else min(ready, key=lambda b: b["seq"])

    def _w_beat(self, now):
        p = self.p
        if not self.writes:
            self.errors.append(f"write data without an address at cycle {now}")
            return
        w = self.writes[0]
        data = sig_int(p["wdata"])
        strb = sig_int(p["wstrb"])
        last = sig_int(p["wlast"])
        addr = w["addr"] + 16 * w["got"]
        raw = data.to_bytes(16, "little")
        if addr + 16 <= len(self.mem):
            for k in range(16):
                if strb >> k & 1:
                    self.mem[addr + k] = raw[k]
        w["got"] += 1
        for hook in list(self.write_hooks):
            hook(w["id"], addr, raw, strb)
        self._event("w", w["id"], addr)
        if last != (w["got"] == w["beats"]):
            self.errors.append(f"wlast {last} on beat {w['got']} of {w['beats']} at {w['addr']:#x}")
        if w["got"] == w["beats"] or last:
            self.writes.popleft()
            due = now + self.latency + (self.rng.randint(0, self.extra_latency) if self.extra_latency else 0)
            self.bq.append(dict(id=w["id"], due=due))
