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
        tvalid, tdata, tuser, tready, rst_n = (dut.s_axis_tvalid, dut.s_axis_tdata,
                                               dut.s_axis_tuser, dut.s_axis_tready, dut.rst_n)
        edge = RisingEdge(self.clk)
        gaps = self.rng is not None and self.gap > 0
        driven_valid = driven_user = None
        index = 0
        total = len(beats)
        while index < total:
            valid = int(not (gaps and self.rng.random() < self.gap))
            data = int(beats[index])
            mark = int(bool(marks[index]))

            # Only the data changes on most beats
            if valid != driven_valid:
                tvalid.value = valid
                driven_valid = valid
            tdata.value = data
            if mark != driven_user:
                tuser.value = mark
                driven_user = mark
            await edge

            ready = tready.value == 1
            if not ready and rst_n.value == 1:
                self.violations.append(f"tready low out of reset at beat {self.sent}")
            if valid and ready:
                for listener in self.listeners:
                    listener(data, bool(mark))
                index += 1
                self.sent += 1
        tvalid.value = 0
        tuser.value = 0
