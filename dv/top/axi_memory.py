import os
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import First, RisingEdge, ValueChange

OKAY = 0
SLVERR = 2
MASK64 = (1 << 64) - 1

# Read and write bursts that the master may keep outstanding (AXI master section)
SPEC_OUTSTANDING = 4

# Idle cycles before the model sleeps, because a sleep costs more than a few cycles awake
QUIET_CYCLES = 16


def known(handle):
    """Integer value of a signal, None when any bit is X or Z."""
    # The conversion fails on an unknown bit, and costs far less than is_resolvable
    # on a wide vector.
    try:
        return int(handle.value)
    except ValueError:
        return None


@dataclass
class ErrorRule:
    kind: str           # "read" or "write"
    low: int            # byte addresses, low inclusive, high exclusive
    high: int
    count: int = None   # bursts left to fail, None for every one

    def hits(self, kind, address):
        return (kind == self.kind and self.low <= address < self.high
                and (self.count is None or self.count > 0))


@dataclass
class Burst:
    address: int
    length: int
    generation: int
    beats: list = field(default_factory=list)
    resp: int = OKAY
    wait: int = 0
    cycle: int = 0


class AxiMemory:
    """Memory behind the AXI4 master with random stalls, latency and injected bus errors.

    One coroutine serves all five channels. At each rising edge it takes the handshakes
    of the cycle that ends, checks the protocol, then drives the next cycle.

    Up to ``outstanding`` read bursts and as many write bursts are accepted, and the
    address ready of a direction stays low while that many are open. Bursts are served
    in order, each after its own latency counted from the acceptance of its address, so
    bursts in flight overlap. A write response also waits for the burst's last beat.
    BRQ_MEM_LATENCY="lo,hi" in the environment replaces the latency of every instance.

    While no burst is open and every valid is low, the coroutine sleeps until a valid, a
    ready or the reset changes. On waking it replays the skipped idle cycles, draws
    included, so the stalls and the cycle count are those of a model that woke every cycle.
    The ready outputs hold their last value while it sleeps.
    """

    def __init__(self, dut, rng, stall=0.0, latency=(1, 4), outstanding=SPEC_OUTSTANDING):
        self.dut = dut
        self.rng = rng
        self.stall = stall
        override = os.environ.get("BRQ_MEM_LATENCY")
        if override:
            latency = tuple(int(v) for v in override.split(","))
        self.latency = latency
        self.outstanding = outstanding
        self.words = {}
        self.rules = []
        self.violations = []
        self.reset_violations = []
        self.read_log = []
        self.write_log = []
        self.generation = 0
        self.reads_open = 0
        self.writes_open = 0
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        self.r_bursts = []
        self.r_beat = None
        self.aw_bursts = []
        self.w_beats = []
        self.w_bursts = []
        self.b_queue = []
        self.b_beat = None
        self.previous = {}
        self.driven = {}
        self.task = None
        self.asleep = False
        self.edge_time = None
        self.period = None
        self.edges = 0
        self._drive()

    @property
    def cycle(self):
        if not self.asleep:
            return self.edges
        return self.edges + self._edges_since(self.edge_time)

    # MEMORY ACCESS

    def write_words(self, address, values):
        for offset, value in enumerate(values):
            self.words[address + 8 * offset] = value & MASK64

    def read_words(self, address, count):
        return [self.words.get(address + 8 * offset, 0) for offset in range(count)]

    def fill(self, address, count, value):
        self.write_words(address, [value] * count)

    def inject(self, kind, low, high, count=None):
        rule = ErrorRule(kind, low, high, count)
        self.rules.append(rule)
        return rule

    def clear_errors(self):
        self.rules = []

    def writes_to(self, low, high):
        return [entry for entry in self.write_log if low <= entry[1] < high]

    def start(self):
        self.task = cocotb.start_soon(self._run())

    # HELPERS

    def _chance(self):
        return self.rng.random() >= self.stall

    def _wait(self):
        return self.rng.randint(*self.latency)

    def _error_for(self, kind, addresses):
        hit = False
        for rule in self.rules:
            if any(rule.hits(kind, a) for a in addresses):
                hit = True
                if rule.count is not None:
                    rule.count -= 1
        return SLVERR if hit else OKAY

    def _flag(self, text):
        self.violations.append(f"cycle {self.cycle}: {text}")

    def _check_request(self, kind, address, length, size, burst, ident):
        if size != 3:
            self._flag(f"{kind} size {size}")
        if burst != 1:
            self._flag(f"{kind} burst type {burst}")
        if length > 15:
            self._flag(f"{kind} len {length}")
        if ident != 0:
            self._flag(f"{kind} id {ident}")
        if address % 8:
            self._flag(f"{kind} address {address:#x} not 8-byte aligned")
        if (address & 0xFFF) + 8 * (length + 1) > 0x1000:
            self._flag(f"{kind} burst at {address:#x} len {length} crosses 4 KB")

    def _sample(self):
        dut = self.dut
        now = dict(
            rst_n=known(dut.rst_n),
            arvalid=known(dut.m_axi_arvalid), awvalid=known(dut.m_axi_awvalid),
            wvalid=known(dut.m_axi_wvalid),
            rready=known(dut.m_axi_rready), bready=known(dut.m_axi_bready))

        # Payloads are read only under their valid
        if now["arvalid"] == 1:
            now.update(araddr=known(dut.m_axi_araddr), arlen=known(dut.m_axi_arlen),
                       arsize=known(dut.m_axi_arsize), arburst=known(dut.m_axi_arburst),
                       arid=known(dut.m_axi_arid))
        if now["awvalid"] == 1:
            now.update(awaddr=known(dut.m_axi_awaddr), awlen=known(dut.m_axi_awlen),
                       awsize=known(dut.m_axi_awsize), awburst=known(dut.m_axi_awburst),
                       awid=known(dut.m_axi_awid))
        if now["wvalid"] == 1:
            now.update(wdata=known(dut.m_axi_wdata), wstrb=known(dut.m_axi_wstrb),
                       wlast=known(dut.m_axi_wlast))
        return now

    def _check_stable(self, now, valid, fields, handshake):
        before = self.previous
        if not before or before.get("rst_n") != 1 or now["rst_n"] != 1:
            return
        if before[valid] == 1 and not handshake:
            if now[valid] != 1:
                self._flag(f"{valid} dropped before its handshake")
            elif any(now[f] != before[f] for f in fields):
                self._flag(f"payload of {valid} changed before its handshake")

    # CYCLE

    async def _run(self):
        clk = self.dut.clk
        edge = RisingEdge(clk)
        quiet = 0
        while True:
            await edge
            self._step()
            quiet = quiet + 1 if self._idle() else 0
            if quiet >= QUIET_CYCLES:
                quiet = 0
                await self._sleep()

    def _step(self):
        now_time = get_sim_time()
        if self.edge_time is not None:
            self.period = now_time - self.edge_time
        self.edge_time = now_time
        self.edges += 1
        now = self._sample()
        self._handshakes(now)
        self.previous = now
        self._advance()
        self._drive()

    def _idle(self):
        now = self.previous
        return (self.period is not None
                and now["rst_n"] == 1 and now["rready"] == 1 and now["bready"] == 1
                and now["arvalid"] == 0 and now["awvalid"] == 0 and now["wvalid"] == 0
                and not (self.r_bursts or self.r_beat or self.aw_bursts or self.w_beats
                         or self.w_bursts or self.b_queue or self.b_beat))

    def _edges_since(self, time):
        """Rising clock edges after the given time up to now."""
        elapsed = get_sim_time() - time
        count = elapsed // self.period
        if count and elapsed % self.period == 0 and self.dut.clk.value != 1:
            count -= 1
        return count

    def steps_before_edge(self, count):
        """Simulator steps from now to a quarter period before the count-th rising edge
        from now, or None when there is no room for a timer."""
        if self.period is None:
            return None
        passed = self._edges_since(self.edge_time)
        target = self.edge_time + (passed + count) * self.period
        steps = target - self.period // 4 - get_sim_time()
        return steps if steps > 0 else None

    async def _sleep(self):
        dut = self.dut
        self.asleep = True
        await First(ValueChange(dut.m_axi_arvalid), ValueChange(dut.m_axi_awvalid),
                    ValueChange(dut.m_axi_wvalid), ValueChange(dut.m_axi_rready),
                    ValueChange(dut.m_axi_bready), ValueChange(dut.rst_n))
        skipped = self._edges_since(self.edge_time)
        self.asleep = False

        # Replay the idle cycles, whose samples are those of the cycle that ended
        if skipped:
            self.edge_time += skipped * self.period
            self.edges += skipped
            # Nothing changes while asleep, so every skipped cycle makes the same draws and
            # only the last cycle's draws set the readys.
            draw = self.rng.random
            for _ in range((skipped - 1) * self._draws_per_cycle()):
                draw()
            self._draw_ready()
            self._drive(draw=False)

    def _handshakes(self, now):
        in_reset = now["rst_n"] != 1
        if now["rst_n"] == 1:
            for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                if now[name] is None:
                    self._flag(f"{name} unknown out of reset")

        # Nothing is taken while reset is low; the reset checks report a stray valid.
        ar_take = self.ar_ready and now["arvalid"] == 1 and not in_reset
        aw_take = self.aw_ready and now["awvalid"] == 1 and not in_reset
        w_take = self.w_ready and now["wvalid"] == 1 and not in_reset
        self._check_stable(now, "arvalid", ("araddr", "arlen", "arsize", "arburst"), self._ar_took)
        self._check_stable(now, "awvalid", ("awaddr", "awlen", "awsize", "awburst"), self._aw_took)
        self._check_stable(now, "wvalid", ("wdata", "wstrb", "wlast"), self._w_took)
        self._ar_took, self._aw_took, self._w_took = ar_take, aw_take, w_take

        if in_reset:
            self._reset_seen(now)

        if self.r_beat is not None and now["rready"] == 1:
            burst, index = self.r_beat
            self.r_beat = None
            burst.beats.pop(0)
            if not burst.beats:
                self.r_bursts.remove(burst)
                if burst.generation == self.generation:
                    self.reads_open -= 1

        if self.b_beat is not None and now["bready"] == 1:
            if self.b_beat.generation == self.generation:
                self.writes_open -= 1
            self.b_beat = None

        if ar_take:
            address, length = now["araddr"], now["arlen"]
            self._check_request("read", address, length, now["arsize"], now["arburst"], now["arid"])
            self.reads_open += 1
            if self.reads_open > SPEC_OUTSTANDING:
                self._flag(f"read burst at {address:#x} makes {self.reads_open} outstanding")
            addresses = [address + 8 * k for k in range(length + 1)]
            burst = Burst(address, length, self.generation, wait=self._wait(), cycle=self.cycle)
            burst.resp = self._error_for("read", addresses)
            burst.beats = [(self.words.get(a, 0), burst.resp, k == length)
                           for k, a in enumerate(addresses)]
            self.r_bursts.append(burst)
            self.read_log.append((self.cycle, address, length + 1, burst.resp))

        if aw_take:
            address, length = now["awaddr"], now["awlen"]
            self._check_request("write", address, length, now["awsize"], now["awburst"], now["awid"])
            self.writes_open += 1
            if self.writes_open > SPEC_OUTSTANDING:
                self._flag(f"write burst at {address:#x} makes {self.writes_open} outstanding")
            self.aw_bursts.append(Burst(address, length, self.generation, wait=self._wait(),
                                        cycle=self.cycle))

        if w_take:
            if now["wstrb"] != 0xFF:
                self._flag(f"write strobes {now['wstrb']:#x}")
            self.w_beats.append(now["wdata"])
            if now["wlast"] == 1:
                self.w_bursts.append(self.w_beats)
                self.w_beats = []

        while self.aw_bursts and self.w_bursts:
            burst = self.aw_bursts.pop(0)
            data = self.w_bursts.pop(0)
            if len(data) != burst.length + 1:
                self._flag(f"write at {burst.address:#x}: {len(data)} beats for len {burst.length}")
            addresses = [burst.address + 8 * k for k in range(len(data))]
            burst.resp = self._error_for("write", addresses)
            if burst.resp == OKAY:
                self.write_words(burst.address, data)
            self.write_log.append((self.cycle, burst.address, data, burst.resp))
            self.b_queue.append(burst)

    def _reset_seen(self, now):
        # Transfers in flight are abandoned; owed responses are still delivered and drained.
        if self.generation_open():
            self.generation += 1
        self.reads_open = 0
        self.writes_open = 0
        self.aw_bursts = []
        self.w_beats = []
        self.w_bursts = []
        for name in ("arvalid", "awvalid", "wvalid"):
            if now[name] != 0:
                self.reset_violations.append(f"cycle {self.cycle}: {name} is {now[name]} in reset")
        for name in ("rready", "bready"):
            if now[name] != 1:
                self.reset_violations.append(f"cycle {self.cycle}: {name} is {now[name]} in reset")

    def generation_open(self):
        return self.reads_open or self.writes_open or self.aw_bursts or self.w_beats

    def _advance(self):
        for queue in (self.r_bursts, self.aw_bursts, self.b_queue):
            for burst in queue:
                if burst.wait > 0:
                    burst.wait -= 1

    def _draws_per_cycle(self):
        """Random draws that _draw_ready makes in the present state."""
        return (int(self.reads_open < self.outstanding) + int(self.writes_open < self.outstanding)
                + 1)

    def _draw_ready(self):
        self.ar_ready = int(self.reads_open < self.outstanding and self._chance())
        self.aw_ready = int(self.writes_open < self.outstanding and self._chance())
        self.w_ready = int(self._chance())

    def _put(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    def _drive(self, draw=True):
        if draw:
            self._draw_ready()

        if self.r_beat is None and self.r_bursts and self.r_bursts[0].wait == 0 and self._chance():
            burst = self.r_bursts[0]
            self.r_beat = (burst, 0)
        if self.r_beat is not None:
            data, resp, last = self.r_beat[0].beats[0]
            self._put("m_axi_rvalid", 1)
            self._put("m_axi_rdata", data)
            self._put("m_axi_rresp", resp)
            self._put("m_axi_rlast", int(last))
        else:
            self._put("m_axi_rvalid", 0)
            self._put("m_axi_rlast", 0)
        self._put("m_axi_rid", 0)

        if self.b_beat is None and self.b_queue and self.b_queue[0].wait == 0 and self._chance():
            self.b_beat = self.b_queue.pop(0)
        self._put("m_axi_bvalid", int(self.b_beat is not None))
        self._put("m_axi_bresp", self.b_beat.resp if self.b_beat is not None else 0)
        self._put("m_axi_bid", 0)

        self._put("m_axi_arready", self.ar_ready)
        self._put("m_axi_awready", self.aw_ready)
        self._put("m_axi_wready", self.w_ready)

    _ar_took = _aw_took = _w_took = False
