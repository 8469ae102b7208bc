import cocotb

from cd_env import CdBench, Slot
from test_brq_cd import scene_job

# A kill frees the state at once when no geometry beat is owed, so it must read free soon after.
FREE_WITHIN = 4


async def follow_up(bench, killed, name):
    """A new job in the killed job's state, whose result must match the model."""
    job = bench.add_job(scene_job(name, 4, killed.ctx, (killed.job + 1) % 8, killed.state,
                                  killed.cell + 4, geoaddr=killed.params.geoaddr + 0x400))
    blocks, scans = bench.plan_job(job)
    await bench.run_plan(blocks + scans)
    bench.check_result(job)
    bench.check_geo_done(job)


@cocotb.test()
async def test_kill_during_scan(dut):
    bench = CdBench(dut, seed=51)
    await bench.start()
    job = bench.add_job(scene_job("kill-scan", 5, 5, 3, 1, 8))
    assert job.slots >= 3
    blocks, scans = bench.plan_job(job)
    scans[1].actions.append((300, bench.kill_pulse(job.ctx, 1 << job.job)))
    stale = Slot(scan=job, gen=0)
    await bench.run_plan(blocks + scans[:2] + [stale])

    killed = bench.kill_cycles[job.key]
    bench.check_no_handoff(job)
    bench.check_geo_done(job)
    freed = bench.busy_falls(job, killed - 1)
    assert freed is not None and freed - killed <= FREE_WITHIN, f"state freed at {freed}, kill at {killed}"
    await follow_up(bench, job, "kill-scan-next")
    bench.check_clean()


@cocotb.test()
async def test_kill_before_first_scan(dut):
    bench = CdBench(dut, seed=52)
    await bench.start()
    job = bench.add_job(scene_job("kill-gap", 5, 0, 7, 0, 0))
    blocks, _ = bench.plan_job(job)
    blocks[-1].actions.append((400, bench.mean_pulse(job, job.k - 1)))
    gap = Slot(actions=[(5, bench.kill_pulse(job.ctx, 1 << job.job))])
    await bench.run_plan(blocks + [gap])

    killed = bench.kill_cycles[job.key]
    bench.check_no_handoff(job)
    bench.check_geo_done(job)
    freed = bench.busy_falls(job, killed - 1)
    assert freed is not None and freed - killed <= FREE_WITHIN, f"state freed at {freed}, kill at {killed}"
    assert bench.read_cycles == 0
    await follow_up(bench, job, "kill-gap-next")
    bench.check_clean()


@cocotb.test()
async def test_kill_with_geometry_outstanding_then_bus_error(dut):
    bench = CdBench(dut, seed=53)
    await bench.start()
    job = bench.add_job(scene_job("kill-geo", 6, 2, 4, 1, 3))
    bench.geo_hold = True
    bench.geo_errors[0] = 1
    blocks, _ = bench.plan_job(job)
    for slot in blocks[1:]:
        slot.actions.clear()
    blocks[1].actions.append((100, bench.kill_pulse(job.ctx, 1 << job.job)))
    blocks[2].actions.append((50, lambda: setattr(bench, "geo_hold", False)))
    await bench.run_plan(blocks[:4])

    killed = bench.kill_cycles[job.key]
    assert bench.geo_requests, "no geometry read was requested"
    beats = [cycle for cycle, number in bench.geo_accepted if number == 0]
    assert len(beats) == job.k, f"{len(beats)} beats of {job.k} taken"
    assert not [g for g in bench.geo_done if killed <= g[0] <= beats[-1]], \
        "geo_done before the last owed beat"
    done = bench.check_geo_done(job, err=0)
    assert done > beats[-1]
    assert bench.busy_at(job, beats[-1]), "state free while a geometry beat was owed"
    assert not bench.busy_at(job, done + FREE_WITHIN), "state still busy after the last beat"
    bench.check_no_handoff(job)
    await follow_up(bench, job, "kill-geo-next")
    bench.check_clean()


