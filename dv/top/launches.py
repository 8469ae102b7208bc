import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from brq_model.sched_model import KIND_BLOCK, KIND_FILL, KIND_IDLE, KIND_SCAN, tag_decode

KIND_NAMES = {KIND_IDLE: "idle", KIND_BLOCK: "block", KIND_FILL: "fill", KIND_SCAN: "scan"}


@dataclass
class Launch:
    cycle: int
    kind: int
    ctx: int
    job: int
    jlast: bool
    tag: int

    @property
    def owner(self):
        """Context charged with the slot, None for an idle slot."""
        return None if self.kind == KIND_IDLE else self.ctx


def find_scheduler(dut):
    """The instance in brq_top that drives the launch port."""
    try:
        candidate = dut.u_sched
        candidate.launch_valid
        return candidate
    except AttributeError:
        pass
    for child in dut:
        try:
            child.launch_valid
            child.launch_tag
            return child
        except (AttributeError, TypeError):
            continue
    raise AttributeError("no instance of brq_top has launch_valid and launch_tag")


class LaunchMonitor:
    """Records every slot that the scheduler launches into the chain."""

    def __init__(self, dut, cycle):
        self.dut = dut
        self.cycle = cycle              # callable giving the testbench cycle count
        self.sched = find_scheduler(dut)
        self.launches = []
        self.listeners = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        valid, tag = self.sched.launch_valid, self.sched.launch_tag
        while True:
            await RisingEdge(valid)
            await ReadOnly()
            if not valid.value.is_resolvable or int(valid.value) != 1:
                continue
            word = int(tag.value)
            fields = tag_decode(word)
            launch = Launch(self.cycle(), fields["kind"], fields["ctx"], fields["job"],
                            bool(fields["jlast"]), word)
            self.launches.append(launch)
            for listener in self.listeners:
                listener(launch)

    def since(self, cycle):
        return [launch for launch in self.launches if launch.cycle >= cycle]

    def blocks(self, ctx, launches=None):
        return sum(1 for launch in (self.launches if launches is None else launches)
                   if launch.kind == KIND_BLOCK and launch.ctx == ctx)

    def gaps(self, launches=None):
        """Cycles between consecutive launches other than one slot."""
        launches = self.launches if launches is None else launches
        return [(a.cycle, b.cycle - a.cycle) for a, b in zip(launches, launches[1:])
                if b.cycle - a.cycle != 512]
