import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from brq_model.engine import CodeEntry, epoch_in_window
from brq_model.job import sign_of_epoch
from brq_model.sched_model import KIND_BLOCK, KIND_FILL, tag_decode
from brq_model.words import decode_record

NCTX = 8
NJOB = 8
NENTRY = 32
MASK64 = (1 << 64) - 1
EXP_MASK = ((1 << 7) - 1) << 44


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return word


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


class Context:
    def __init__(self):
        self.enable = 0
        self.drain = 0
        self.weight = 1
        self.region_first = 0
        self.region_count = 0
        self.win_start = 0
        self.win_len = 0
        self.dring_base = 0
        self.dring_log2 = 0
        self.dring_head = 0
        self.rring_base = 0
        self.rring_log2 = 0
        self.rring_tail = 0


class SpectrumCacheModel:
    """Entries with a tag, a state and a count of references."""

    FREE, PEND, GRANT, VALID = range(4)

    def __init__(self, entries=NENTRY):
        self.state = [self.FREE] * NENTRY
        self.tag = [None] * NENTRY
        self.refs = [0] * NENTRY
        self.launched = [False] * NENTRY  # fill slot of the current tag launched
        self.freed_at = [-1] * NENTRY  # cycle of the last release that left no reference
        self.usable = entries
        self.order = list(range(NENTRY))

    def reserve(self, tag):
        """One reference on the entry of a code and rate, None when no entry is free."""
        hit = [e for e in range(self.usable) if self.tag[e] == tag and self.state[e] != self.FREE]
        if hit:
            self.refs[hit[0]] += 1
            return hit[0]
        free = [e for e in self.order if e < self.usable and not self.refs[e]
                and self.state[e] in (self.FREE, self.VALID)]
        if not free:
            return None
        e = free[0]
        self.tag[e] = tag
        self.state[e] = self.PEND
        self.launched[e] = False
        self.refs[e] = 1
        return e

    def release(self, e, cycle):
        """Drop one reference; False if the entry had none."""
        if not self.refs[e]:
            return False
        self.refs[e] -= 1
        if not self.refs[e]:
            self.freed_at[e] = cycle
            self.order.remove(e)
            self.order.append(e)
            if self.state[e] == self.PEND:
                self.state[e] = self.FREE
        return True

    def readable(self, e):
        """A block may read a referenced entry once it is valid or its fill has gone into the
        chain in an earlier slot, because fills write in the phase of block reads."""
        ready = self.state[e] == self.VALID or (self.state[e] == self.GRANT and self.launched[e])
        return ready and self.refs[e] > 0

    def held(self):
        return sum(1 for e in range(NENTRY) if self.refs[e])

    def valid_mask(self):
        return sum(1 << e for e in range(NENTRY) if self.state[e] == self.VALID)

    def fillable_mask(self):
        return sum(1 << e for e in range(NENTRY) if self.state[e] == self.PEND and self.refs[e])