@cocotb.test()
async def test_geometry_bus_error(dut):
    bench = CdBench(dut, seed=54)
    await bench.start()
    job = bench.add_job(scene_job("geo-error", 7, 7, 0, 0, 24))
    bench.geo_errors[0] = 2
    blocks, _ = bench.plan_job(job)
    for slot in blocks[1:]:
        slot.actions.clear()
    blocks[1].actions.append((10, bench.kill_pulse(job.ctx, 1 << job.job)))
    await bench.run_plan(blocks[:3])

    done = bench.check_geo_done(job, err=1)
    assert done < bench.kill_cycles[job.key], "geo_done after the kill"
    bench.check_no_handoff(job)
    assert bench.read_cycles == 0
    await follow_up(bench, job, "geo-error-next")
    bench.check_clean()


@cocotb.test()
async def test_kill_during_handoff(dut):
    bench = CdBench(dut, seed=55)
    await bench.start()
    bench.ready_rate = 0.3
    job = bench.add_job(scene_job("kill-handoff", 9, 6, 1, 0, 17))
    bench.on_offer[job.key] = (6, bench.kill_pulse(job.ctx, 1 << job.job))
    blocks, scans = bench.plan_job(job)
    await bench.run_plan(blocks + scans)

    killed = bench.kill_cycles.get(job.key)
    assert killed is not None, "the result was never offered"
    taken = len(bench.cut.get(job.key, []))
    dut._log.info(f"{taken} of {len(job.expected)} result words taken before the kill")
    assert 0 < taken < len(job.expected)
    bench.check_no_handoff(job)
    bench.check_geo_done(job)
    assert bench.busy_at(job, killed) and not bench.busy_at(job, killed + FREE_WITHIN)
    await follow_up(bench, job, "kill-handoff-next")
    bench.check_clean()


@cocotb.test()
async def test_kill_of_queued_read_keeps_read_order(dut):
    bench = CdBench(dut, seed=56)
    await bench.start()
    bench.geo_hold = True
    held = bench.add_job(scene_job("order-x", 3, 2, 0, 0, 20, geoaddr=0x3000))
    killed = bench.add_job(scene_job("order-a", 3, 0, 1, 0, 0, geoaddr=0x3080))
    other = bench.add_job(scene_job("order-d", 3, 1, 2, 0, 8, geoaddr=0x3100))
    waiting = bench.add_job(scene_job("order-c", 3, 0, 3, 0, 12, geoaddr=0x3180))

    # The job behind the killed one in its state takes the state after the other job took
    # its own, so the other job's read must come first.
    def kill():
        bench.kill_pulse(killed.ctx, 1 << killed.job)()
        bench.awaiting_geometry.remove(killed)

    slot = Slot(actions=[(10, bench.job_pulse(held)), (20, bench.job_pulse(killed)),
                         (30, bench.job_pulse(other)), (40, bench.job_pulse(waiting)),
                         (60, kill), (200, lambda: setattr(bench, "geo_hold", False))])
    await bench.run_plan([slot, Slot()])

    order = [addr for _, addr, _ in bench.geo_requests]
    assert order == [0x3000, 0x3100, 0x3180], f"geometry reads at {[hex(a) for a in order]}"
    for job in (held, other, waiting):
        bench.check_geo_done(job)
    bench.check_clean()


@cocotb.test()
async def test_kill_of_other_job_at_read_pop(dut):
    # A kill that names another job of the context, in the cycle of a lone job's entry or in
    # one of the three after, meets the read queue's pop of that job. The job must still be
    # read, get its geometry event and scan.
    bench = CdBench(dut, seed=91)
    await bench.start()
    for offset in range(4):
        job = bench.add_job(scene_job(f"other-kill-{offset}", 2, 3, offset, 0, 4 * offset,
                                      geoaddr=0x5000 + 0x100 * offset))
        blocks, scans = bench.plan_job(job)
        blocks[0].actions.append((10 + offset, bench.kill_pulse(3, 1 << 7)))
        await bench.run_plan(blocks + scans)
        bench.check_geo_done(job)
        bench.check_result(job)
    bench.check_clean()
