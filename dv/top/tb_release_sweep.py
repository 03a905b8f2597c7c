from collections import Counter, defaultdict, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import ref_contain as rc
import ref_model as rm
from tb_contain_common import CONTAIN_CTRL, CONTAIN_STATUS, ERR_STATUS, OKAY, PORT_STATUS, SLVERR, ContainHarness
from tb_contain_release import link_up, wait_data_link

VICTIM = 0
NEIGHBOUR = 1
HOST_NS = 1.876

# an APB write has a setup and an access cycle and the block may add wait states, so offsets below the
# measured distance of two back-to-back writes run at that distance
CLEAR_POINTS = (2, 3, 4, 5, 6, 8, 12, 16, 24, 32)
# link cycles the PHY takes to act on phy_link_disable_o. The block raises it within a few host cycles of the
# trigger, so without a delay every clear lands after the link fall, and the longest delay puts the fall after
# the whole stream.
DISABLE_DELAYS = (0, 16, 48)
# (clear offset in host cycles, PHY delay on the disable in link cycles, ns from the link fall until the PHY
# starts training again)
RETURN_POINTS = ((2, 0, 20), (5, 48, 20), (12, 16, 20), (4, 0, 100), (3, 48, 100), (24, 0, 100),
                 (3, 16, 400), (4, 48, 400), (8, 0, 400), (5, 0, 1000), (4, 48, 1000), (16, 16, 1000),
                 (3, 0, 2000), (5, 16, 2000), (6, 48, 2000), (4, 0, 4000), (3, 48, 4000), (32, 0, 4000))

STREAM_CYCLES = 40
STREAM_IDS = 8
STREAM_KINDS = ("write", "read", "cfg_read", "cfg_write")
STREAM_WEIGHTS = (3, 3, 1, 1)
WRITE_KINDS = ("write", "cfg_write")

# a request taken after the clear is answered as on a port whose data link is not active once the link is
# down, and is given the 2,000 host cycles of a contained port from the later of its offer and the link fall.
# A request to an active link is answered in about 60 host cycles here, and 1,000 leaves room for queueing
# behind the stream while staying well below the time the link is held down.
BOUND_CYCLES = rc.BOUND_CYCLES
NORMAL_BOUND = 1000
NEIGHBOUR_PERIOD = 300
LEAD_CYCLES = 400
DEAD_CYCLES = 3000
SETTLE_CYCLES = 20_000
FALL_NS = 4000
ACTIVE_NS = 20_000

NEVER = 1 << 40
TRAIN_CYCLES = 200
RETURN_TRAIN = 20

# BAR0 of each endpoint: written slots, the follow-up writes and a read area that nothing writes
WRITE_AREA = 0x0000
WRITE_SLOT = 0x100
FOLLOW_AREA = 0x8000
READ_AREA = 0xc000
READ_SLOT = 0x40
READ_SLOTS = 0x4000 // READ_SLOT
NEIGHBOUR_SLOT = 0x80
NEIGHBOUR_SLOTS = 0x8000 // NEIGHBOUR_SLOT

CFG_ID = 0x00
CFG_INTERRUPT_LINE = 0x3c
CONTAIN_CTRL_RESET = 0x80
STATUS_DATA_LINK = 1 << 1
STATUS_CONTAINED = 1 << 2


class SweepHarness(ContainHarness):
    async def _watchdog(self):
        await Timer(2_000_000, "ns")
        raise AssertionError("watchdog: test still running after 2 ms")


@dataclass
class Request:
    port: int
    kind: str
    role: str
    ident: int
    address: int
    length: int
    size: int = 5
    offset: int = None
    payload: bytes = None
    expected: bytes = None
    value: int = None
    offered: int = None
    accepted: int = None
    answered: int = None
    returned: int = None
    resps: list = field(default_factory=list)
    data: bytes = None

    @property
    def channel(self):
        return "aw" if self.kind in WRITE_KINDS else "ar"

    def describe(self):
        where = f"offset {self.offset:#x}" if self.offset is not None else f"{self.address:#x}"
        return f"port {self.port} {self.kind} id {self.ident:#x} at {where} ({self.length} bytes)"


