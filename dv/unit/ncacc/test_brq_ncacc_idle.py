import cocotb

from test_brq_ncacc import (NPHASE, SLOT, Bench, Reference, idle_slot, job_blocks,
                            seed_of)

# Reads start this long after the last block has entered, well past any write-back delay.
QUIET = 2 * SLOT


@cocotb.test()
async def test_rows_written_back_when_idle(dut):
    """With nothing behind the last cell, its rows still leave the row cache: every index of
    both cells of a job reads back as the model's sum once the stream has gone idle."""
    bench = Bench(dut, seed_of("idle"))
    rng = bench.rng
    await bench.reset()
    reference = Reference()
    count = 3
    slots = job_blocks(rng, 5, 1, [14, 19], count, 9,
                       [[rng.randrange(NPHASE) for _ in range(count)] for _ in range(2)],
                       [[9, rng.randint(7, 11), rng.randint(7, 11)] for _ in range(2)])
    grids = {}
    for slot in slots:
        grids[slot.cell] = reference.block(slot)["grid"]

    # Idle slots keep the stream running with no block, so no row is claimed after the job.
    quiet_slots = (QUIET + 2 * NPHASE) // SLOT + 1
    start = len(slots) * SLOT + QUIET
    for step in range(2 * NPHASE):
        cell = (14, 19)[step // NPHASE]
        phase = (step * 7) % NPHASE
        bench.directed_reads[start + step] = (cell, phase, int(grids[cell][phase]))
    slots += [idle_slot() for _ in range(quiet_slots)]
    await bench.run(slots, Reference())
