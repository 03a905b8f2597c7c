from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer

import ref_model as rm
from env import PORT_CTRL_ENABLE, PORT_CTRL_PERST_RELEASE
from scoreboard import now_ns
from tb_common import burst_beats, send_beats, start_write
from tb_contain_common import CONTAIN_CTRL, CONTAIN_STATUS, PORT_STATUS, ContainHarness, CreditHold

PORT_CTRL = 0x000
CPL_TIMEOUT = 0x010
PORT_ON = PORT_CTRL_ENABLE | PORT_CTRL_PERST_RELEASE
LINK_DISABLE = 1 << 4
HOST_NS = 1.876
OKAY = rm.OKAY
SLVERR = rm.SLVERR

# eight posted headers at the endpoint, so the port's posted queue fills once the endpoint keeps them
ENDPOINT_CREDITS = (8, 128, 64, 64, 0, 0)
TIMEOUT_US = 10

# the specification's answer bound for a contained port, used for every answer it calls immediate
BOUND = 2000
# a read the port has queued may wait for its completion timeout
LOOSE = round(TIMEOUT_US * 1000 / HOST_NS) + BOUND
# the block learns of a link fall through synchronizers, so a request this close after it may still be queued
SETTLE = 64
DOWN = 20_480
FILL_BEATS = 128
FILL_LIMIT = 256
FILL_QUIET_NS = 800

# byte offsets in the endpoint's BAR
WRITE_AREA = 0x0000
READ_AREA = 0x8000
READ_BYTES = 0x4000
FILL_AREA = 0xc000
SLOTS = 0x8000 // 32

# awid and arid of each kind of request
WRITE_IDS = (0, 1, 2, 3)
READ_IDS = (0, 1, 2, 3)
FILL_IDS = (4, 5)
PORT1_IDS = (8, 9, 10, 11)
CONFIG_ID = 12

# (host cycles from data link active to the software link down, way), None for no link down
SWEEP = [(None, "none"), (0, "enable"), (0, "link disable"), (150, "link disable"), (400, "enable"),
         (400, "link disable"), (800, "enable"), (1100, "enable"), (1500, "enable")]


def cycles(nanoseconds):
    return nanoseconds / HOST_NS


class Harness(ContainHarness):
    async def _watchdog(self):
        await Timer(3_000_000, "ns")
        raise AssertionError("watchdog: test still running after 3 ms")


@dataclass
class Request:
    port: int
    kind: str
    ident: int
    offset: int
    length: int
    point: int
    offered: float
    accepted: float = None
    answered: float = None
    monitored: float = None
    resp: int = None
    data: bytes = None
    expected: bytes = None
    payload: bytes = None

    @property
    def channel(self):
        return "ar" if self.kind == "read" else "aw"

    def describe(self):
        accepted = "never" if self.accepted is None else f"{self.accepted:.1f}"
        answered = "never" if self.answered is None else f"{self.answered:.1f}"
        return (f"port {self.port} {self.kind} id {self.ident} at BAR offset {self.offset:#x} (point {self.point}) "
                f"offered {self.offered:.1f} ns, accepted {accepted} ns, answered {answered} ns with {self.resp}")


@dataclass
class Point:
    index: int
    delay: int
    way: str
    fill_bursts: int = 0
    fill_words: int = 0
    fill_pending: int = 0
    trigger: float = None
    clear: float = None
    up_at_clear: bool = None
    fall: float = None
    active: float = None
    off: float = None
    disable: float = None
    down: float = None
    back: float = None
    notes: list = field(default_factory=list)


class Pins:
    """Edges of one port's phy_link_up_i, sampled every link cycle."""

    def __init__(self, dut, port):
        self.dut = dut
        self.port = port
        self.falls = []
        self.rises = []
        self.task = cocotb.start_soon(self._run())

    def up(self):
        try:
            return bool(int(self.dut.phy_link_up_i.value) >> self.port & 1)
        except ValueError:
            return False

    async def _run(self):
        last = self.up()
        while True:
            await RisingEdge(self.dut.link_clk_i)
            up = self.up()
            if up != last:
                (self.rises if up else self.falls).append(now_ns())
            last = up

    def spans(self):
        """(fall, rise) of every time the link was down, rise None while it still is."""
        result = []
        for fall in self.falls:
            rise = next((time for time in self.rises if time > fall), None)
            result.append((fall, rise))
        return result