class Traffic:
    """Requests of one point and the s_axi handshakes they were given, matched per ID in order."""

    def __init__(self, harness):
        self.dut = harness.dut
        self.axi = harness.axi
        self.monitor = harness.sb.axi
        self.start = len(self.monitor.events)
        self.requests = []

    def cycle(self):
        return self.monitor.cycle

    def issue(self, request):
        request.offered = self.cycle()
        self.requests.append(request)
        cocotb.start_soon(self._run(request))
        return request

    async def _run(self, request):
        if request.channel == "aw":
            await self.axi.write(request.address, request.payload, awid=request.ident, size=request.size)
        else:
            result = await self.axi.read(request.address, request.length, arid=request.ident, size=request.size)
            request.data = bytes(result.data)
        request.returned = self.cycle()

    def open(self):
        return [request for request in self.requests if request.returned is None]

    async def settle(self, cycles):
        deadline = self.cycle() + cycles
        while self.open() and self.cycle() < deadline:
            await ClockCycles(self.dut.aclk_i, 16)
        return self.open()

    def match(self):
        queued = defaultdict(deque)
        for request in self.requests:
            queued[request.channel, request.ident].append(request)
        owed = defaultdict(deque)
        extra = []
        for event in self.monitor.events[self.start:]:
            if event.channel in ("aw", "ar"):
                waiting = queued[event.channel, event.ident]
                assert waiting, f"{event.channel.upper()} id {event.ident:#x} at {event.address:#x} that no request " \
                    "of the point made"
                request = waiting.popleft()
                assert request.address == event.address, f"{event.channel.upper()} id {event.ident:#x} at " \
                    f"{event.address:#x} taken for {request.describe()}"
                request.accepted = event.cycle
                owed[event.channel, event.ident].append(request)
            elif event.channel == "b":
                line = owed["aw", event.ident]
                if not line:
                    extra.append(f"B id {event.ident:#x} at host cycle {event.cycle} with no write owed")
                    continue
                request = line.popleft()
                request.resps.append(event.resp)
                request.answered = event.cycle
            elif event.channel == "r":
                line = owed["ar", event.ident]
                if not line:
                    extra.append(f"R id {event.ident:#x} at host cycle {event.cycle} with no read owed")
                    continue
                request = line[0]
                request.resps.append(event.resp)
                if event.last:
                    line.popleft()
                    request.answered = event.cycle
        return extra


class LinkWatch:
    """Host cycles at which phy_link_up_i of a port falls."""

    def __init__(self, harness, port):
        self.harness = harness
        self.port = port
        self.falls = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        monitor = self.harness.sb.axi
        last = link_up(self.harness, self.port)
        while True:
            await RisingEdge(self.harness.dut.aclk_i)
            now = link_up(self.harness, self.port)
            if last and not now:
                self.falls.append(monitor.cycle)
            last = now

    def fall_after(self, cycle):
        return next((value for value in self.falls if value > cycle), None)


@dataclass
class Outcome:
    label: str
    offset: int
    delay: int
    down_ns: int = None
    trigger: int = None
    clear: int = None
    fall: int = None
    active: int = None
    counts: Counter = field(default_factory=Counter)
    worst: Counter = field(default_factory=Counter)
    problems: list = field(default_factory=list)


