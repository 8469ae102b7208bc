import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

import regmap as rm
from brq_model import Descriptor, Satellite
from env import CLOCK_NS, Env, job_cycles, marks_every_ms
from scenes import SatelliteSpec, doppler_cells, make_scene

LOW_IN_RESET = ["s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready",
                "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "s_axil_bvalid",
                "s_axil_rvalid", "irq"]
HIGH_IN_RESET = ["m_axi_bready", "m_axi_rready"]


def check_reset_outputs(env, cycle):
    dut = env.dut
    for name in LOW_IN_RESET:
        if getattr(dut, name).value != 0:
            env.fail(f"{name} is {getattr(dut, name).value} in reset cycle {cycle}, not 0")
    for name in HIGH_IN_RESET:
        if getattr(dut, name).value != 1:
            env.fail(f"{name} is {getattr(dut, name).value} in reset cycle {cycle}, not 1")


async def hold_reset(env, cycles):
    """Hold reset and check every output in each cycle that samples it low."""
    dut = env.dut
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        check_reset_outputs(env, cycle)
    dut.rst_n.value = 1
    env._fresh_model()
    await RisingEdge(dut.clk)


async def small_job(env, name, c, epoch):
    scene = make_scene(name, 3, [SatelliteSpec(code=13, delay=999.0, amplitude=0.4)])
    await env.capture(epoch, scene.beats, count=3)
    await env.load_code(13, scene.chips[13])
    await env.setup_context(c, region=(0, 2), window=(epoch, 3))
    desc = Descriptor(epoch=epoch, span=1, nc=3, sats=[Satellite(13)],
                      cells=doppler_cells(0, 0, 0.0, 2, 500.0), threshold=40)
    return desc


@cocotb.test()
async def reset_in_mid_traffic(dut):
    env = Env(dut, "reset/mid traffic", stall=0.3, latency=(4, 16))
    await env.start()
    desc = await small_job(env, "reset/scene", 0, 20)
    env.post(0, desc)
    await env.ring(0)
    await env.poll(rm.ctx(0, rm.CTX_STATUS), rm.CTXST_BUSY, rm.CTXST_BUSY, 4000, interval=4)

    # a capture and a code load are in flight with the job when reset falls
    await env.start_capture(700)
    stream = cocotb.start_soon(env.stream.send(env.np_rng.integers(0, 1 << 16, 4096),
                                               marks_every_ms(4096)))
    await env.cycles(700)
    env.mem.write_words(env.code_address(14), env.np_rng.integers(0, 1 << 62, 19).tolist())
    await env.write(rm.CODE_ADDR, env.code_address(14))
    await env.write(rm.CODE_CMD, rm.CODE_GO | 14)
    for _ in range(400):
        if env.mem.reads_open:
            break
        await env.cycles(1)
    if not env.mem.reads_open:
        env.fail("no read burst in flight at reset")
    await hold_reset(env, 64)
    stream.cancel()
    env.stream.dut.s_axis_tvalid.value = 0

    for address, value in rm.RESET_VALUES.items():
        await env.expect_read(address, value, text="after reset")
    for offset, value in rm.CTX_RESET_VALUES.items():
        await env.expect_read(rm.ctx(0, offset), value, text="after reset")
    await env.check_stamps(range(0, 128, 3))

    # the engine runs a job normally afterwards
    desc = await small_job(env, "reset/scene after", 0, 90)
    await env.run_jobs(0, [desc], limit=job_cycles(desc))
    env.finish()


@cocotb.test()
async def outputs_in_power_up_reset(dut):
    env = Env(dut, "reset/power up")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    env.mem.start()

    # The first edge is the one that samples reset low, so checks start after it.
    await RisingEdge(dut.clk)
    for cycle in range(8):
        await RisingEdge(dut.clk)
        check_reset_outputs(env, cycle)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await env.expect_read(rm.ID, rm.ID_VALUE)
    env.finish()


@cocotb.test()
async def access_in_first_cycle(dut):
    env = Env(dut, "reset/first cycle")
    await env.start()
    dut.rst_n.value = 0
    for _ in range(6):
        await RisingEdge(dut.clk)

    dut.rst_n.value = 1
    dut.s_axil_awaddr.value = rm.CAP_EPOCH
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x0ACE
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_araddr.value = rm.ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axis_tdata.value = 0x1234
    dut.s_axis_tuser.value = 1
    dut.s_axis_tvalid.value = 1
    await RisingEdge(dut.clk)
    env._fresh_model()
    for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axis_tready"):
        if getattr(dut, name).value != 1:
            env.fail(f"{name} low in the first cycle after reset")

    pending = {"aw": dut.s_axil_awready.value == 1, "w": dut.s_axil_wready.value == 1,
               "ar": dut.s_axil_arready.value == 1}
    dut.s_axis_tvalid.value = 0
    bresp = rdata = None
    for _ in range(32):
        dut.s_axil_awvalid.value = int(not pending["aw"])
        dut.s_axil_wvalid.value = int(not pending["w"])
        dut.s_axil_arvalid.value = int(not pending["ar"])
        await RisingEdge(dut.clk)
        pending["aw"] |= dut.s_axil_awready.value == 1
        pending["w"] |= dut.s_axil_wready.value == 1
        pending["ar"] |= dut.s_axil_arready.value == 1
        if dut.s_axil_bvalid.value == 1 and bresp is None:
            bresp = int(dut.s_axil_bresp.value)
        if dut.s_axil_rvalid.value == 1 and rdata is None:
            rdata = int(dut.s_axil_rdata.value)
        if bresp is not None and rdata is not None:
            break
    env.regs.idle()
    await RisingEdge(dut.clk)
    if bresp != rm.OKAY or rdata != rm.ID_VALUE:
        env.fail(f"first-cycle accesses gave bresp {bresp} and ID {rdata}")
    await env.expect_read(rm.CAP_EPOCH, 0x0ACE)
    env.finish()
