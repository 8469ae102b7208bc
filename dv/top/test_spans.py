import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from brq_model import Cell, Descriptor, Satellite, words
from brq_model.sched_model import tag_decode
from env import Env, job_cycles
from launches import KIND_BLOCK
from scenes import SatelliteSpec, doppler_cells, fcw_of, make_scene


def job(epoch, span, nc, first_cell, doppler, code):
    return Descriptor(epoch=epoch, span=span, nc=nc, sats=[Satellite(code)],
                      cells=doppler_cells(0, first_cell, doppler, 2, 250.0), threshold=40)


async def run_cases(env, c, cases):
    """Post every case, check that the model agrees with its cause, then check the records."""
    for name, desc, cause in cases:
        index = env.post(c, desc)
        expected = words.decode_record(env.posted[c][index][1])["cause"]
        if expected != cause:
            env.fail(f"model gives cause {words.CAUSE_NAMES.get(expected)} for '{name}', "
                     f"the case expects {words.CAUSE_NAMES[cause]}")
    await env.ring(c)
    await env.wait_records(c, len(cases), 60000)
    for name, _, cause in cases:
        record = await env.take_record(c)
        seen = words.decode_record(record)["cause"]
        if seen != cause:
            env.fail(f"'{name}': cause {words.CAUSE_NAMES.get(seen)}, "
                     f"expected {words.CAUSE_NAMES[cause]}")
        env.check_record(c, record)


@cocotb.test()
async def spans_at_window_and_capture_edges(dut):
    env = Env(dut, "spans/window and capture edges")
    await env.start()
    specs = [SatelliteSpec(code=11, delay=811.75, doppler=900.0, amplitude=0.4)]
    scene = make_scene("spans/edges scene", 8, specs)
    await env.capture(300, scene.beats, count=8)
    await env.load_code(11, scene.chips[11])

    # Captured epochs 300 to 307, window 301 to 310.
    await env.setup_context(1, region=(4, 12), window=(301, 10), dring_log2=3, rring_log2=3)
    cases = [
        ("first epoch of the window", job(301, 2, 1, 4, 900.0, 11), words.NONE),
        ("last captured epoch", job(306, 1, 2, 6, 900.0, 11), words.NONE),
        ("one epoch past the capture", job(307, 2, 1, 8, 900.0, 11), words.CAPTURE),
        ("captured, before the window", job(300, 1, 1, 10, 900.0, 11), words.WINDOW),
        ("last epoch of the window", job(310, 1, 1, 12, 900.0, 11), words.CAPTURE),
        ("one epoch past the window", job(310, 1, 2, 14, 900.0, 11), words.WINDOW),
    ]
    await run_cases(env, 1, cases)
    env.finish()


@cocotb.test()
async def span_across_epoch_and_ring_wrap(dut):
    env = Env(dut, "spans/epoch and ring wrap")
    await env.start()
    specs = [SatelliteSpec(code=2, delay=1500.5, doppler=-1200.0, amplitude=0.4)]
    scene = make_scene("spans/wrap scene", 6, specs)
    await env.capture(0xFFFD, scene.beats, count=6)
    await env.load_code(2, scene.chips[2])

    # Epochs 65533 to 2 sit in ring milliseconds 125 to 127 and 0 to 2, and the window
    # 65534 to 3 wraps as well.
    await env.setup_context(4, region=(20, 8), window=(0xFFFE, 6))
    cases = [
        ("span over both wraps", job(0xFFFF, 2, 1, 20, -1200.0, 2), words.NONE),
        ("blocks on either side of the wraps", job(0xFFFE, 1, 3, 22, -1200.0, 2), words.NONE),
        ("captured, before the window", job(0xFFFD, 2, 1, 24, -1200.0, 2), words.WINDOW),
        ("last window epoch not captured", job(2, 2, 1, 26, -1200.0, 2), words.CAPTURE),
    ]
    await run_cases(env, 4, cases)
    await env.check_stamps([125, 126, 127, 0, 1, 2])
    env.finish()


# REFUSAL AFTER ACCEPTANCE
# An accepted job's window is pinned, so no port sequence makes snap refuse its span. The test
# moves the first epoch of one ring read out of the window on its way from fold to snap, which
# snap then refuses as it would a span that lost its stamps.

BLOCK_FIELDS = ("ctx", "job", "ord", "cfirst", "clast")


def block_key(tag):
    return tuple(tag[name] for name in BLOCK_FIELDS)