class Sweep:
    def __init__(self, harness):
        self.harness = harness
        self.dut = harness.dut
        self.env = harness.env
        self.rng = harness.rng
        self.link = LinkWatch(harness, VICTIM)
        self.serial = 0
        self.outcomes = []

    async def setup(self):
        harness = self.harness
        self.base = {}
        self.bar_base = {}
        self.region = {}
        for port in (VICTIM, NEIGHBOUR):
            address, _, bar = await harness.target(port)
            self.base[port] = address
            self.bar_base[port] = dict((index, base) for index, base, _, _ in harness.bars(port))[bar]
            self.region[port] = harness.region(port, bar)
        secondary = self.env.secondary_bus[VICTIM]
        self.cfg_id = self.env.ecam_address(secondary, 0, 0, CFG_ID)
        self.cfg_line = self.env.ecam_address(secondary, 0, 0, CFG_INTERRUPT_LINE)
        ep = self.env.ep[VICTIM]
        self.ident = (ep.device_id << 16 | ep.vendor_id).to_bytes(4, "little")

    def reg(self, offset):
        return rm.port_reg(VICTIM, offset)

    async def calibrate(self):
        """Host cycles between the completions of two APB writes queued together."""
        apb = self.env.apb
        monitor = self.harness.sb.axi
        start = len(monitor.events)
        apb.write_nowait(self.reg(CONTAIN_CTRL), CONTAIN_CTRL_RESET)
        apb.write_nowait(self.reg(CONTAIN_STATUS), 0)
        await apb.wait()
        await ClockCycles(self.dut.aclk_i, 2)
        cycles = [event.cycle for event in monitor.events[start:] if event.channel == "apb" and event.last]
        assert len(cycles) == 2, f"{len(cycles)} APB writes seen while calibrating"
        self.apb_cycles = cycles[1] - cycles[0]
        return self.apb_cycles

    # requests

    def read_request(self, port, role, ident):
        length = self.rng.randrange(4, 65, 4)
        offset = READ_AREA + READ_SLOT * self.rng.randrange(READ_SLOTS) + self.rng.randrange(0, 65 - length, 4)
        return Request(port, "read", role, ident, self.base[port] + offset, length, offset=offset,
                       expected=bytes(self.region[port][offset:offset + length]))

    def write_request(self, port, role, ident, offset, largest=128):
        length = self.rng.randrange(4, largest + 1, 4)
        offset += self.rng.randrange(0, largest + 1 - length, 4)
        return Request(port, "write", role, ident, self.base[port] + offset, length, offset=offset,
                       payload=self.rng.randbytes(length))

    def cfg_read_request(self, role, ident):
        return Request(VICTIM, "cfg_read", role, ident, self.cfg_id, 4, size=2, expected=self.ident)

    def cfg_write_request(self, role, ident):
        self.serial += 1
        value = self.serial % 255 + 1
        return Request(VICTIM, "cfg_write", role, ident, self.cfg_line, 1, size=0, payload=bytes([value]), value=value)

    def stream_request(self, step):
        kind = self.rng.choices(STREAM_KINDS, weights=STREAM_WEIGHTS)[0]
        ident = step % STREAM_IDS
        if kind == "write":
            return self.write_request(VICTIM, "stream", ident, WRITE_AREA + WRITE_SLOT * step)
        if kind == "read":
            return self.read_request(VICTIM, "stream", ident)
        if kind == "cfg_read":
            return self.cfg_read_request("stream", ident)
        return self.cfg_write_request("stream", ident)

    def batch(self, traffic, role, first):
        traffic.issue(self.write_request(VICTIM, role, first, FOLLOW_AREA + 0x100 * (self.serial % 32)))
        traffic.issue(self.read_request(VICTIM, role, first + 1))
        traffic.issue(self.cfg_read_request(role, first + 2))
        traffic.issue(self.cfg_write_request(role, first + 3))

    async def neighbour(self, traffic, running):
        slot = 0
        while running[0]:
            traffic.issue(self.write_request(NEIGHBOUR, "neighbour", 0x40, WRITE_AREA + NEIGHBOUR_SLOT * slot, 64))
            traffic.issue(self.read_request(NEIGHBOUR, "neighbour", 0x41))
            slot = (slot + 1) % NEIGHBOUR_SLOTS
            await ClockCycles(self.dut.aclk_i, NEIGHBOUR_PERIOD)

    # trigger, stream and clear

    async def stream(self, traffic):
        for step in range(STREAM_CYCLES):
            traffic.issue(self.stream_request(step))
            await RisingEdge(self.dut.aclk_i)

    async def clear_after(self, offset):
        apb = self.env.apb
        for _ in range(offset - self.apb_cycles):
            await FallingEdge(self.dut.aclk_i)
        apb.write_nowait(self.reg(CONTAIN_STATUS), 0xff)
        await apb.wait()

    def apb_cycle(self, traffic, offset, after=None):
        for event in traffic.monitor.events[traffic.start:]:
            if event.channel == "apb" and event.last and event.address == self.reg(offset) \
                    and (after is None or event.cycle > after):
                return event.cycle
        return None

    async def contain_and_clear(self, traffic, outcome):
        apb = self.env.apb
        apb.write_nowait(self.reg(CONTAIN_CTRL), CONTAIN_CTRL_RESET | 1)
        await apb.wait()
        clear = cocotb.start_soon(self.clear_after(outcome.offset))
        await self.stream(traffic)
        await clear
        outcome.trigger = self.apb_cycle(traffic, CONTAIN_CTRL)
        outcome.clear = self.apb_cycle(traffic, CONTAIN_STATUS, outcome.trigger)
        assert outcome.clear - outcome.trigger == outcome.offset, f"{outcome.label}: the clear completed " \
            f"{outcome.clear - outcome.trigger} host cycles after the trigger, aimed at {outcome.offset}"

        deadline = traffic.cycle() + round(FALL_NS / HOST_NS)
        while self.link.fall_after(outcome.trigger) is None and traffic.cycle() < deadline:
            await RisingEdge(self.dut.aclk_i)
        outcome.fall = self.link.fall_after(outcome.trigger)
        if outcome.fall is None:
            outcome.problems.append(f"phy_link_up_i did not fall within {FALL_NS} ns of the trigger")

    async def until_cycle(self, traffic, cycle):
        while traffic.cycle() < cycle:
            await RisingEdge(self.dut.aclk_i)

    async def status_after_fall(self, outcome):
        status = await self.harness.apb_read(self.reg(CONTAIN_STATUS))
        if status:
            outcome.problems.append(f"CONTAIN_STATUS {status:#04x} after the link fell, the port contained itself "
                                    "again after the clear")
            await self.harness.apb_write(self.reg(CONTAIN_STATUS), 0xff)

    async def wait_active(self, traffic, outcome):
        """Host cycle at which a PORT_STATUS read first shows the data link active."""
        deadline = traffic.cycle() + round(ACTIVE_NS / HOST_NS)
        while traffic.cycle() < deadline:
            status = await self.harness.apb_read(self.reg(PORT_STATUS))
            if status & STATUS_DATA_LINK:
                if status & STATUS_CONTAINED:
                    outcome.problems.append(f"PORT_STATUS {status:#010x} once the data link was active again")
                return traffic.cycle()
            await ClockCycles(self.dut.link_clk_i, 16)
        outcome.problems.append(f"PORT_STATUS never showed the data link active within {ACTIVE_NS} ns of the "
                                "training being allowed again")
        return None

    # one point

    async def point(self, offset, delay, down_ns=None):
        harness = self.harness
        phy = harness.phy(VICTIM)
        label = f"clear at T+{offset}, link down {delay} link cycles after the disable"
        if down_ns is not None:
            label += f", back {down_ns} ns after the fall"
        outcome = Outcome(label, offset, delay, down_ns)
        await harness.idle()
        since = {port: len(harness.phy(port).tx_log) for port in (VICTIM, NEIGHBOUR)}
        snapshot = {port: bytes(self.region[port]) for port in (VICTIM, NEIGHBOUR)}
        traffic = Traffic(harness)
        running = [True]
        neighbour = cocotb.start_soon(self.neighbour(traffic, running))
        await ClockCycles(self.dut.aclk_i, LEAD_CYCLES)

        phy.train_cycles = NEVER
        phy.disable_delay = delay
        await self.contain_and_clear(traffic, outcome)
        phy.disable_delay = 0
        fall = outcome.fall if outcome.fall is not None else traffic.cycle()
        if down_ns is None:
            await self.until_cycle(traffic, fall + DEAD_CYCLES)
            await self.status_after_fall(outcome)
            phy.train_cycles = TRAIN_CYCLES
            await wait_data_link(harness, VICTIM)
            outcome.active = traffic.cycle()
        else:
            await self.until_cycle(traffic, fall + round(down_ns / HOST_NS))
            phy.train_count = 0
            phy.train_cycles = RETURN_TRAIN

            # requests that meet the end of the discard while the data link initialises
            while not phy.link_up:
                await RisingEdge(self.dut.link_clk_i)
            self.batch(traffic, "link up", 0x20)
            outcome.active = await self.wait_active(traffic, outcome)
        self.batch(traffic, "follow", 0x30)
        await self.until_cycle(traffic, fall + DEAD_CYCLES + round((down_ns or 0) / HOST_NS))
        if down_ns is not None:
            await self.status_after_fall(outcome)
            await wait_data_link(harness, VICTIM)
        running[0] = False
        await neighbour
        left = await traffic.settle(SETTLE_CYCLES)

        extra = traffic.match()
        outcome.problems += extra
        self.judge(traffic, outcome, since, snapshot)
        self.outcomes.append(outcome)
        harness.log.info("%s: T at host cycle %d, link fall T+%s, data link active T+%s, %s, worst %s", label,
                         outcome.trigger, None if outcome.fall is None else outcome.fall - outcome.trigger,
                         None if outcome.active is None else outcome.active - outcome.trigger,
                         dict(outcome.counts), dict(outcome.worst))
        for line in outcome.problems:
            harness.log.error("%s: %s", label, line)
        if left:
            raise AssertionError(self.report() + f"\n{label}: {len(left)} requests still unanswered "
                                 f"{SETTLE_CYCLES} host cycles after the link was back, first "
                                 + ", ".join(request.describe() for request in left[:6]))
        await harness.apb_write(self.reg(ERR_STATUS), 0xffffffff)
        await harness.apb_write(rm.port_reg(NEIGHBOUR, ERR_STATUS), 0xffffffff)
        return outcome

    # checks

    def judge(self, traffic, outcome, since, snapshot):
        delivered = {port: self.delivered(port, since[port]) for port in (VICTIM, NEIGHBOUR)}
        configured = Counter(self.cfg_writes(since[VICTIM]))
        problems = outcome.problems
        covered = {VICTIM: set(), NEIGHBOUR: set()}
        for request in traffic.requests:
            if request.kind == "write":
                covered[request.port].update(range(request.offset, request.offset + request.length))
            what = request.describe()
            if request.accepted is None:
                problems.append(f"{what} offered at T{request.offered - outcome.trigger:+d} was never accepted")
                continue
            if request.answered is None:
                problems.append(f"{what} accepted at T{request.accepted - outcome.trigger:+d} was never answered")
                continue
            role = self.role(request, outcome)
            outcome.counts[role] += 1
            error = self.form(request, delivered, configured, snapshot, problems, role)
            if error is not None:
                outcome.counts[f"{role} {'error' if error else 'okay'}"] += 1
            self.timing(request, outcome, role)
        for port in (VICTIM, NEIGHBOUR):
            stray = sorted(set(delivered[port]) - covered[port])
            if stray:
                problems.append(f"port {port}: MWr bytes at BAR offsets {stray[0]:#x} to {stray[-1]:#x} that no "
                                "request of the point wrote")
        if not outcome.counts["after clear"]:
            problems.append("no request was accepted after the clear, so the point shows nothing")
        for role in ("neighbour", "follow") + (() if outcome.down_ns is None else ("link up",)):
            if not outcome.counts[role]:
                problems.append(f"no {role} request was answered")

    def role(self, request, outcome):
        if request.role != "stream":
            return request.role
        return "while contained" if request.accepted < outcome.clear else "after clear"

    def form(self, request, delivered, configured, snapshot, problems, role):
        """True for the error response, False for a normal one, None when the answer has neither form."""
        what = request.describe()
        resps = set(request.resps)
        if resps == {SLVERR}:
            error = True
        elif resps == {OKAY}:
            error = False
        else:
            problems.append(f"{what} answered {sorted(int(resp) for resp in request.resps)}")
            return None
        if error and role not in ("while contained", "after clear", "link up"):
            problems.append(f"{what} ({role}) answered SLVERR, expected to be forwarded")
        if not error and role == "while contained":
            problems.append(f"{what} accepted while the port was contained answered OKAY")
        if request.channel == "ar":
            wanted = b"\xff" * request.length if error else request.expected
            if request.data != wanted:
                problems.append(f"{what} answered {'SLVERR' if error else 'OKAY'} with data {request.data.hex()}, "
                                f"expected {wanted.hex()}")
            return error
        if request.kind == "cfg_write":
            seen = configured[request.value]
            if seen != (0 if error else 1):
                problems.append(f"{what} answered {'SLVERR' if error else 'OKAY'} and reached the endpoint in "
                                f"{seen} CfgWr")
            return error
        port = request.port
        span = range(request.offset, request.offset + request.length)
        counts = Counter(delivered[port].get(offset, 0) for offset in span)
        region = bytes(self.region[port][span.start:span.stop])
        before = snapshot[port][span.start:span.stop]
        wanted = before if error else request.payload
        if counts != Counter({0 if error else 1: request.length}) or region != wanted:
            memory = "as expected" if region == wanted else "unchanged" if region == before else "changed otherwise"
            problems.append(f"{what} answered {'SLVERR' if error else 'OKAY'}: its bytes by times delivered "
                            f"{dict(counts)}, endpoint memory {memory}")
        return error

    def timing(self, request, outcome, role):
        what = request.describe()
        if role == "while contained":
            late = request.answered - outcome.trigger
            bound, start = BOUND_CYCLES, "the trigger"
        elif role in ("after clear", "link up"):
            reference = max(request.offered, outcome.fall if outcome.fall is not None else request.offered)
            late = request.answered - reference
            bound, start = BOUND_CYCLES, "the later of its offer and the link fall"
        else:
            late = request.returned - request.offered
            bound = NORMAL_BOUND
            start = "being offered"
        outcome.worst[role] = max(outcome.worst[role], late)
        if late > bound:
            offered, accepted, answered = (cycle - outcome.trigger for cycle in
                                           (request.offered, request.accepted, request.answered))
            outcome.problems.append(f"{what} ({role}) answered {late} host cycles after {start}, bound {bound} "
                                    f"(offered T{offered:+d}, accepted T{accepted:+d}, answered T{answered:+d})")

    def delivered(self, port, since):
        """Times each BAR0 byte was written by an MWr the port sent since the given record."""
        counts = Counter()
        base = self.bar_base[port]
        for record in self.harness.phy(port).tx_log[since:]:
            tlp = record.tlp
            if tlp.fmt_type not in rm.MEM_WRITE_TYPES:
                continue
            length = tlp.length or 1024
            start = (tlp.address & ~3) - base
            for index in range(length):
                if index == 0:
                    enable = tlp.first_be
                elif index == length - 1:
                    enable = tlp.last_be
                else:
                    enable = 0xf
                for lane in range(4):
                    if enable >> lane & 1:
                        counts[start + 4 * index + lane] += 1
        return counts

    def cfg_writes(self, since):
        values = []
        for record in self.harness.phy(VICTIM).tx_log[since:]:
            tlp = record.tlp
            if tlp.fmt_type in rm.CFG_WRITE_TYPES and tlp.address & 0xffc == CFG_INTERRUPT_LINE:
                values.append(tlp.get_data()[0])
        return values

    # results

    def report(self):
        lines = []
        for outcome in self.outcomes:
            lines += [f"{outcome.label}: {line}" for line in outcome.problems]
        return "\n  ".join(["problems:"] + lines) if lines else ""

    def finish(self, minimum_points):
        assert len(self.outcomes) >= minimum_points, f"only {len(self.outcomes)} points ran"
        totals = sum((outcome.counts for outcome in self.outcomes), Counter())
        self.harness.log.info("requests checked over the sweep: %s", dict(totals))
        for role in ("while contained", "after clear", "neighbour", "follow"):
            assert totals[role], f"no {role} request was checked over the sweep"
        problems = self.report()
        assert not problems, problems