class SchedEnv:
    """The scheduler with simple models of its neighbours, one step per clock cycle."""

    def __init__(self, dut, seed=1, slot_cycles=512):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slot_cycles = slot_cycles
        self.cycle = 0
        self.ctx = [Context() for _ in range(NCTX)]
        self.memory = {}
        self.read_errors = set()
        self.write_errors = set()
        self.write_errors_once = set()  # each answered SLVERR for its first write only
        self.stamps = set()
        self.codes = {}
        self.cache = SpectrumCacheModel()
        self.abort_pulse = 0

        # Pacing of the neighbours
        self.read_latency = (4, 12)
        self.write_latency = (3, 10)
        self.ready_chance = 0.8
        self.fold_latency = 40
        self.fold_depth = 3
        self.fold_errors = set()
        self.fill_latency = 1500
        self.mul_latency = 900
        self.done_latency = 1600
        self.det_latency = 60
        self.hold_fold = False
        self.results_allowed = None  # results det may hand off, None for no limit
        self.result_buffers = 2

        # Neighbour state
        self.read_queue = []
        self.read_beats = []
        self.write_req = None
        self.write_beats = []
        self.write_done = []
        self.chk_pending = []
        self.chk_wait = 0
        self.sgn_pending = []
        self.res_wait = 0
        self.res_rsp = []
        self.fold_queue = []
        self.timers = []
        self.det_results = []
        self.det_busy = 0
        self.det_head = None
        self.gen = {(c, j): 0 for c in range(NCTX) for j in range(NJOB)}
        self.last_out = 0  # last blocks granted and not yet done
        self.last_queued = []  # tags of last blocks granted and not yet launched
        self.space_seen = {}  # res_space and last blocks in flight, by cycle

        # Observations
        self.launches = []
        self.fold_cmds = []
        self.fill_grants = []
        self.kills = []
        self.releases = []
        self.reservations = []  # (cycle, holder, entry, code, rate)
        self.held_max = 0
        self.entry_bound = NCTX + 2 + 3  # current satellites, launch queue, launched before the multiply
        self.nsat_count = {}
        self.ev_record = [0] * NCTX
        self.ev_error = [0] * NCTX
        self.writes = []
        self.discards = 0
        self.writes_behind = 0  # write requests taken while an earlier response was due
        self.last_launches = []
        self.last_grants = []  # (cycle, ctx, (res_space, last blocks out) at the decision)
        self.in_use_checks = 0
        self.errors = []

    # MEMORY

    def write_descriptor(self, c, index, desc_words):
        ctx = self.ctx[c]
        base = ctx.dring_base + 512 * (index % (1 << ctx.dring_log2))
        for i, word in enumerate(desc_words):
            self.memory[(base + 8 * i) & 0xFFFFFFFF] = word & MASK64

    def post(self, c, descs):
        """Place descriptors at the producer index and advance it."""
        for desc_words in descs:
            self.write_descriptor(c, self.ctx[c].dring_head, desc_words)
            self.ctx[c].dring_head = (self.ctx[c].dring_head + 1) & 0xFFFF

    def record_at(self, c, index):
        ctx = self.ctx[c]
        base = ctx.rring_base + 16 * (index % (1 << ctx.rring_log2))
        return decode_record([self.memory.get(base, 0), self.memory.get(base + 8, 0)])

    def load_code(self, code, sign_base=0):
        self.codes[code] = CodeEntry(chips=None, sign_base=sign_base, sign_bits=[0] * 128)

    # DRIVE

    def sig(self, name):
        return int(getattr(self.dut, name).value)

    def drive_config(self):
        d = self.dut
        d.ctx_enable.value = pack([c.enable for c in self.ctx], 1)
        d.ctx_drain.value = pack([c.drain for c in self.ctx], 1)
        d.ctx_weight.value = pack([c.weight for c in self.ctx], 6)
        d.ctx_region_first.value = pack([c.region_first for c in self.ctx], 5)
        d.ctx_region_count.value = pack([c.region_count for c in self.ctx], 6)
        d.dring_base.value = pack([c.dring_base for c in self.ctx], 32)
        d.dring_log2.value = pack([c.dring_log2 for c in self.ctx], 4)
        d.dring_head.value = pack([c.dring_head for c in self.ctx], 16)
        d.rring_base.value = pack([c.rring_base for c in self.ctx], 32)
        d.rring_log2.value = pack([c.rring_log2 for c in self.ctx], 4)
        d.rring_tail.value = pack([c.rring_tail for c in self.ctx], 16)
        d.ctx_abort.value = self.abort_pulse
        self.abort_pulse = 0
        d.code_loaded.value = sum(1 << c for c in self.codes)

    def drive(self):
        d = self.dut
        self.drive_config()
        ready = lambda: int(self.rng.random() < self.ready_chance)

        # The base build has no CD unit behind these ports
        for name in ("res_cd", "geo_done_valid", "cd_res_valid", "scan_first"):
            getattr(d, name).value = 0

        # Descriptor reads
        d.desc_rd_req_ready.value = int(not self.read_queue and not self.read_beats)
        if self.read_beats and self.read_beats[0][0] <= self.cycle:
            _, data, last, err = self.read_beats[0]
            d.desc_rd_valid.value = 1
            d.desc_rd_data.value = data
            d.desc_rd_last.value = last
            d.desc_rd_err.value = err
        else:
            d.desc_rd_valid.value = 0
            d.desc_rd_data.value = 0
            d.desc_rd_last.value = 0
            d.desc_rd_err.value = 0

        # Writes
        d.wr_req_ready.value = int(self.write_req is None and len(self.write_done) < 4 and ready())
        d.wr_data_ready.value = int(self.write_req is not None and ready())
        if self.write_done and self.write_done[0][0] <= self.cycle:
            d.wr_done_valid.value = 1
            d.wr_done_err.value = self.write_done[0][1]
        else:
            d.wr_done_valid.value = 0
            d.wr_done_err.value = 0

        # Span check
        d.chk_req_ready.value = int(self.chk_wait == 0 and ready())
        rsp = [p for p in self.chk_pending if p[0] == self.cycle]
        d.chk_rsp_valid.value = int(bool(rsp))
        d.chk_rsp_window_ok.value = rsp[0][1] if rsp else 0
        d.chk_rsp_capture_ok.value = rsp[0][2] if rsp else 0

        # Sign check
        sgn = [p for p in self.sgn_pending if p[0] == self.cycle]
        d.sgn_chk_rsp_valid.value = int(bool(sgn))
        d.sgn_chk_ok.value = sgn[0][1] if sgn else 0

        # Reservation, answered a few cycles after acceptance
        d.res_req_ready.value = int(self.res_wait >= 2 and not self.res_rsp)
        rsp = [r for r in self.res_rsp if r[0] == self.cycle]
        d.res_rsp_valid.value = int(bool(rsp))
        d.res_rsp_entry.value = rsp[0][1] if rsp else 0
        d.entry_valid.value = self.cache.valid_mask()
        d.entry_fillable.value = self.cache.fillable_mask()

        # Fold
        d.fold_cmd_ready.value = int(len(self.fold_queue) < self.fold_depth and not self.hold_fold)
        head = self.fold_queue[0] if self.fold_queue else None
        head_ready = head is not None and head["ready"] <= self.cycle
        d.fold_blk_ready.value = int(head_ready and not head["err"])
        d.fold_blk_err.value = int(head_ready and head["err"])
        d.fold_blk_tag.value = head["tag"] if head else 0

        # Block completion
        done = [t for t in self.timers if t[0] <= self.cycle and t[1] == "done"]
        if done:
            d.blk_done_valid.value = 1
            d.blk_done_tag.value = done[0][2]
        else:
            d.blk_done_valid.value = 0
            d.blk_done_tag.value = 0
        self.done_now = done[0] if done else None

        # Results
        self.res_word = None
        gate_open = self.results_allowed is None or self.results_allowed > 0
        if self.det_results and self.det_results[0]["at"] <= self.cycle and gate_open:
            result = self.det_results[0]
            self.res_word = result
            d.res_valid.value = 1
            d.res_data.value = result["words"][result["next"]]
            d.res_last.value = int(result["next"] == len(result["words"]) - 1)
            d.res_ctx.value = result["ctx"]
            d.res_job.value = result["job"]
        else:
            d.res_valid.value = 0
            d.res_data.value = 0
            d.res_last.value = 0
            d.res_ctx.value = 0
            d.res_job.value = 0
        d.res_space.value = self.result_buffers - self.det_busy
        self.space_seen[self.cycle] = (self.result_buffers - self.det_busy, self.last_out)
        self.space_seen.pop(self.cycle - 64, None)

    # OBSERVE

    def observe(self):
        d = self.dut
        sig = self.sig

        # Every code with a referenced entry is in use until the release has been seen
        in_use = sig("code_in_use")
        for e in range(NENTRY):
            if self.cache.refs[e]:
                code = self.cache.tag[e][0]
                self.in_use_checks += 1
                if not in_use >> code & 1:
                    self.errors.append(f"code {code} not in use at cycle {self.cycle} while entry {e} "
                                       f"has {self.cache.refs[e]} references")

        # Descriptor read requests and beats
        if sig("desc_rd_req_valid") and sig("desc_rd_req_ready"):
            addr, length = sig("desc_rd_req_addr"), sig("desc_rd_req_len") + 1
            at = self.cycle + self.rng.randint(*self.read_latency)
            err_burst = any(addr + 8 * i in self.read_errors for i in range(length))
            for i in range(length):
                word = self.memory.get(addr + 8 * i, 0)
                self.read_beats.append((at + i, word, int(i == length - 1), int(err_burst)))
        if sig("desc_rd_valid") and sig("desc_rd_ready"):
            self.read_beats.pop(0)

        # Writes
        if sig("wr_req_valid") and sig("wr_req_ready"):
            self.writes_behind += bool(self.write_done)
            self.write_req = [sig("wr_req_addr"), sig("wr_req_len") + 1, 0, False]
            addr, length = self.write_req[0], self.write_req[1]
            if (addr & 0xFFF) + 8 * length > 4096 or addr & 7:
                self.errors.append(f"write burst {addr:#x} x{length} crosses 4 KB")
        if sig("wr_data_valid") and sig("wr_data_ready"):
            addr, length, beat, err = self.write_req
            address = addr + 8 * beat
            self.memory[address] = sig("wr_data")
            self.writes.append((self.cycle, address, sig("wr_data")))
            err = err or address in self.write_errors
            if address in self.write_errors_once:
                self.write_errors_once.discard(address)
                err = True
            if sig("wr_data_last") != int(beat == length - 1):
                self.errors.append(f"write last flag wrong at beat {beat}")
            self.write_req[2] = beat + 1
            self.write_req[3] = err
            if beat == length - 1:
                self.write_done.append((self.cycle + self.rng.randint(*self.write_latency), int(err)))
                self.write_req = None
        if sig("wr_done_valid"):
            self.write_done.pop(0)

        # Span check
        self.chk_wait = max(0, self.chk_wait - 1)
        if sig("chk_req_valid") and sig("chk_req_ready"):
            c, epoch, length = sig("chk_req_ctx"), sig("chk_req_epoch"), sig("chk_req_len")
            ctx = self.ctx[c]
            epochs = [(epoch + k) & 0xFFFF for k in range(length)]
            window_ok = all(epoch_in_window(e, ctx.win_start, ctx.win_len) for e in epochs)
            capture_ok = all(e in self.stamps for e in epochs)
            self.chk_pending.append((self.cycle + 2 + length // 8, int(window_ok), int(capture_ok)))
            self.chk_wait = 3 + length // 8
        self.chk_pending = [p for p in self.chk_pending if p[0] > self.cycle]

        # Sign check
        if sig("sgn_chk_valid"):
            code, epoch, length = sig("sgn_chk_code"), sig("sgn_chk_epoch"), sig("sgn_chk_len")
            entry = self.codes.get(code)
            ok = entry is not None and all(
                sign_of_epoch(entry, (epoch + k) & 0xFFFF) is not None for k in range(length))
            self.sgn_pending.append((self.cycle + 2, int(ok)))
        self.sgn_pending = [p for p in self.sgn_pending if p[0] > self.cycle]

        # Reservation
        self.res_rsp = [r for r in self.res_rsp if r[0] > self.cycle]
        if sig("res_req_valid"):
            if sig("res_req_ready"):
                holder = (sig("res_req_ctx"), sig("res_req_job"))
                code, rate = sig("res_req_code"), sig("res_req_rate")
                e = self.cache.reserve((code, rate))
                if e is None:
                    self.errors.append(f"no free entry for {holder} at cycle {self.cycle}")
                    e = 0
                self.reservations.append((self.cycle, holder, e, code, rate))
                self.nsat_count[holder] = self.nsat_count.get(holder, 0) + 1
                self.res_rsp.append((self.cycle + self.rng.randint(1, 4), e))
                self.res_wait = 0
            else:
                self.res_wait += 1
        self.held_max = max(self.held_max, self.cache.held())
        if self.cache.held() > self.entry_bound:
            self.errors.append(f"{self.cache.held()} entries held at cycle {self.cycle}")
        if sig("fill_grant_valid"):
            e = sig("fill_grant_entry")
            if self.cache.state[e] != self.cache.PEND:
                self.errors.append(f"fill granted on entry {e} in state {self.cache.state[e]}")
            self.cache.state[e] = self.cache.GRANT
            self.fill_grants.append((self.cycle, e))
        if sig("rel_sched_valid"):
            e = sig("rel_sched_entry")
            self.releases.append((self.cycle, e, in_use))
            if not self.cache.release(e, self.cycle):
                self.errors.append(f"release of entry {e} with no reference at cycle {self.cycle}")

        # Grants of last blocks, each decided a few cycles earlier with a result buffer free
        if int(d.u_grant.push_valid.value):
            tag = int(d.u_grant.push_tag.value)
            fields = tag_decode(tag)
            if fields["kind"] == KIND_BLOCK and fields["jlast"]:
                window = [self.space_seen[c] for c in range(self.cycle - 12, self.cycle)
                          if c in self.space_seen]
                self.last_grants.append((self.cycle, fields["ctx"], window[-1]))
                if not any(space > out for space, out in window):
                    self.errors.append(f"last block granted at cycle {self.cycle} with result "
                                       f"space and last blocks out {window[-4:]}")
                self.last_out += 1
                self.last_queued.append(tag & ~EXP_MASK)

        # Fold commands
        if sig("fold_cmd_valid") and sig("fold_cmd_ready"):
            cmd = dict(tag=sig("fold_cmd_tag"), epoch=sig("fold_cmd_epoch"), span=sig("fold_cmd_span"),
                       fcw=sig("fold_cmd_fcw"), sign=sig("fold_cmd_sign_en"), code=sig("fold_cmd_code"))
            fields = tag_decode(cmd["tag"])
            cmd["ready"] = self.cycle + self.fold_latency
            cmd["err"] = (fields["ctx"], cmd["epoch"]) in self.fold_errors
            if fields["gen"] != self.gen[(fields["ctx"], fields["job"])]:
                self.errors.append(f"fold command {cmd['tag']:#x} carries an old generation")
            self.fold_queue.append(cmd)
            self.fold_cmds.append((self.cycle, cmd))

        # Kill
        if sig("kill_valid"):
            c, jobs = sig("kill_ctx"), sig("kill_jobs")
            self.kills.append((self.cycle, c, jobs))
            self.fold_queue = [q for q in self.fold_queue if tag_decode(q["tag"])["ctx"] != c]
            dropped = [t for t in self.last_queued if tag_decode(t)["ctx"] == c]
            self.last_queued = [t for t in self.last_queued if tag_decode(t)["ctx"] != c]
            self.last_out -= len(dropped)
            for j in range(NJOB):
                if jobs >> j & 1:
                    self.gen[(c, j)] ^= 1
                    self.nsat_count.pop((c, j), None)
                    self.det_results = [r for r in self.det_results
                                        if not ((r["ctx"], r["job"]) == (c, j) and r["next"] == 0)]
            self.det_busy = len(self.det_results)

        # Discard
        if sig("fold_blk_discard"):
            if not self.fold_queue:
                self.errors.append("discard with an empty fold queue")
            else:
                head = self.fold_queue.pop(0)
                if head["tag"] in self.last_queued:
                    self.last_queued.remove(head["tag"])
                    self.last_out -= 1
            self.discards += 1

        # Launch
        if sig("launch_valid"):
            tag = sig("launch_tag")
            fields = tag_decode(tag)
            self.launches.append((self.cycle, tag, sig("launch_code"), sig("launch_rate")))
            if fields["kind"] == KIND_BLOCK:
                head = self.fold_queue.pop(0) if self.fold_queue else None
                if head is None or (head["tag"] & ~EXP_MASK) != (tag & ~EXP_MASK):
                    self.errors.append(f"launched block {tag:#x} is not fold's head")
                elif head["ready"] > self.cycle - 1 or head["err"]:
                    self.errors.append(f"launched block {tag:#x} before fold had it ready")
                holder = (fields["ctx"], fields["job"])
                if fields["gen"] != self.gen[holder]:
                    self.errors.append(f"launched block {tag:#x} carries an old generation")
                e = fields["entry"]
                if not self.cache.readable(e):
                    self.errors.append(f"launched block {tag:#x} on entry {e} in state "
                                       f"{self.cache.state[e]}, not held or not yet filled")
                self.timers.append((self.cycle + self.done_latency, "done", tag))
                # Every launched block reads its entry up to the multiply, also when it is dropped
                self.timers.append((self.cycle + self.mul_latency, "read", (e, tag, self.cycle)))
                if fields["dhi"] and fields["clast"]:
                    self.timers.append((self.cycle + self.mul_latency, "release", e))
                if fields["jlast"]:
                    self.last_launches.append(self.cycle)
                    if tag & ~EXP_MASK in self.last_queued:
                        self.last_queued.remove(tag & ~EXP_MASK)
            elif fields["kind"] == KIND_FILL:
                self.cache.launched[fields["entry"]] = True
                self.timers.append((self.cycle + self.fill_latency, "fill", fields["entry"]))

        # Timers: fill completion, release by the multiply, block completion
        for timer in [t for t in self.timers if t[0] <= self.cycle and t[1] != "done"]:
            self.timers.remove(timer)
            if timer[1] == "fill":
                e = timer[2]
                if self.cache.state[e] == self.cache.GRANT:
                    self.cache.state[e] = self.cache.VALID
            elif timer[1] == "read":
                e, tag, at = timer[2]
                if self.cache.freed_at[e] >= at:
                    self.errors.append(f"block {tag:#x} launched at cycle {at} read entry {e} "
                                       f"after its last reference was released at cycle "
                                       f"{self.cache.freed_at[e]}")
            elif timer[1] == "release":
                if not self.cache.release(timer[2], self.cycle):
                    self.errors.append(f"multiply released entry {timer[2]} with no reference")
        if self.done_now is not None:
            self.timers.remove(self.done_now)
            fields = tag_decode(self.done_now[2])
            holder = (fields["ctx"], fields["job"])
            self.last_out -= fields["jlast"]

            # As ncacc does, a block of an older generation is dropped and gives no result
            if fields["jlast"]:
                nsat = self.nsat_count.pop(holder, 1)
            if fields["jlast"] and fields["gen"] == self.gen[holder]:
                self.det_busy += 1
                if self.det_busy > self.result_buffers:
                    self.errors.append("detection had no result space for a last block")
                self.det_results.append(dict(ctx=holder[0], job=holder[1], at=self.cycle + self.det_latency,
                                             next=0, words=self.result_words(holder, nsat)))

        # Result hand-off
        if self.res_word is not None and sig("res_ready"):
            result = self.res_word
            result["next"] += 1
            if result["next"] == len(result["words"]):
                self.det_results.pop(0)
                self.det_busy -= 1
                if self.results_allowed is not None:
                    self.results_allowed -= 1

        # Events
        for c in range(NCTX):
            self.ev_record[c] += (sig("ev_record") >> c) & 1
            self.ev_error[c] += (sig("ev_ctx_error") >> c) & 1

    # RESULTS

    def result_words(self, holder, nsat=1):
        """Summary and peak words of a job: NSAT from the job, A and saturation from its ctx."""
        c, job = holder
        aexp = (7 * c + 3 * job + 1) & 0xFF
        summary = (nsat << 48) | (aexp << 56) | ((c & 1) << 40)
        return [summary] + [((c << 60) | (job << 56) | (k << 8) | 0xA5) for k in range(8 * nsat)]

    # RUN

    async def start(self, clock=True):
        """Start the clock, unless an earlier environment of the same test did, and reset."""
        if clock:
            self.dut.rst_n.value = 0
            Clock(self.dut.clk, 10, unit="ns", impl="gpi").start()
        await self.reset()

    async def reset(self):
        d = self.dut
        await FallingEdge(d.clk)
        d.rst_n.value = 0
        self.drive()
        for _ in range(3):
            await FallingEdge(d.clk)
            self.drive()
        d.rst_n.value = 1
        self.cycle = 0

    async def step(self, cycles=1):
        """Advance; each cycle drives the inputs at the falling edge and then observes."""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.observe()
            self.cycle += 1

    async def run_until(self, condition, limit, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"timed out after {limit} cycles waiting for {what}")

    def entries_of(self, holder):
        """Entries a job reserved, in satellite order."""
        return [e for _, h, e, _, _ in self.reservations if h == holder]

    def reserved_jobs(self):
        jobs = []
        for _, holder, _, _, _ in self.reservations:
            if holder not in jobs:
                jobs.append(holder)
        return jobs

    def check_clean(self):
        assert not self.errors, "; ".join(self.errors[:5])