class ReadRefusal:
    """Refuses the ring read of the first fold command whose tag matches, and records which
    other blocks of that job were folded and not yet done at the refusal."""

    def __init__(self, dut, env, monitor, wanted, epoch):
        self.dut = dut
        self.env = env
        self.monitor = monitor
        self.wanted = wanted
        self.epoch = epoch
        self.victim = None
        self.refused_at = None
        self.errors = 0
        self.folded = set()
        self.done = set()
        self.pending = set()

    def start(self):
        cocotb.start_soon(self._run())

    def _of_job(self, tag):
        return self.victim is not None and (tag["ctx"], tag["job"]) == \
            (self.victim["ctx"], self.victim["job"])

    def _launched(self):
        tags = [tag_decode(launch.tag) for launch in self.monitor.launches
                if launch.kind == KIND_BLOCK]
        return {block_key(tag) for tag in tags if self._of_job(tag)}

    async def _run(self):
        dut = self.dut
        commands = reads = 0
        state = "idle"
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.fold_cmd_valid.value) and int(dut.fold_cmd_ready.value):
                tag = tag_decode(int(dut.fold_cmd_tag.value))
                if self.victim is None and self.wanted(tag):
                    self.victim = dict(tag, index=commands)
                commands += 1
            if int(dut.fold_blk_ready.value):
                tag = tag_decode(int(dut.fold_blk_tag.value))
                if self._of_job(tag):
                    self.folded.add(block_key(tag))
            if int(dut.blk_done_valid.value):
                tag = tag_decode(int(dut.blk_done_tag.value))
                if self._of_job(tag):
                    self.done.add(block_key(tag))
            if int(dut.rd_data_valid.value) and int(dut.rd_data_ready.value) \
                    and int(dut.rd_data_err.value):
                self.errors += 1
                if self.refused_at is None:
                    self.refused_at = self.env.mem.cycle
                    folded = (self.folded | self._launched()) - {block_key(self.victim)}
                    self.pending = folded - self.done

            # The values seen here are taken at the next edge. The force goes on once every
            # read ahead of the victim's has been taken, and comes off after the victim's.
            action = None
            if state == "sent":
                action, state = Release(), "released"
            elif state == "idle" and self.victim is not None and reads == self.victim["index"]:
                action, state = Force(self.epoch), "forced"
            if int(dut.rd_req_valid.value) and int(dut.rd_req_ready.value):
                state = "sent" if state == "forced" else state
                reads += 1
            if action is not None:
                await Timer(1, "ps")
                dut.rd_req_epoch.value = action


def failed_record(desc, index):
    return words.record_words(desc.jobid, words.FAILED, words.SPAN, False, desc.nsat, 0, index)


@cocotb.test()
async def span_refused_behind_folded_block(dut):
    env = Env(dut, "spans/refused behind folded block")
    await env.start()
    epoch = 500
    specs = [SatelliteSpec(code=5, delay=300.25, doppler=700.0, amplitude=0.4),
             SatelliteSpec(code=6, delay=1400.5, doppler=-900.0, amplitude=0.4),
             SatelliteSpec(code=7, delay=90.75, doppler=200.0, amplitude=0.4)]
    scene = make_scene("spans/refused scene", 4, specs)
    await env.capture(epoch, scene.beats, count=4)
    for code in sorted(scene.chips):
        await env.load_code(code, scene.chips[code])
    failing, other = 1, 3
    await env.setup_context(failing, region=(0, 8), window=(epoch, 4))
    await env.setup_context(other, region=(16, 8), window=(epoch, 4))

    # Satellite 0 of the failing job has two blocks ahead of the refused first read of
    # satellite 1. The next job of the context and the other context's jobs must complete.
    failing_job = Descriptor(epoch=epoch, span=1, nc=2, sats=[Satellite(5), Satellite(6)],
                             cells=[Cell(0, 0, fcw_of(700.0)), Cell(1, 1, fcw_of(-900.0))],
                             threshold=40)
    next_job = Descriptor(epoch=epoch + 1, span=1, nc=3, sats=[Satellite(6)],
                          cells=doppler_cells(0, 2, -900.0, 2, 250.0), threshold=40)
    other_jobs = [Descriptor(epoch=epoch, span=2, nc=2, sats=[Satellite(7)],
                             cells=doppler_cells(0, 16, 200.0, 2, 250.0), threshold=40),
                  Descriptor(epoch=epoch + 1, span=1, nc=3, sats=[Satellite(5), Satellite(7)],
                             cells=[Cell(0, 18, fcw_of(700.0)), Cell(1, 19, fcw_of(200.0))],
                             threshold=40)]

    monitor = env.watch_launches()
    refusal = ReadRefusal(dut, env, monitor,
                          lambda tag: tag["ctx"] == failing and tag["sat"] == 1
                          and tag["cfirst"] == 1, (epoch + 100) & 0xFFFF)
    refusal.start()
    indices = [env.post(failing, failing_job), env.post(failing, next_job)]
    env.posted[failing][indices[0]] = (failing_job, failed_record(failing_job, indices[0]), None,
                                       None)
    other_indices = [env.post(other, desc) for desc in other_jobs]
    await env.ring(failing)
    await env.ring(other)

    # records in ring order, the failed one first, and the rest bit for bit
    limit = sum(job_cycles(desc) for desc in [failing_job, next_job] + other_jobs)
    seen = await env.collect(failing, len(indices), limit)
    if seen != indices:
        env.fail(f"context {failing}: records for {seen}, expected {indices}")
    seen = await env.collect(other, len(other_jobs), limit)
    if seen != other_indices:
        env.fail(f"context {other}: records for {seen}, expected {other_indices}")

    # the case ran
    if refusal.victim is None:
        env.fail("no fold command for satellite 1 of the failing job")
    if refusal.errors != 1:
        env.fail(f"{refusal.errors} refused reads, expected one")
    if not refusal.pending:
        env.fail(f"no block of the failing job was folded and still short of accumulation at "
                 f"the refusal (cycle {refusal.refused_at}), folded {sorted(refusal.folded)}, "
                 f"done {sorted(refusal.done)}")
    dut._log.info(f"refusal at cycle {refusal.refused_at}, blocks of the job folded and not "
                  f"done then: {sorted(refusal.pending)}")
    env.finish()