async def begin(dut):
    harness = SweepHarness(dut)
    await harness.start()
    for port in harness.ports:
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    await harness.sync()
    sweep = Sweep(harness)
    await sweep.setup()
    closest = await sweep.calibrate()
    harness.log.info("back-to-back APB writes complete %d host cycles apart", closest)
    return harness, sweep


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_release_offsets_dead_link(dut):
    """Software contains port 0 at T while both ports are idle, a stream of MMIO reads and writes and
    configuration requests to the endpoint below it is offered from T+1 for 40 host cycles and
    CONTAIN_STATUS is cleared at T+c for each c of the sweep. The link goes down when the port disables it
    and does not train again for 3,000 host cycles. Every request gets one answer in time, the writes
    reach the endpoint as their answers say, and port 1 carries its own traffic throughout."""
    harness, sweep = await begin(dut)
    offsets = sorted({max(offset, sweep.apb_cycles) for offset in CLEAR_POINTS})
    for delay in DISABLE_DELAYS:
        for offset in offsets:
            await sweep.point(offset, delay)
    sweep.finish(len(offsets) * len(DISABLE_DELAYS))


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def test_release_link_returns(dut):
    """As the dead link sweep, but the PHY trains port 0 again a delay D after the link fell. Requests
    taken after the clear may be answered as on a port whose data link is not active or forwarded once
    it is active again, and every request made once PORT_STATUS shows the data link active is
    forwarded."""
    harness, sweep = await begin(dut)
    for offset, delay, down_ns in RETURN_POINTS:
        await sweep.point(max(offset, sweep.apb_cycles), delay, down_ns)
    sweep.finish(len(RETURN_POINTS))
