from cocotb.triggers import RisingEdge


class StreamSource:
    """Sample beats on the AXI4-Stream input; every accepted beat goes to the listeners."""

    def __init__(self, dut, rng=None, gap=0.0):
        self.dut = dut
        self.clk = dut.clk
        self.rng = rng
        self.gap = gap
        self.listeners = []
        self.violations = []
        self.sent = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0

    async def send(self, beats, marks):
        dut = self.dut
        index = 0
        total = len(beats)
        while index < total:
            valid = not (self.rng is not None and self.gap > 0 and self.rng.random() < self.gap)
            dut.s_axis_tvalid.value = int(valid)
            dut.s_axis_tdata.value = int(beats[index])
            dut.s_axis_tuser.value = int(bool(marks[index]))
            await RisingEdge(self.clk)
            if dut.rst_n.value == 1 and dut.s_axis_tready.value != 1:
                self.violations.append(f"tready low out of reset at beat {self.sent}")
            if valid and dut.s_axis_tready.value == 1:
                for listener in self.listeners:
                    listener(int(beats[index]), bool(marks[index]))
                index += 1
                self.sent += 1
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tuser.value = 0
