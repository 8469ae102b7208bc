from cocotb.triggers import Lock, RisingEdge

OKAY = 0


def known(value):
    """Integer of a sampled value, None when any bit is X or Z."""
    try:
        return int(value)
    except ValueError:
        return None


class AxiLiteMaster:
    """Register access over the AXI4-Lite slave, one read and one write at a time."""

    def __init__(self, dut, rng=None, gap=0.0):
        self.dut = dut
        self.clk = dut.clk
        self.rng = rng
        self.gap = gap
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.idle()

    def idle(self):
        dut = self.dut
        dut.s_axil_awvalid.value = 0
        dut.s_axil_awaddr.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_wvalid.value = 0
        dut.s_axil_wdata.value = 0
        dut.s_axil_wstrb.value = 0
        dut.s_axil_bready.value = 0
        dut.s_axil_arvalid.value = 0
        dut.s_axil_araddr.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_rready.value = 0

    def _delay(self):
        if self.rng is None or self.gap <= 0:
            return 0
        count = 0
        while self.rng.random() < self.gap and count < 8:
            count += 1
        return count

    async def write(self, address, data, strobe=0xF):
        dut = self.dut
        async with self.write_lock:
            aw_wait, w_wait, b_wait = self._delay(), self._delay(), self._delay()
            aw_done = w_done = b_done = False
            dut.s_axil_awaddr.value = address
            dut.s_axil_wdata.value = data & 0xFFFFFFFF
            dut.s_axil_wstrb.value = strobe
            resp = None
            cycle = 0
            while not b_done:
                aw_valid = int(not aw_done and cycle >= aw_wait)
                w_valid = int(not w_done and cycle >= w_wait)
                b_ready = int(cycle >= b_wait)
                dut.s_axil_awvalid.value = aw_valid
                dut.s_axil_wvalid.value = w_valid
                dut.s_axil_bready.value = b_ready
                await RisingEdge(self.clk)
                if aw_valid and dut.s_axil_awready.value == 1:
                    aw_done = True
                if w_valid and dut.s_axil_wready.value == 1:
                    w_done = True
                if b_ready and dut.s_axil_bvalid.value == 1:
                    resp = known(dut.s_axil_bresp.value)
                    b_done = True
                cycle += 1
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            dut.s_axil_bready.value = 0
            return resp

    async def read(self, address):
        dut = self.dut
        async with self.read_lock:
            ar_wait, r_wait = self._delay(), self._delay()
            ar_done = False
            dut.s_axil_araddr.value = address
            cycle = 0
            while True:
                ar_valid = int(not ar_done and cycle >= ar_wait)
                r_ready = int(cycle >= r_wait)
                dut.s_axil_arvalid.value = ar_valid
                dut.s_axil_rready.value = r_ready
                await RisingEdge(self.clk)
                if ar_valid and dut.s_axil_arready.value == 1:
                    ar_done = True
                if r_ready and dut.s_axil_rvalid.value == 1:
                    data = known(dut.s_axil_rdata.value)
                    resp = known(dut.s_axil_rresp.value)
                    break
                cycle += 1
            dut.s_axil_arvalid.value = 0
            dut.s_axil_rready.value = 0
            return data, resp
