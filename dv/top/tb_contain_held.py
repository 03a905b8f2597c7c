import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

import ref_contain as rc
import ref_model as rm
from scoreboard import now_ns
from tb_common import burst_beats, seed_from_env, start_write
from tb_contain_common import OKAY, PORT_STATUS, SLVERR, CreditHold, full_beats, recover, start

# a W beat of an accepted AW may wait this long for WREADY before it counts as held up
W_WAIT_CYCLES = 200
# how long past the trigger an answer that is missing is still watched for, to show how late it is
WATCH_CYCLES = 3000
QUIET_NS = 1000
STREAM_LIMIT = 512
CONFIG_ANSWER_LINK_CYCLES = 20_000
LINK_NS = 2.0
COMMAND = 0x04
OUTBOUND_IDLE = 1 << 20


def host_ns(count):
    return count * rc.HOST_PERIOD_NS


@dataclass
class Write:
    label: str
    address: int
    data: list
    ident: int
    offered: float
    accepted: float = None
    taken: int = 0
    w_done: float = None
    answered: float = None
    resp: int = None

    @property
    def beats(self):
        return len(self.data)


class OrderedWrites:
    """Writes whose W beats are offered only from their AW's acceptance on, in AW order, as a manager
    that never offers write data ahead of its address. Keeps the longest run of cycles an offered W beat
    waited with WREADY low."""

    def __init__(self, harness):
        self.dut = harness.dut
        self.master = harness.axi.write_if
        self.offered = deque()
        self.owed = deque()
        self.writes = []
        self.waiting = 0
        self.longest = 0
        self.longest_write = None
        self.longest_beat = None
        self.longest_since = None
        self.feeding = deque()
        self.fed = Event()
        self.tasks = [cocotb.start_soon(self._watch()), cocotb.start_soon(self._feed())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def issue(self, label, address, beats, ident, size=5):
        master = self.master
        event = Event()
        master.in_flight_operations += 1
        master._idle.clear()
        aw = start_write(master, address, beats, ident, size, event)
        write = Write(label, address, beats, ident, now_ns())
        self.offered.append(write)
        self.writes.append(write)
        master.aw_channel.send_nowait(aw)
        cocotb.start_soon(self._answer(write, event))
        return write

    async def _answer(self, write, event):
        await event.wait()
        write.answered = now_ns()
        write.resp = int(event.data.resp)

    async def _feed(self):
        channel = self.master.w_channel
        while True:
            while not self.feeding:
                self.fed.clear()
                await self.fed.wait()
            write = self.feeding.popleft()
            for index, (data, strobe) in enumerate(write.data):
                beat = channel._transaction_obj()
                beat.wdata = data
                beat.wstrb = strobe
                beat.wlast = index == write.beats - 1
                beat.wuser = 0
                await channel.send(beat)

    async def _watch(self):
        dut = self.dut
        edge = RisingEdge(dut.aclk_i)
        while True:
            await edge
            try:
                aw = int(dut.s_axi_awvalid_i.value) and int(dut.s_axi_awready_o.value)
                wvalid = int(dut.s_axi_wvalid_i.value)
                wready = int(dut.s_axi_wready_o.value)
            except ValueError:
                continue
            if aw and self.offered:
                write = self.offered.popleft()
                write.accepted = now_ns()
                self.owed.append(write)
                self.feeding.append(write)
                self.fed.set()
            if not wvalid or not self.owed:
                self.waiting = 0
                continue
            write = self.owed[0]
            if wready:
                self.waiting = 0
                write.taken += 1
                if write.taken == write.beats:
                    write.w_done = now_ns()
                    self.owed.popleft()
                continue
            self.waiting += 1
            if self.waiting > self.longest:
                self.longest = self.waiting
                self.longest_write = write
                self.longest_beat = write.taken + 1
                self.longest_since = now_ns() - host_ns(self.waiting - 1)

    async def until(self, condition, timeout_ns):
        deadline = now_ns() + timeout_ns
        while not condition():
            if now_ns() >= deadline:
                return False
            await RisingEdge(self.dut.aclk_i)
        return True

    def w_wait_problem(self, origin):
        if self.longest <= W_WAIT_CYCLES:
            return None
        write = self.longest_write
        return (f"W beat {self.longest_beat} of {write.beats} of the {write.label} (AW accepted at "
                f"{write.accepted - origin:+.1f} ns from the trigger) offered with WREADY low for "
                f"{self.longest} host cycles from {self.longest_since - origin:+.1f} ns, limit {W_WAIT_CYCLES}")

    def describe(self, write, origin):
        if write.accepted is None:
            return f"{write.label}: AW not accepted"
        text = (f"{write.label}: AW accepted at {write.accepted - origin:+.1f} ns from the trigger, "
                f"{write.taken} of {write.beats} W beats taken")
        if write.answered is None:
            return text + ", no B"
        return text + f", B {write.resp} at {rc.cycles(write.answered - origin)} host cycles"


class DelayedConfigWrites:
    """Hands configuration writes to the endpoint behind port only the given link cycles after they
    arrive, so their completions come that much later."""

    def __init__(self, harness, port, link_cycles):
        self.dut = harness.dut
        self.dll = harness.phy(port).dll
        self.deliver = self.dll.on_tlp
        self.link_cycles = link_cycles
        self.delivered = []
        self.dll.on_tlp = self._receive

    def _receive(self, tlp, packet):
        if tlp.fmt_type not in rm.CFG_WRITE_TYPES:
            self.deliver(tlp, packet)
            return
        cocotb.start_soon(self._later(tlp, packet))

    async def _later(self, tlp, packet):
        await ClockCycles(self.dut.link_clk_i, self.link_cycles)
        self.delivered.append(now_ns())
        self.deliver(tlp, packet)


def answered_within(write, start, bound=rc.BOUND_CYCLES):
    return write.answered is not None and rc.cycles(write.answered - start) <= bound


@cocotb.test()
async def test_held_for_posted_space(dut):
    """The endpoint behind port 1 returns none of its one to four posted header credits, so writes to port 1
    fill its posted queue until an AW is no longer accepted. A two-beat write to port 0 follows and port 0 is
    contained 300 host cycles later. No W beat of an accepted AW waits on port 1, and every request accepted
    to port 0 is answered within the bound."""
    headers = random.Random(seed_from_env()).randint(1, 4)
    harness = await start(dut, phy_options={"credits": (headers, 1024, 64, 64, 0, 0)})
    rng = harness.rng
    victim, starved = 0, 1
    near, _, _ = await harness.target(victim)
    far, far_size, _ = await harness.target(starved)
    hold = CreditHold(harness, starved, "P")
    writes = OrderedWrites(harness)

    # fill port 1 one write at a time
    stream = []
    stopped = None
    for index in range(STREAM_LIMIT):
        place = far + (index * 0x100) % far_size
        write = writes.issue(f"write {index} to port 1", place, full_beats(place, rng.choice([1, 2, 8]), rng),
                             rng.randrange(8))
        stream.append(write)
        if not await writes.until(lambda: write.accepted is not None, QUIET_NS):
            stopped = f"AW {index} not accepted"
            break
        if not await writes.until(lambda: write.w_done is not None, QUIET_NS):
            stopped = f"AW {index} accepted, {write.taken} of {write.beats} W beats taken"
            break
    assert stopped is not None, f"port 1 took {STREAM_LIMIT} writes with {headers} posted header credits withheld"
    accepted = sum(1 for write in stream if write.accepted is not None)
    harness.log.info("%d posted header credits, %d writes to port 1 accepted, stream stopped: %s", headers,
                     accepted, stopped)

    place = near + 0x800
    late = writes.issue("ID 0x20 write to port 0", place, full_beats(place, 2, rng), 0x20)
    await harness.host_cycles(300)
    trigger = await harness.software_trigger(victim, "write held for posted space")
    origin = trigger.time
    await ClockCycles(dut.aclk_i, WATCH_CYCLES)

    # every request accepted to port 0 is answered within the bound, the ID 0x20 write included
    problems = []
    if late.accepted is not None and not answered_within(late, max(origin, late.accepted)):
        problems.append(f"{writes.describe(late, origin)}, expected a B within {rc.BOUND_CYCLES} host cycles of "
                        f"the later of the trigger and its AW")
    if late.answered is not None and late.resp not in (OKAY, SLVERR):
        problems.append(f"{writes.describe(late, origin)}, expected OKAY or SLVERR")
    problem = writes.w_wait_problem(origin)
    if problem:
        problems.append(problem)
    assert not problems, "\n".join(problems + [f"{headers} posted header credits, {accepted} writes to port 1 "
                                               f"accepted, {stopped}"])
    harness.log.info(writes.describe(late, origin))

    # port 1 gets its credits back and every write ends
    hold.release()
    done = await writes.until(lambda: all(write.answered is not None for write in writes.writes), 50_000)
    assert done, "writes unanswered 50 us after port 1 got its credits back:\n  " + "\n  ".join(
        writes.describe(write, origin) for write in writes.writes if write.answered is None)
    for write in stream:
        assert write.resp == OKAY, f"{writes.describe(write, origin)}, expected OKAY"
    assert late.resp in (OKAY, SLVERR), writes.describe(late, origin)
    problem = writes.w_wait_problem(origin)
    assert problem is None, problem
    harness.record(f"longest W wait, write held for posted space: {writes.longest} cycles",
                   f"{headers} credits, {accepted} writes to port 1")
    harness.check_bounds([trigger])
    writes.stop()

    # with one credit at a time the queued writes take a while to leave
    deadline = now_ns() + 50_000
    while not await harness.apb_read(rm.port_reg(starved, PORT_STATUS)) & OUTBOUND_IDLE:
        assert now_ns() < deadline, "port 1 not idle 50 us after its credits came back"
        await harness.host_cycles(100)
    await recover(harness, victim)
    await harness.finish(allow_strays=True)


@cocotb.test()
async def test_held_for_id(dut):
    """A configuration write with ID 5 to the endpoint behind port 0 is answered 20,000 link cycles late.
    Meanwhile a two-beat write with ID 5, a write with ID 6 and a read with ID 7 go to port 1, which is then
    contained. The ID 6 write and the read are answered within the bound, the ID 5 write within the bound of
    the later of the trigger and the configuration write's B and after that B."""
    harness = await start(dut)
    rng = harness.rng
    near, victim = 0, 1
    far, _, _ = await harness.target(victim)
    config = harness.ecam(harness.model.cfg[near].secondary_bus, 0, 0, COMMAND)
    assert harness.model.decode(config).kind == "ecam_type0"
    delayed = DelayedConfigWrites(harness, near, CONFIG_ANSWER_LINK_CYCLES)
    writes = OrderedWrites(harness)
    start_time = now_ns()

    command = writes.issue("configuration write ID 5 to port 0's endpoint", config,
                           burst_beats(config, (0x0006).to_bytes(4, "little"), 2), 5, size=2)
    assert await writes.until(lambda: command.w_done is not None, QUIET_NS), \
        f"{writes.describe(command, start_time)} {QUIET_NS} ns after its AW was offered"
    await harness.host_cycles(rng.randint(100, 300))
    same = writes.issue("write ID 5 to port 1", far + 0x1000, full_beats(far + 0x1000, 2, rng), 5)
    other = writes.issue("write ID 6 to port 1", far + 0x2000, full_beats(far + 0x2000, rng.randint(1, 4), rng), 6)
    read = cocotb.start_soon(harness.read(far + 0x3000, rng.choice([32, 64, 128]), arid=7))
    await harness.host_cycles(300)
    trigger = await harness.software_trigger(victim, "write held for its ID")
    origin = trigger.time

    # the ID 6 write and the read
    await writes.until(lambda: other.answered is not None, host_ns(WATCH_CYCLES))
    problems = []
    if not answered_within(other, origin):
        problems.append(f"{writes.describe(other, origin)}, expected a B within {rc.BOUND_CYCLES} host cycles of "
                        f"the trigger")
    elif other.resp not in (OKAY, SLVERR):
        problems.append(f"{writes.describe(other, origin)}, expected OKAY or SLVERR")
    problem = writes.w_wait_problem(origin)
    if problem:
        problems.append(problem)
    assert not problems, "\n".join(problems + [writes.describe(same, origin), writes.describe(command, origin)])
    await writes.until(lambda: read.done(), host_ns(WATCH_CYCLES))
    assert read.done(), f"read ID 7 to port 1 unanswered {WATCH_CYCLES} host cycles after the trigger"
    result = await read
    assert result.resp in (OKAY, SLVERR), f"read ID 7 answered {result.resp}"

    # the configuration write's B first, then the ID 5 write within the bound of it
    wait = CONFIG_ANSWER_LINK_CYCLES * LINK_NS + host_ns(4 * WATCH_CYCLES)
    assert await writes.until(lambda: command.answered is not None, wait), writes.describe(command, origin)
    answered = command.answered
    await writes.until(lambda: same.answered is not None, max(origin, answered) + host_ns(WATCH_CYCLES) - now_ns())
    assert delayed.delivered and answered > delayed.delivered[0], \
        f"first B of ID 5 at {answered - origin:+.1f} ns from the trigger, before the endpoint got the " \
        f"configuration write"
    assert command.resp == OKAY, writes.describe(command, origin)
    ident_five = [event.time for event in harness.sb.axi.events if event.channel == "b" and event.ident == 5
                  and event.time >= start_time]
    assert len(ident_five) == 2 and ident_five[0] >= delayed.delivered[0], \
        f"B of ID 5 at {[round(time - origin, 1) for time in ident_five]} ns from the trigger, the endpoint got " \
        f"the configuration write at {delayed.delivered[0] - origin:+.1f} ns"
    assert answered_within(same, max(origin, answered)) and same.answered > answered, \
        f"{writes.describe(same, origin)}, expected after the configuration write's B at " \
        f"{rc.cycles(answered - origin)} host cycles and within {rc.BOUND_CYCLES} of it"
    assert same.resp in (OKAY, SLVERR), writes.describe(same, origin)
    problem = writes.w_wait_problem(origin)
    assert problem is None, problem

    for write in (other, command, same):
        harness.log.info(writes.describe(write, origin))
    harness.record(f"longest W wait, write held for its ID: {writes.longest} cycles",
                   f"ID 6 B {rc.cycles(other.answered - origin)} cycles after the trigger, ID 5 B "
                   f"{rc.cycles(same.answered - max(origin, answered))} cycles after the configuration write's B")
    harness.check_bounds([trigger])
    writes.stop()
    await recover(harness, victim)
    await harness.finish(allow_strays=True)
