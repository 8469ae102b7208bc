import cocotb
from cocotb.triggers import Combine

import regmap as rm
from env import Env

UNMAPPED = [0x008, 0x00C, 0x018, 0x01C, 0x038, 0x03C, 0x050, 0x0FC, 0x138, 0x13C, 0x178,
            0x2F8, 0x2FC, 0x300, 0x33C, 0x3FC, 0x600, 0x604, 0x800, 0xFFC]


@cocotb.test()
async def reset_values(dut):
    env = Env(dut, "regs/reset values")
    await env.start()
    for address, value in rm.RESET_VALUES.items():
        await env.expect_read(address, value)
    await env.expect_read(rm.BUILD, rm.build_word(env.cd_build), 0xFFFF)
    for c in range(rm.NCTX):
        for offset, value in rm.CTX_RESET_VALUES.items():
            await env.expect_read(rm.ctx(c, offset), value, text=f"context {c}")
    for slot in range(0, rm.RING_MS, 9):
        await env.expect_read(rm.stamp(slot), 0)
    if dut.irq.value != 0:
        env.fail("irq high after reset")
    env.finish()


@cocotb.test()
async def unmapped_and_read_only(dut):
    env = Env(dut, "regs/unmapped and read only")
    await env.start()
    for address in UNMAPPED:
        data = await env.read(address, expect=rm.SLVERR)
        if data != 0:
            env.fail(f"unmapped read {address:#05x} returned {data:#x}")
        await env.write(address, 0xFFFFFFFF, expect=rm.SLVERR)

    for address in rm.READ_ONLY:
        before = await env.read(address)
        await env.write(address, ~before & 0xFFFFFFFF, expect=rm.OKAY)
        await env.expect_read(address, before, text="after a write to a read-only register")
    for offset in rm.CTX_READ_ONLY:
        await env.write(rm.ctx(3, offset), 0xFFFF, expect=rm.OKAY)
        await env.expect_read(rm.ctx(3, offset), 0)
    await env.write(rm.stamp(5), 0x3FFFF, expect=rm.OKAY)
    await env.expect_read(rm.stamp(5), 0)

    # wstrb is ignored, every write is a full-word write
    await env.regs.write(rm.CAP_COUNT, 0x1234, strobe=0x1)
    await env.expect_read(rm.CAP_COUNT, 0x1234)
    await env.regs.write(rm.CAP_EPOCH, 0xBEEF, strobe=0x0)
    await env.expect_read(rm.CAP_EPOCH, 0xBEEF)
    env.finish()


@cocotb.test()
async def read_write_fields(dut):
    env = Env(dut, "regs/read write fields", axil_gap=0.4)
    await env.start()
    command_bits = {rm.CAP_CTRL: rm.CAP_START | rm.CAP_STOP, rm.CODE_CMD: rm.CODE_GO}
    for address, mask in rm.RW_MASKS.items():
        await env.write(address, 0xFFFFFFFF & ~command_bits.get(address, 0))
        await env.expect_read(address, mask, text="all ones")
        await env.write(address, 0)
        await env.expect_read(address, 0, text="zero")
    await env.write(rm.CODE_ADDR, 0x1234_5678)
    await env.expect_read(rm.CODE_ADDR, 0x1234_5678)
    for offset, mask in rm.CTX_RW_MASKS.items():
        command_bits = rm.CTL_ENABLE | rm.CTL_ABORT if offset == rm.CTX_CTRL else 0
        await env.write(rm.ctx(6, offset), 0xFFFFFFFF & ~command_bits)
        await env.expect_read(rm.ctx(6, offset), mask)
        await env.write(rm.ctx(6, offset), 0)

    # configuration fields at their limits
    limits = {rm.CTX_WEIGHT: [1, 32, 17], rm.CTX_REGION: [rm.region_word(0, 32), rm.region_word(31, 1),
              rm.region_word(5, 0), rm.region_word(12, 20)],
              rm.CTX_WINDOW: [rm.window_word(0xFFFF, 128), rm.window_word(7, 0)],
              rm.DRING_BASE: [0xFFFF_FE00, 0x200], rm.DRING_LOG2: [8, 0, 3],
              rm.RRING_BASE: [0xFFFF_FFF0, 0x10], rm.RRING_LOG2: [8, 0, 1]}
    for offset, values in limits.items():
        for value in values:
            await env.write(rm.ctx(2, offset), value)
            await env.expect_read(rm.ctx(2, offset), value, text=f"offset {offset:#x}")
    env.finish()


@cocotb.test()
async def configuration_ranges(dut):
    env = Env(dut, "regs/configuration ranges")
    await env.start()
    c = 4
    await env.write(rm.ctx(c, rm.CTX_WEIGHT), 9)
    await env.write(rm.ctx(c, rm.CTX_REGION), rm.region_word(3, 4))
    await env.write(rm.ctx(c, rm.CTX_WINDOW), rm.window_word(100, 20))
    await env.write(rm.ctx(c, rm.DRING_LOG2), 2)
    await env.write(rm.ctx(c, rm.RRING_LOG2), 2)
    refused = [(rm.CTX_WEIGHT, 0), (rm.CTX_WEIGHT, 33), (rm.CTX_WEIGHT, 63),
               (rm.CTX_REGION, rm.region_word(31, 2)), (rm.CTX_REGION, rm.region_word(0, 33)),
               (rm.CTX_REGION, rm.region_word(16, 17)),
               (rm.CTX_WINDOW, rm.window_word(0, 129)), (rm.CTX_WINDOW, rm.window_word(5, 255)),
               (rm.DRING_LOG2, 9), (rm.DRING_LOG2, 15), (rm.RRING_LOG2, 9)]
    kept = {rm.CTX_WEIGHT: 9, rm.CTX_REGION: rm.region_word(3, 4),
            rm.CTX_WINDOW: rm.window_word(100, 20), rm.DRING_LOG2: 2, rm.RRING_LOG2: 2}
    for offset, value in refused:
        await env.write(rm.ctx(c, offset), value, expect=rm.SLVERR)
        await env.expect_read(rm.ctx(c, offset), kept[offset], text=f"after refused {value:#x}")
    env.finish()


