import cocotb

from brq_model.words import DONE, FAILED, NONE, RESULT, Satellite
from sched_env import NCTX, SchedEnv
from test_brq_sched import RATE, SEED, configure, job, records, standard

SLOW = 0.015
FAST = 1.0


class DrainEnv(SchedEnv):
    """Scheduler environment with its own write-data pacing and a log of the result stream."""

    def __init__(self, dut, seed, data_chance):
        super().__init__(dut, seed)
        self.data_chance = data_chance
        self.serial = 0
        self.first_offer = {}  # cycle each job's summary was first offered
        self.last_taken = {}  # cycle each job's last result word was taken

    def drive(self):
        super().drive()
        self.dut.wr_data_ready.value = int(self.write_req is not None
                                           and self.rng.random() < self.data_chance)
        if self.res_word is not None and self.res_word["next"] == 0:
            self.first_offer.setdefault(self.holder_of(self.res_word), self.cycle)

    def observe(self):
        result = self.res_word
        if result is not None and self.sig("res_ready") and result["next"] == len(result["words"]) - 1:
            self.last_taken[self.holder_of(result)] = self.cycle
        super().observe()

    @staticmethod
    def holder_of(result):
        return (result["ctx"], result["job"], result["serial"])

    def back_to_back(self):
        """Pairs of results where the second summary came in the cycle after the first's end."""
        return [(a, b) for a, end in self.last_taken.items()
                for b, start in self.first_offer.items() if start == end + 1]


def tag_results(env):
    # Jobs of one context reuse a job bit, so each result gets a serial number
    for result in env.det_results:
        if "serial" not in result:
            result["serial"] = env.serial
            env.serial += 1


async def step_tagged(env, cycles=1):
    for _ in range(cycles):
        tag_results(env)
        await env.step()


def check_result_block(env, problems, name, resaddr, words, written):
    """The first written words of a result block in memory and in write order, none past them."""
    for index, word in enumerate(words[1:written + 1]):
        if env.memory.get(resaddr + 8 * index) != word:
            got = env.memory.get(resaddr + 8 * index)
            problems.append(f"{name} result word {index} is {got if got is None else hex(got)}, "
                            f"expected {word:#x}")
            break
    order = [address for _, address, _ in env.writes if resaddr <= address < resaddr + 0x400]
    if order != [resaddr + 8 * k for k in range(written)]:
        problems.append(f"{name} wrote {len(order)} result words out of order or past "
                        f"{written}: {[hex(a - resaddr) for a in order[:20]]}")


def check_record(problems, name, record, jobid, status, cause, nsat, summary=None):
    if (record["jobid"], record["status"], record["cause"]) != (jobid, status, cause):
        problems.append(f"{name} record {record['jobid']} status {record['status']} cause "
                        f"{record['cause']}, expected {jobid} {status} {cause}")
    if record["nsat"] != nsat:
        problems.append(f"{name} record NSAT {record['nsat']}, expected {nsat}")
    if summary is not None:
        aexp = (summary >> 56) - 256 * ((summary >> 63) & 1)
        if record["aexp"] != aexp or record["saturated"] != (summary >> 40) & 1:
            problems.append(f"{name} record A {record['aexp']} sat {record['saturated']}, "
                            f"expected {aexp} {(summary >> 40) & 1}")


# PAIR OF HELD RESULTS

async def held_pair(dut, data_chance, error_beat=None):
    """Two jobs of one context whose results are held in detection until both are there, then
    let go so the second summary follows the first job's last word. With error_beat the first
    job has three satellites (bursts of 16 and 8) and a bus error lands on that beat."""
    c = 3
    env = DrainEnv(dut, SEED + 80, data_chance)
    standard(env)
    configure(env, c, first=8, count=4)
    if error_beat is None:
        first = job(60, [(0, 8, 0, 0)], nc=1, epoch=20, resaddr=0x600000)
    else:
        sats = [Satellite(code=code, rate=RATE) for code in (4, 5, 6)]
        first = job(60, [(0, 8, 0, 0), (1, 9, 0, 0), (2, 10, 0, 0)], sats=sats, nc=1, epoch=20,
                    resaddr=0x600000)
        env.write_errors = {0x600000 + 8 * error_beat}
    second = job(61, [(0, 11, 0, 0)], nc=1, epoch=30, resaddr=0x610000)
    env.results_allowed = 0
    await env.start()
    env.post(c, [first.words(), second.words()])

    # Hold both results, then open the gate
    problems = []
    for _ in range(40000):
        tag_results(env)
        if len(env.det_results) == 2 and env.det_results[1]["at"] <= env.cycle:
            break
        await env.step()
    else:
        problems.append(f"{len(env.det_results)} results held in detection")
        return problems
    held = [(r["ctx"], r["job"]) for r in env.det_results]
    if held != [(c, 0), (c, 1)]:
        problems.append(f"results held in order {held}")
    words = [r["words"] for r in env.det_results]
    env.results_allowed = None

    limit = env.cycle + (60000 if data_chance < 0.5 else 8000)
    while env.ev_record[c] < 2 and env.cycle < limit:
        await step_tagged(env)
    await step_tagged(env, 300)

    # The stream case under test
    if ((c, 0, 0), (c, 1, 1)) not in env.back_to_back():
        problems.append(f"second summary not offered right after the first job's last word: "
                        f"last taken {env.last_taken}, first offers {env.first_offer}")

    # One record each, with the NSAT and results of its own job
    problems += env.errors[:3]
    if env.ev_record[c] != 2 or sum(env.ev_record) != 2:
        problems.append(f"{env.ev_record[c]} records of context {c}, {sum(env.ev_record)} in all")
    if env.sig("rring_head") >> (16 * c) & 0xFFFF != 2:
        problems.append(f"RRING_HEAD {env.sig('rring_head') >> (16 * c) & 0xFFFF}")
    if env.ctx[c].rring_base + 32 in env.memory:
        problems.append("a third record slot was written")
    if env.det_results:
        problems.append("detection still holds result words")
    got = records(env, c, 2)
    if error_beat is None:
        check_record(problems, "job 60", got[0], 60, DONE, NONE, 1, words[0][0])
        check_result_block(env, problems, "job 60", first.resaddr, words[0], 8)
    else:
        check_record(problems, "job 60", got[0], 60, FAILED, RESULT, 3)
        check_result_block(env, problems, "job 60", first.resaddr, words[0],
                           16 if error_beat < 16 else 24)
    check_record(problems, "job 61", got[1], 61, DONE, NONE, 1, words[1][0])
    check_result_block(env, problems, "job 61", second.resaddr, words[1], 8)
    return problems


