import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from env import CLOCK_NS, Env
from test_jobs import span_across_ring_end  # noqa: F401
from test_reset import check_reset_outputs

# CONTROL OUTPUTS
# The address and data buses (m_axi_awaddr, m_axi_araddr, m_axi_wdata, m_axi_wstrb and
# s_axil_rdata) are not listed, because they may hold anything while their valid is low.
CONTROL_OUTPUTS = [
    "s_axis_tready",
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp",
    "s_axil_arready", "s_axil_rvalid", "s_axil_rresp",
    "m_axi_awid", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awvalid",
    "m_axi_wlast", "m_axi_wvalid", "m_axi_bready",
    "m_axi_arid", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_arvalid",
    "m_axi_rready",
    "irq",
]
IDLE_CYCLES = 16


def unknown(dut):
    return [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


def check_known(env, when):
    names = unknown(env.dut)
    if names:
        values = ", ".join(f"{name} = {getattr(env.dut, name).value}" for name in names)
        env.fail(f"{values} {when}")


async def watch_reset(env):
    """Check the outputs at the end of every edge's time step while rst_n is low."""
    dut = env.dut
    cycle = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.rst_n.value != 0:
            return cycle
        check_reset_outputs(env, cycle)
        check_known(env, f"in reset cycle {cycle}")
        cycle += 1


# The check needs the power-up state, so it runs ahead of every other test of the simulation.
@cocotb.test(stage=-1)
async def outputs_known_after_reset(dut):
    env = Env(dut, "netlist/reset from x")

    # START STATE
    # Registers hold X until the first edge, so some outputs must be unknown here. If none is,
    # the run did not start from X and the check below would prove nothing.
    await Timer(CLOCK_NS, "ns")
    at_start = unknown(dut)
    dut._log.info(f"{len(at_start)} of {len(CONTROL_OUTPUTS)} control outputs unknown before "
                  f"the first edge: {' '.join(at_start)}")
    if not at_start:
        env.fail("every control output is known before the first edge, so the run did not "
                 "start from X")

    # RESET AND IDLE
    watcher = cocotb.start_soon(watch_reset(env))
    await env.start()
    reset_cycles = await watcher
    for cycle in range(IDLE_CYCLES):
        check_known(env, f"in idle cycle {cycle} after reset")
        await RisingEdge(dut.clk)
    dut._log.info(f"{len(CONTROL_OUTPUTS)} control outputs checked in {reset_cycles} reset "
                  f"cycles and {IDLE_CYCLES} idle cycles after them")
    env.finish()