@cocotb.test()
async def configuration_locked_while_enabled(dut):
    env = Env(dut, "regs/configuration locked")
    await env.start()
    c = 1
    await env.setup_context(c, region=(0, 4), window=(0, 16), enable=True)
    for offset in (rm.CTX_WEIGHT, rm.CTX_REGION, rm.CTX_WINDOW, rm.DRING_BASE, rm.DRING_LOG2,
                   rm.RRING_BASE, rm.RRING_LOG2):
        before = await env.read(rm.ctx(c, offset))
        await env.write(rm.ctx(c, offset), 1 if offset != rm.CTX_REGION else rm.region_word(8, 1),
                        expect=rm.SLVERR)
        await env.expect_read(rm.ctx(c, offset), before, text="locked configuration")
    for offset in (rm.DRING_HEAD, rm.RRING_TAIL):
        await env.write(rm.ctx(c, offset), 0)
    await env.enable(c, False)
    await env.write(rm.ctx(c, rm.CTX_WEIGHT), 5)
    await env.expect_read(rm.ctx(c, rm.CTX_WEIGHT), 5)
    env.finish()


@cocotb.test()
async def region_overlap_on_enable(dut):
    env = Env(dut, "regs/region overlap")
    await env.start()
    await env.setup_context(0, region=(0, 8), window=(0, 4))
    await env.setup_context(1, region=(4, 4), window=(0, 4), enable=False)
    await env.enable(1, expect=rm.SLVERR)
    await env.expect_read(rm.ctx(1, rm.CTX_CTRL), 0, rm.CTL_ENABLE, "refused enable")
    await env.setup_context(2, region=(8, 8), window=(0, 4), enable=False)
    await env.enable(2)
    await env.setup_context(3, region=(5, 0), window=(0, 4), enable=False)
    await env.enable(3)
    await env.setup_context(4, region=(15, 2), window=(0, 4), enable=False)
    await env.enable(4, expect=rm.SLVERR)
    await env.setup_context(5, region=(16, 16), window=(0, 4), enable=False)
    await env.enable(5)
    await env.expect_read(rm.ctx(5, rm.CTX_CTRL), rm.CTL_ENABLE, rm.CTL_ENABLE)

    # a disabled context does not block, a refused one changed nothing
    await env.enable(0, False)
    await env.enable(1)
    await env.enable(0, expect=rm.SLVERR)
    await env.expect_read(rm.ctx(0, rm.CTX_CTRL), 0, rm.CTL_ENABLE)
    env.finish()


@cocotb.test()
async def interrupt_status_and_counters(dut):
    env = Env(dut, "regs/interrupts and counters")
    await env.start()
    await env.write(rm.IRQ_ENABLE, rm.IRQ_CAP_SLIP)

    # two early marks give two slips
    beats = [0] * 700
    marks = [False] * 700
    marks[0] = marks[100] = marks[300] = True
    await env.start_capture(50)
    await env.stream.send(beats, marks)
    await env.stop_capture()
    await env.cycles(4)
    await env.expect_read(rm.CAP_SLIPS, 2)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_SLIP, rm.IRQ_CAP_SLIP)
    if dut.irq.value != 1:
        env.fail("irq low with slip status enabled")

    # W1C: zeros leave the bit, ones clear it
    await env.write(rm.IRQ_STATUS, 0)
    await env.expect_read(rm.IRQ_STATUS, rm.IRQ_CAP_SLIP, rm.IRQ_CAP_SLIP)
    await env.write(rm.IRQ_ENABLE, 0)
    await env.cycles(2)
    if dut.irq.value != 0:
        env.fail("irq high with nothing enabled")
    await env.write(rm.IRQ_STATUS, rm.IRQ_CAP_SLIP)
    await env.expect_read(rm.IRQ_STATUS, 0, rm.IRQ_CAP_SLIP)

    # any write clears the counters
    await env.write(rm.CAP_SLIPS, 0x55)
    await env.expect_read(rm.CAP_SLIPS, 0)
    await env.write(rm.CAP_DROPPED, 7)
    await env.expect_read(rm.CAP_DROPPED, 0)
    env.finish()


@cocotb.test()
async def read_and_write_together(dut):
    env = Env(dut, "regs/read and write together")
    await env.start()
    for round_index in range(8):
        value = 0x100 + round_index
        write = cocotb.start_soon(env.write(rm.CAP_EPOCH, value))
        read = cocotb.start_soon(env.read(rm.CAP_COUNT))
        await Combine(write, read)
        await env.expect_read(rm.CAP_EPOCH, value)
        write = cocotb.start_soon(env.write(rm.CAP_COUNT, value))
        read = cocotb.start_soon(env.read(rm.CAP_COUNT))
        await Combine(write, read)
        if read.result() not in (value, 0x100 + round_index - 1 if round_index else 0):
            env.fail(f"read during a write of the same register gave {read.result():#x}")
    env.finish()