@cocotb.test()
async def test_drain_normal_slow(dut):
    """Job ends after its only burst with write data ready in 1.5 % of cycles."""
    problems = await held_pair(dut, SLOW)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_drain_normal_fast(dut):
    """Job ends after its only burst with write data always ready."""
    problems = await held_pair(dut, FAST)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_drain_error_first_burst_slow(dut):
    """Bus error on the first of two bursts, so the second burst is drained, slow write data."""
    problems = await held_pair(dut, SLOW, error_beat=2)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_drain_error_first_burst_fast(dut):
    """Bus error on the first of two bursts, write data always ready."""
    problems = await held_pair(dut, FAST, error_beat=2)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_drain_error_last_burst_slow(dut):
    """Bus error on the last burst, so the drain starts with every word already taken."""
    problems = await held_pair(dut, SLOW, error_beat=18)
    assert not problems, "; ".join(problems)


# EIGHT CONTEXTS

async def drain_eight_run(dut, seed, first):
    """One run of two one-block jobs in each context: the problems found, the summaries
    offered right after a last word, and the writes issued while a response was due."""
    env = DrainEnv(dut, seed, SLOW)
    standard(env)
    descs = {}
    for c in range(NCTX):
        configure(env, c, first=4 * c, count=4)
        descs[c] = [job(100 + 2 * c + k, [(0, 4 * c + k, 0, 0)], nc=1, epoch=8 + c + k,
                        resaddr=0x400000 + 0x1000 * c + 0x400 * k) for k in range(2)]
    await env.start(clock=first)
    for c in range(NCTX):
        env.post(c, [d.words() for d in descs[c]])

    while min(env.ev_record) < 2 and env.cycle < 120000:
        await step_tagged(env)
    await step_tagged(env, 300)

    problems = list(env.errors[:3])
    pairs = env.back_to_back()
    dut._log.info("seed %d: %d summaries offered right after the previous job's last word, "
                  "%d writes issued while an earlier response was due", seed, len(pairs),
                  env.writes_behind)
    for c in range(NCTX):
        if env.ev_record[c] != 2:
            problems.append(f"{env.ev_record[c]} records of context {c}")
            continue
        for k, (desc, record) in enumerate(zip(descs[c], records(env, c, 2))):
            expected = env.result_words((c, k))
            name = f"job {desc.jobid}"
            check_record(problems, name, record, desc.jobid, DONE, NONE, 1, expected[0])
            check_result_block(env, problems, name, desc.resaddr, expected, 8)
    if env.det_results:
        problems.append("detection still holds result words")
    return problems, len(pairs), env.writes_behind


@cocotb.test()
async def test_drain_eight_contexts(dut):
    """Two one-block jobs in each of the 8 contexts with write data ready in 1.5 % of cycles,
    so finished results queue in detection and meet the end of the previous drain."""
    # Both meetings depend on how the fetches of the eight contexts fall, so runs with
    # further seeds follow until each has been seen. Every run is checked in full.
    problems, pairs, behind = [], 0, 0
    for index in range(6):
        found, run_pairs, run_behind = await drain_eight_run(dut, SEED + 81 + index, index == 0)
        problems += found
        pairs += run_pairs
        behind += run_behind
        if pairs and behind:
            break
    if not pairs:
        problems.append("no summary followed a last word in the next cycle")
    if not behind:
        problems.append("no write was issued while a record awaited its response")
    assert not problems, "; ".join(problems[:12])