class Writer:
    """In-order write manager on the AXI master's channels, one burst at a time as the master itself
    does, with strobes of its own. Responses go through the master's response tracking."""

    def __init__(self, harness):
        self.master = harness.axi.write_if
        self.commands = deque()
        self.wake = Event()
        self.task = cocotb.start_soon(self._run())

    def write(self, address, beats, awid, size=5, first=False):
        master = self.master
        event = Event()
        master.in_flight_operations += 1
        master._idle.clear()
        command = (address, beats, awid, size, event)
        if first:
            self.commands.appendleft(command)
        else:
            self.commands.append(command)
        self.wake.set()
        return event

    async def _run(self):
        master = self.master
        while True:
            while not self.commands:
                self.wake.clear()
                await self.wake.wait()
            address, beats, awid, size, event = self.commands.popleft()
            aw = start_write(master, address, beats, awid, size, event)
            await master.aw_channel.send(aw)
            await send_beats(master, beats)


def sparse_beats(rng, count):
    # byte 0 of every other dword, so each 32-byte word becomes four one-dword MWr
    strobe = sum(1 << lane for lane in range(0, 32, 8))
    return [(int.from_bytes(rng.randbytes(32), "little"), strobe) for _ in range(count)]


class LinkDisableCase:
    def __init__(self, harness):
        self.harness = harness
        self.dut = harness.dut
        self.rng = harness.rng
        self.port = 0
        self.phy = harness.phy(0)
        self.pins = Pins(harness.dut, 0)
        self.writer = Writer(harness)
        self.requests = []
        self.points = []
        self.point = None
        self.slot = 0
        self.capacity = None
        self.port0_on = False
        self.port0_writes = True
        self.port1_on = False
        self.begin = None

    async def setup(self):
        harness = self.harness
        self.base = {}
        self.region = {}
        self.pcie = {}
        for port in (0, 1):
            address, _, bar = await harness.target(port)
            self.base[port] = address
            self.region[port] = harness.region(port, bar)
            self.pcie[port] = next(base for index, base, _, _ in harness.bars(port) if index == bar)
        await harness.set_port_reg(self.port, CPL_TIMEOUT, TIMEOUT_US)
        await harness.idle()
        self.phy.train_cycles = 1
        self.begin = now_ns()

    # requests

    def _record(self, port, kind, ident, offset, length, payload=None):
        request = Request(port, kind, ident, offset, length, self.point.index, now_ns(), payload=payload)
        self.requests.append(request)
        return request

    def fill(self, beats):
        offset = FILL_AREA + (0x1000 * self.point.fill_bursts) % 0x4000
        ident = FILL_IDS[self.point.fill_bursts % len(FILL_IDS)]
        request = self._record(self.port, "fill", ident, offset, 32 * beats)
        event = self.writer.write(self.base[self.port] + offset, sparse_beats(self.rng, beats), ident)
        cocotb.start_soon(self._wait_event(request, event))
        return request

    def config_write(self, value):
        register = rm.CFG_LINK_CONTROL
        address = self.harness.root_cfg(self.port, register)
        request = self._record(self.port, "config", CONFIG_ID, register, 4)
        lane = address % 32
        event = self.writer.write(address, [(value << (8 * lane), 0x3 << lane)], CONFIG_ID, size=2, first=True)
        return request, event

    async def _wait_event(self, request, event):
        await event.wait()
        request.answered = now_ns()
        request.resp = int(event.data.resp)

    def write(self, port, ident):
        offset = WRITE_AREA + 32 * (self.slot % SLOTS)
        self.slot += 1
        payload = self.rng.randbytes(32)
        request = self._record(port, "write", ident, offset, 32, payload)
        address = self.base[port] + offset
        event = self.writer.write(address, burst_beats(address, payload), ident)
        return request, cocotb.start_soon(self._wait_event(request, event))

    def read(self, ident):
        offset = READ_AREA + 32 * self.rng.randrange(READ_BYTES // 32)
        request = self._record(self.port, "read", ident, offset, 32)
        request.expected = bytes(self.region[self.port][offset:offset + 32])
        return request, cocotb.start_soon(self._read(request))

    async def _read(self, request):
        result = await self.harness.axi.read(self.base[self.port] + request.offset, 32, arid=request.ident)
        request.answered = now_ns()
        request.resp = int(result.resp)
        request.data = bytes(result.data)

    async def port0_load(self):
        live = {}
        while self.port0_on:
            for kind, idents in (("write", WRITE_IDS), ("read", READ_IDS)):
                for ident in idents:
                    task = live.get((kind, ident))
                    if task is not None and not task.done():
                        continue
                    if self.rng.random() < 0.5 or (kind == "write" and not self.port0_writes):
                        continue
                    _, live[kind, ident] = self.write(self.port, ident) if kind == "write" else self.read(ident)
            await Timer(self.rng.randint(40, 200), "ns")

    async def port1_load(self):
        live = {}
        while self.port1_on:
            for ident in PORT1_IDS:
                task = live.get(ident)
                if (task is None or task.done()) and self.rng.random() < 0.5:
                    _, live[ident] = self.write(1, ident)
            await Timer(self.rng.randint(40, 200), "ns")

    # stimulus

    async def until(self, predicate, timeout_ns, what):
        deadline = now_ns() + timeout_ns
        while not predicate():
            if now_ns() > deadline:
                raise AssertionError(f"point {self.point.index}: {what} not seen within {timeout_ns} ns")
            await RisingEdge(self.dut.aclk_i)
        return now_ns()

    def handshakes(self, channel, after, address=None):
        return [event for event in self.harness.sb.axi.events if event.channel == channel and event.time >= after
                and (address is None or event.address == address)]

    async def data_link(self, active, timeout_ns):
        deadline = now_ns() + timeout_ns
        while True:
            status = await self.harness.apb_read(rm.port_reg(self.port, PORT_STATUS))
            if bool(status & 2) == active:
                return now_ns()
            if now_ns() > deadline:
                raise AssertionError(f"point {self.point.index}: PORT_STATUS {status:#010x}, data link active not "
                                     f"{int(active)} within {timeout_ns} ns")

    async def switch(self, on):
        way = self.point.way
        if way == "enable":
            await self.harness.apb_write(rm.port_reg(self.port, PORT_CTRL), PORT_ON if on else PORT_CTRL_PERST_RELEASE)
            return
        request, event = self.config_write(0 if on else LINK_DISABLE)
        cocotb.start_soon(self._wait_event(request, event))
        if on:
            await event.wait()

    async def run_point(self, index, delay, way):
        harness = self.harness
        port = self.port
        point = Point(index, delay, way)
        self.point = point
        self.points.append(point)
        hold = CreditHold(harness, port, "P")

        # fill the posted queue, with whole bursts as far as the first point found room and single words after
        while point.fill_bursts < FILL_LIMIT:
            whole = self.capacity is None or point.fill_bursts < self.capacity
            request = self.fill(FILL_BEATS if whole else 1)
            words = request.length // 32
            address = self.base[port] + request.offset
            since = request.offered
            taken = len(self.handshakes("w", since))

            def stored():
                handshake = self.handshakes("aw", since, address)
                return handshake and len(self.handshakes("w", since)) - taken >= words

            try:
                await self.until(stored, FILL_QUIET_NS, "fill write taken whole")
            except AssertionError:
                point.fill_pending = words
                break
            point.fill_bursts += 1
            point.fill_words += words
        if self.capacity is None:
            self.capacity = point.fill_bursts

        # trigger and release at once
        control = rm.port_reg(port, CONTAIN_CTRL)
        status = rm.port_reg(port, CONTAIN_STATUS)
        started = now_ns()
        harness.env.apb.write_nowait(control, harness.model.apb.value(control) | 1)
        harness.env.apb.write_nowait(status, 0xff)
        await harness.env.apb._idle.wait()
        await RisingEdge(self.dut.aclk_i)
        writes = [event for event in self.handshakes("apb", started) if event.last]
        point.trigger = next(event.time for event in writes if event.address == control)
        point.clear = next(event.time for event in writes if event.address == status)
        point.up_at_clear = not [fall for fall in self.pins.falls if started <= fall <= point.clear]
        self.port0_on = True
        load = cocotb.start_soon(self.port0_load())

        point.fall = await self.until(lambda: [fall for fall in self.pins.falls if fall >= started], 4000,
                                      "link fall after the trigger")
        hold.drop()
        await self.data_link(False, 4000)

        # a Link Disable write waits in W order behind any port 0 write the hold keeps, so none goes first
        self.port0_writes = way != "link disable"
        point.active = await self.data_link(True, 20_000)

        # software link down while the release hold may still last
        if delay is None:
            await Timer(8000, "ns")
        else:
            await RisingEdge(self.dut.aclk_i)
            for _ in range(delay):
                await RisingEdge(self.dut.aclk_i)
            point.off = now_ns()
            await self.switch(False)
            point.disable = await self.until(lambda: [rise for rise in harness.disable_rise[port]
                                                      if rise >= point.off], 20_000, "phy_link_disable_o rising")
            self.port0_writes = True
            point.down = await self.until(lambda: [fall for fall in self.pins.falls if fall >= point.off], 20_000,
                                          f"link fall after {way}")
            while now_ns() < point.down + DOWN * HOST_NS:
                await Timer(500, "ns")
            await self.switch(True)
            point.back = await self.data_link(True, 20_000)
            contained = await harness.apb_read(status)
            if contained:
                point.notes.append(f"CONTAIN_STATUS {contained:#x} after {way}")
            await Timer(4000, "ns")

        self.port0_on = False
        await load
        owed = [r for r in self.requests if r.port == port and r.point == index and r.answered is None]
        deadline = now_ns() + 40_000
        while owed and now_ns() < deadline:
            await Timer(500, "ns")
            owed = [r for r in owed if r.answered is None]
        if owed:
            point.notes.append(f"{len(owed)} port 0 requests still unanswered 40 us after the point ended")
        await Timer(1000, "ns")
        harness.log.info("point %d: %s", index, self.summary(point))

    def summary(self, point):
        parts = [f"{point.way}, delay {point.delay}", f"{point.fill_bursts} fill writes of {point.fill_words} words "
                 f"taken whole, one of {point.fill_pending} words waiting", f"trigger at {point.trigger:.1f} ns",
                 f"clear {cycles(point.clear - point.trigger):.0f} cycles after the trigger, link "
                 f"{'up' if point.up_at_clear else 'down'} at the clear",
                 f"link fall {cycles(point.fall - point.trigger):.0f}, data link active seen "
                 f"{cycles(point.active - point.clear):.0f} cycles after the clear"]
        if point.off is not None:
            parts.append(f"link down asked {cycles(point.off - point.active):.0f}, disable rose "
                         f"{cycles(point.disable - point.active):.0f}, link fell "
                         f"{cycles(point.down - point.active):.0f} cycles after data link active")
        return "; ".join(parts + point.notes)

    # checks

    def match(self):
        """Handshake and response times of every request from the s_axi monitor, pairing each ID's
        requests, address handshakes and responses in order."""
        problems = []
        events = [event for event in self.harness.sb.axi.events if event.time >= self.begin]
        for channel, answer in (("aw", "b"), ("ar", "r")):
            mine = {}
            for request in self.requests:
                if request.channel == channel:
                    mine.setdefault(request.ident, []).append(request)
            for ident, requests in mine.items():
                handshakes = [event for event in events if event.channel == channel and event.ident == ident]
                answers = [event for event in events if event.channel == answer and event.ident == ident
                           and (answer == "b" or event.last)]
                if len(handshakes) != len(requests) or len(answers) != len(requests):
                    problems.append(f"{channel.upper()} id {ident}: {len(requests)} requests, {len(handshakes)} "
                                    f"{channel.upper()} handshakes and {len(answers)} {answer.upper()} responses")
                for request, handshake in zip(requests, handshakes):
                    request.accepted = handshake.time
                for request, response in zip(requests, answers):
                    if response.time < request.accepted:
                        problems.append(f"{request.describe()}: a response at {response.time:.1f} ns before it")
                    if request.resp is not None and response.resp != request.resp:
                        problems.append(f"{request.describe()}: the manager saw {request.resp}, the monitor "
                                        f"{response.resp}")
                    request.monitored = response.time
                    request.resp = response.resp
        return problems

    def limit(self, request, previous):
        """(latest answer time, start of that bound, rule) the specification allows for the request."""
        start = request.accepted if request.port == self.port and request.kind != "config" else request.offered
        start = max(start, previous)
        rules = [(start + LOOSE * HOST_NS, start, f"port {request.port} {request.kind}, no other rule")]

        def at_once(begin, rule):
            rules.append((begin + BOUND * HOST_NS, begin, rule))

        for fall, rise in self.pins.spans():
            settle = fall + (SETTLE * HOST_NS if request.port == self.port else 0)
            if settle <= start and (rise is None or start < rise):
                at_once(start, f"port {request.port} request taken while port 0's link was down")
            # a read the port has queued ends by completion timeout, and a write without B was never queued
            if start < fall < request.monitored and request.kind != "read":
                at_once(max(fall, previous), f"port {request.port} write owed when port 0's link fell")
        for point in self.points:
            if start < point.trigger < request.monitored:
                at_once(max(point.trigger, previous), f"port {request.port} request owed at the trigger")
        return min(rules)

    def response_rule(self, request):
        """Responses the response table allows for the request."""
        if request.port != self.port or request.kind == "config":
            return {OKAY}, "port 1 or root port"
        if request.kind != "fill":
            for fall, rise in self.pins.spans():
                if fall + SETTLE * HOST_NS <= request.accepted and (rise is None or request.accepted < rise):
                    return {SLVERR}, "taken while the link was down"
        return {OKAY, SLVERR}, "either"

    def check(self):
        problems = self.match()
        counts = {}
        worst = {}
        previous = {}
        for request in sorted(self.requests, key=lambda item: item.accepted if item.accepted is not None else 1e30):
            key = (request.channel, request.ident)
            if request.accepted is None or request.answered is None:
                problems.append(f"{request.describe()}: not answered")
                continue
            allowed, rule = self.response_rule(request)
            counts[rule] = counts.get(rule, 0) + 1
            if request.resp not in allowed:
                problems.append(f"{request.describe()}: {rule}, expected {sorted(allowed)}")
            if request.kind == "read":
                want = request.expected if request.resp == OKAY else b"\xff" * request.length
                if request.data != want:
                    problems.append(f"{request.describe()}: read data {request.data.hex()}, expected {want.hex()}")
            limit, begin, reason = self.limit(request, previous.get(key, 0.0))
            taken = cycles(request.monitored - begin)
            if taken > worst.get(reason, (0, None))[0]:
                worst[reason] = (taken, request)
            counts[reason] = counts.get(reason, 0) + 1
            if request.monitored > limit:
                problems.append(f"{request.describe()}: {reason}, answered {taken:.0f} host cycles after "
                                f"{begin:.1f} ns, {cycles(request.monitored - limit):.0f} cycles late")
            previous[key] = request.monitored
        return problems, counts, worst

    def delivered(self):
        """Writes whose data must be in the endpoint's memory: every port 1 write and the port 0 writes
        taken after the last return of its link, each the last taken to its place."""
        problems = []
        last = {}
        back = max(point.back or point.active for point in self.points)
        for request in sorted(self.requests, key=lambda item: item.accepted or 0.0):
            if request.kind == "write":
                last[request.port, request.offset] = request
        checked = 0
        for (port, offset), request in last.items():
            if port == self.port and (request.accepted < back + SETTLE * HOST_NS or request.resp != OKAY):
                continue
            checked += 1
            seen = bytes(self.region[port][offset:offset + request.length])
            if seen != request.payload:
                problems.append(f"{request.describe()}: the endpoint holds {seen.hex()}, written "
                                f"{request.payload.hex()}")
        return problems, checked

    def window(self, point):
        """Port 0 requests taken at least 64 host cycles after the data link was seen active and still owed
        when phy_link_disable_o rose, and the TLPs port 0 sent in between."""
        if point.disable is None:
            return [], []
        owed = [r for r in self.requests if r.port == self.port and r.kind in ("write", "read")
                and r.accepted is not None and point.active <= r.accepted <= point.disable - SETTLE * HOST_NS
                and r.monitored > point.disable]
        sent = [entry for entry in self.harness.sb.link.tx if entry.port == self.port
                and point.active <= entry.t_first <= point.down and entry.tlp.fmt_type in
                rm.MEM_WRITE_TYPES + rm.MEM_READ_TYPES]
        return owed, sent

    def evidence(self, point):
        """Logs how long the hold lasted after the data link was seen active, and whether the link went
        down while it lasted."""
        log = self.harness.log
        if point.delay is None:
            forwarded = [r.monitored for r in self.requests if r.point == point.index and r.port == self.port
                         and r.kind == "write" and r.accepted is not None and r.accepted >= point.active
                         and r.resp == OKAY]
            sent = [entry.t_first for entry in self.harness.sb.link.tx if entry.port == self.port
                    and entry.t_first >= point.active and entry.tlp.fmt_type in rm.MEM_WRITE_TYPES]
            log.info("point %d: first OKAY B of a port 0 write taken after the data link was seen active %.0f host "
                     "cycles after it, first MWr %.0f cycles after it", point.index,
                     cycles(min(forwarded) - point.active) if forwarded else -1,
                     cycles(sent[0] - point.active) if sent else -1)
            return False
        owed, sent = self.window(point)
        log.info("point %d: %d port 0 requests taken while the data link was active were still owed when "
                 "phy_link_disable_o rose, %d MWr or MRd sent in between, answers %s", point.index, len(owed),
                 len(sent), sorted({r.resp for r in owed}))
        return bool(owed) and not sent


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_link_disable_during_release_hold(dut):
    """Port 0's posted queue is full of sparse MMIO writes when software contains the port and releases it
    before the link falls. The link trains again at once, and at points from 0 to 1,500 host cycles after
    PORT_STATUS shows the data link active again, software takes the link down without a containment, by
    Link Disable or by clearing PORT_CTRL.ENABLE, for 20,480 host cycles. MMIO reads go to port 0 from the
    release on, and MMIO writes too except between the data link going down and the Link Disable write,
    which would wait behind them. Writes go to port 1 throughout. Every request must be answered exactly
    once, as the response table says and within its bound, and the window must be seen: requests taken
    with the data link active still held when phy_link_disable_o rises."""
    harness = Harness(dut, phy_options={"credits": ENDPOINT_CREDITS})
    await harness.start()
    case = LinkDisableCase(harness)
    await case.setup()
    case.point = Point(-1, None, "")
    case.port1_on = True
    port1 = cocotb.start_soon(case.port1_load())
    for index, (delay, way) in enumerate(SWEEP):
        await case.run_point(index, delay, way)
    case.port1_on = False
    await port1
    deadline = now_ns() + 40_000
    while [r for r in case.requests if r.answered is None] and now_ns() < deadline:
        await Timer(500, "ns")
    await Timer(5000, "ns")

    problems, counts, worst = case.check()
    stored, checked = case.delivered()
    problems += stored
    reached = []
    for point in case.points:
        problems += [f"point {point.index}: {note}" for note in point.notes]
        if not point.up_at_clear:
            problems.append(f"point {point.index}: the link fell before CONTAIN_STATUS was cleared")
        if case.evidence(point):
            reached.append(point.index)
    for rule in sorted(counts):
        harness.log.info("%d requests: %s%s", counts[rule], rule,
                         f", worst {worst[rule][0]:.0f} host cycles ({worst[rule][1].describe()})" if rule in worst
                         else "")
    harness.log.info("%d writes checked in the endpoints' memory, window reached at points %s", checked, reached)
    assert not problems, f"{len(problems)} problems:\n  " + "\n  ".join(problems[:40])
    for rule in ("taken while the link was down", "port 0 request taken while port 0's link was down",
                 "port 0 write owed when port 0's link fell", "port 1 write owed when port 0's link fell",
                 "port 1 request taken while port 0's link was down"):
        assert counts.get(rule), f"no request checked as {rule}"
    assert checked, "no write checked in the endpoints' memory"
    assert reached, "no point took the link down while port 0 still held requests taken with its data link active"

