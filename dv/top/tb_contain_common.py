import os
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer, with_timeout
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.axi import AxiResp

import ref_contain as rc
import ref_model as rm
from phy import tlp_class
from ref_contain import ContainScoreboard
from scoreboard import now_ns
from tb_common import Harness, burst_beats, start_write

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
DECERR = AxiResp.DECERR

CONTAIN_STATUS = 0x008
CONTAIN_CTRL = 0x00C
PORT_STATUS = 0x004
STALL_LIMIT = 0x028
ERR_STATUS = 0x030
ROOT_ERR_STATUS = 0x050
ROOT_ERR_SOURCE = 0x054

UNMAPPED = 0x7ff0_0000_0000
BEAT = rm.HOST_BYTES
WATCHDOG_NS = 200_000
ANSWER_NS = 20_000

# the block refuses the part of a load past its owed limits until a trigger, and nothing it holds is
# answered before then, so a pause this long in the handshakes means the load has gone as far as it can
LOAD_QUIET_NS = 500


class ContainHarness(Harness):
    """Harness whose scoreboard also knows the containment rules, with watches on the link disable
    outputs and a list of the bounds measured."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.sb.stop()
        self.sb = ContainScoreboard.attach(dut, self.model, self.env)
        self.disable_rise = {port: [] for port in range(self.params.num_ports)}
        self.measured = []
        self._watch = cocotb.start_soon(self._watch_disable())
        self._dog = cocotb.start_soon(self._watchdog())

    async def _watchdog(self):
        await Timer(WATCHDOG_NS, "ns")
        raise AssertionError(f"watchdog: test still running after {WATCHDOG_NS} ns")

    async def _watch_disable(self):
        last = 0
        edge = RisingEdge(self.dut.link_clk_i)
        while True:
            await edge
            try:
                value = int(self.dut.phy_link_disable_o.value)
            except ValueError:
                continue
            for port in range(self.params.num_ports):
                if value >> port & 1 and not last >> port & 1:
                    self.disable_rise[port].append(now_ns())
            last = value

    def disabled(self, port):
        try:
            return bool(int(self.dut.phy_link_disable_o.value) >> port & 1)
        except ValueError:
            return False

    async def wait_disabled(self, port, after, timeout_ns=20_000):
        """Time the port raised its link disable at or after the given time."""
        deadline = now_ns() + timeout_ns
        while now_ns() < deadline:
            rises = [time for time in self.disable_rise[port] if time >= after]
            if rises:
                return rises[0]
            await RisingEdge(self.dut.link_clk_i)
        raise AssertionError(f"port {port} did not disable its link within {timeout_ns} ns of {after:.1f} ns")

    # triggers

    async def software_trigger(self, port, label="software"):
        await self.apb_write(rm.port_reg(port, CONTAIN_CTRL), self.model.apb.value(rm.port_reg(port, CONTAIN_CTRL))
                             | 1)
        return self.sb.software_trigger(port, label, now_ns())

    def trigger(self, port, reason, label, time=None, **options):
        return self.sb.trigger(port, reason, label, now_ns() if time is None else time, **options)

    # release and recovery

    async def release(self, port, enumerate_endpoint=False):
        await self.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        await self.env.wait_link(port)
        if enumerate_endpoint:
            await self.env.enumerate(port)
        await self.sync()

    async def mmio_check(self, port, offset=0x800, length=256):
        address, size, bar = await self.target(port)
        payload = self.rng.randbytes(length)
        written = await self.write(address + offset, payload)
        result = await self.read(address + offset, length)
        await self.sync()
        assert written.resp == OKAY, f"port {port} write after recovery: {written.resp}"
        assert result.resp == OKAY and result.data == payload, f"port {port} read after recovery differs"
        assert bytes(self.region(port, bar)[offset:offset + length]) == payload
        await self.sync()

    async def expect_status(self, port, contain_bits):
        """CONTAIN_STATUS must hold the bits, and the replay checks every bit against the model."""
        status = await self.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        assert status & contain_bits == contain_bits, \
            f"port {port} CONTAIN_STATUS {status:#04x} lacks {contain_bits:#04x}"
        await self.sync()
        return status

    # bounds

    def record(self, line, detail=""):
        """Logs a measured figure and appends it to bounds.txt in the run folder."""
        self.log.info("%s (%s)", line, detail)
        self.measured.append(line)
        with open(Path(os.getcwd()) / "bounds.txt", "a") as handle:
            handle.write(f"{line}  [{self.params.num_ports} ports, seed {self.seed}, {detail}]\n")

    def check_bounds(self, triggers):
        errors = self.sb.check(allow_pending=True, allow_strays=True)
        assert not errors, "scoreboard errors:\n  " + "\n  ".join(errors[:40])
        late = []
        for trigger in triggers:
            bound = self.sb.bound(trigger)
            self.record(rc.bound_line(trigger.label, bound.cycles),
                        f"port {trigger.port}, {bound.requests} requests, worst single {bound.worst_request}")
            late += bound.late
        assert not late, "responses later than the bound:\n  " + "\n  ".join(late[:20])


async def start(dut, **options):
    harness = ContainHarness(dut, **options)
    await harness.start()
    for port in harness.ports:
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    await harness.sync()
    return harness


async def recover(harness, port):
    await harness.release(port)
    await harness.mmio_check(port)
    status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
    assert not status & 0x4, f"port {port} PORT_STATUS {status:#x} still reports containment after release"


class Traffic:
    """Reads and writes of random size to the given places until stopped. The scoreboard checks every
    answer, so the caller only waits for them."""

    def __init__(self, harness, places):
        self.harness = harness
        self.places = places
        self.running = True
        self.writes = True
        self.tasks = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        rng = self.harness.rng
        while self.running:
            live = [task for task in self.tasks if not task.done()]
            if len(live) < 12:
                port, address = rng.choice(self.places)
                place = address + rng.randrange(0, 0x3000, 4)
                length = rng.choice([4, 32, 64, 200, 256, 512])
                if self.writes and rng.random() < 0.5:
                    job = self.harness.write(place, rng.randbytes(length), awid=rng.randrange(16))
                else:
                    job = self.harness.read(place, length, arid=rng.randrange(16))
                self.tasks.append(cocotb.start_soon(job))
            await Timer(rng.randrange(4, 40), "ns")

    async def stop(self):
        self.running = False
        await self.task
        return [await task for task in self.tasks]


async def places(harness):
    result = []
    for port in harness.ports:
        address, size, bar = await harness.target(port)
        result.append((port, address))
    return result


class WriteStream:
    """Write bursts whose AWs go out at once while their W beats follow in AW order through a gate,
    so W beats can be owed or half accepted. Responses arrive through the AXI master as usual."""

    def __init__(self, harness, closed=True):
        self.master = harness.axi.write_if
        self.bursts = deque()
        self.allowed = 0 if closed else None
        self.sent = 0
        self.change = Event()
        self.task = cocotb.start_soon(self._feed())

    def stop(self):
        self.task.cancel()

    def hold_after(self, beats):
        self.allowed = self.sent + beats
        self.change.set()

    def open(self):
        self.allowed = None
        self.change.set()

    async def issue(self, address, beats, awid=0, size=5):
        master = self.master
        event = Event()
        master.in_flight_operations += 1
        master._idle.clear()
        aw = start_write(master, address, beats, awid, size, event)
        self.bursts.append(list(beats))
        self.change.set()
        await master.aw_channel.send(aw)
        return event

    async def drained(self):
        while self.bursts or not self.master.w_channel.idle():
            await RisingEdge(self.master.clock)

    async def _feed(self):
        while True:
            while not self.bursts:
                self.change.clear()
                await self.change.wait()
            beats = self.bursts[0]
            for index, (data, strobe) in enumerate(beats):
                while self.allowed is not None and self.sent >= self.allowed:
                    self.change.clear()
                    await self.change.wait()
                w = self.master.w_channel._transaction_obj()
                w.wdata = data
                w.wstrb = strobe
                w.wlast = index == len(beats) - 1
                w.wuser = 0
                await self.master.w_channel.send(w)
                self.sent += 1
            self.bursts.popleft()


def full_beats(address, count, rng):
    return burst_beats(address, rng.randbytes(count * BEAT))


class CreditHold:
    """Keeps TLPs of one flow control class ('P' or 'NP') from the endpoint, so their credits are
    not returned while the link stays up and keeps acknowledging. respond(tlp) may answer one at
    once, still without returning its credits."""

    def __init__(self, harness, port, klass="P", respond=None):
        self.phy = harness.phy(port)
        self.dll = self.phy.dll
        self.deliver = self.dll.on_tlp
        self.klass = klass
        self.respond = respond
        self.held = []
        self.answered = 0
        self.active = True
        self.withhold = True
        self.dll.on_tlp = self._receive

    def _receive(self, tlp, packet):
        if not self.active or tlp_class(tlp) != self.klass:
            self.deliver(tlp, packet)
            return
        answer = self.respond(tlp) if self.respond else None
        if answer is None and not self.withhold:
            self.deliver(tlp, packet)
            return
        if answer is not None:
            self.answered += 1
            self.phy.send_tlp(answer)
        if self.withhold:
            self.held.append((tlp, packet, answer is not None))
        else:
            self.dll.release(tlp)

    def pending(self):
        return [tlp for tlp, _, answered in self.held if not answered]

    def release(self):
        """Returns every credit and hands the unanswered TLPs to the endpoint."""
        self.active = False
        held, self.held = self.held, []
        for tlp, packet, answered in held:
            if answered:
                self.dll.release(tlp)
            else:
                self.deliver(tlp, packet)

    def return_credits(self):
        """Returns every credit held so far and stops holding. Unanswered TLPs are forgotten, so the
        test must have answered them."""
        self.withhold = False
        held, self.held = self.held, []
        for tlp, _, _ in held:
            self.dll.release(tlp)

    def drop(self):
        # after a link down these credits belong to a link that no longer exists
        self.active = False
        self.held = []


def hold_reads(harness, port, count=None):
    """Takes memory reads away from the endpoint, so their completions are owed."""
    return harness.intercept(port, lambda tlp: tlp.fmt_type in rm.MEM_READ_TYPES, count=count)


async def fill_reads(harness, address, beats_each, count, first_id=0x40, same_id=None):
    """Starts count reads of beats_each beats and waits until all are accepted."""
    tasks = []
    for index in range(count):
        ident = same_id if same_id is not None else first_id + index
        place = address + index * beats_each * BEAT
        tasks.append(cocotb.start_soon(harness.read(place, beats_each * BEAT, arid=ident)))
    await accepted(harness, "ar", count)
    return tasks


async def accepted(harness, channel, count, after=None, timeout_ns=50_000, quiet_ns=None):
    """Waits for count handshakes on the channel. With quiet_ns it gives up as soon as no handshake has
    come for that long, for a load the block may refuse in part."""
    start = now_ns() if after is None else after
    deadline = now_ns() + timeout_ns
    last_seen = None
    last_change = now_ns()
    while now_ns() < deadline:
        seen = sum(1 for event in harness.sb.axi.events if event.channel == channel and event.time >= start)
        if seen >= count:
            return
        if seen != last_seen:
            last_seen = seen
            last_change = now_ns()
        elif quiet_ns is not None and now_ns() - last_change >= quiet_ns:
            raise AssertionError(f"only {seen} of {count} {channel.upper()} handshakes, none for {quiet_ns} ns")
        await RisingEdge(harness.dut.aclk_i)
    raise AssertionError(f"only {seen} of {count} {channel.upper()} handshakes within {timeout_ns} ns")


async def results(tasks):
    return [await task for task in tasks]


def split_completions(request, completer_id, memory, bar_base, chunk=64):
    """Successful completions of a memory read, each but the last ending on a chunk boundary."""
    first = request.address + request.get_first_be_offset()
    total = request.get_be_byte_count()
    cpls = []
    address = first
    while address < first + total:
        end = min(first + total, (address // chunk + 1) * chunk)
        cpl = Tlp.create_completion_data_for_tlp(request, completer_id)
        low = (address & ~3) - bar_base
        high = ((end + 3) & ~3) - bar_base
        cpl.set_data(bytes(memory[low:high]))
        cpl.byte_count = first + total - address
        cpl.lower_address = address & 0x7f
        cpls.append(cpl)
        address = end
    return cpls


def owed_beats(harness):
    """(R beats, W beats) owed on s_axi now, from the monitor."""
    events = harness.sb.axi.events
    r_owed = sum(e.length + 1 for e in events if e.channel == "ar") - sum(1 for e in events if e.channel == "r")
    w_owed = sum(e.length + 1 for e in events if e.channel == "aw") - sum(1 for e in events if e.channel == "w")
    return r_owed, w_owed


class Load:
    """Requests owed at a trigger: reads of the victim port whose completions are held and writes
    whose W beats are owed, the first of them half accepted and the last after writes to other
    targets. Beats the victim does not take are owed by a spare port, whose completions are held
    until the victim has answered."""

    def __init__(self, harness, victim, read_beats=1024, write_beats=1024, burst=128, spare=None):
        self.harness = harness
        self.victim = victim
        self.read_beats = read_beats
        self.write_beats = write_beats
        self.burst = burst
        self.spare = spare
        self.reads = []
        self.spare_reads = []
        self.writes = []
        self.held = None
        self.spare_held = None
        self.stream = None
        self.issuing = None

    async def build(self):
        harness = self.harness
        address, size, bar = await harness.target(self.victim)
        self.held = hold_reads(harness, self.victim)
        victim_beats = self.read_beats
        start = now_ns()
        if self.spare is not None:
            spare, _, _ = await harness.target(self.spare)
            self.spare_held = hold_reads(harness, self.spare)
            victim_beats -= self.burst
            self.spare_reads.append((0, cocotb.start_soon(harness.read(spare, self.burst * BEAT, arid=0x50))))
            await accepted(harness, "ar", 1, after=start)
        counts = [self.burst] * (victim_beats // self.burst - 1)
        rest = victim_beats - sum(counts)
        while rest:
            beats = 1 << (rest.bit_length() - 1) if rest < self.burst else self.burst // 2
            counts.append(beats)
            rest -= beats
        start = now_ns()
        for index, beats in enumerate(counts):
            place = address + index * self.burst * BEAT
            self.reads.append(cocotb.start_soon(harness.read(place, beats * BEAT, arid=0x40)))
        try:
            await accepted(harness, "ar", len(counts), after=start, timeout_ns=5000, quiet_ns=LOAD_QUIET_NS)
        except AssertionError:
            harness.log.warning("the victim port took only part of the reads before the trigger")

        if self.write_beats:
            await self._build_writes(address)
        r_owed, w_owed = owed_beats(harness)
        harness.log.info("owed at the trigger: %d R beats, %d W beats", r_owed, w_owed)
        return r_owed, w_owed

    async def _build_writes(self, address):
        harness = self.harness
        rng = harness.rng
        self.stream = WriteStream(harness, closed=True)
        half = self.burst // 2
        first = address + 0x8000
        self.stream.hold_after(half)
        start = now_ns()
        self.writes.append(("victim", await self.stream.issue(first, full_beats(first, self.burst, rng), 0x20)))
        await accepted(harness, "w", half, after=start)
        rest = self.write_beats - (self.burst - half)
        tail = min(rest, half)
        rest -= tail
        plan = [("victim", address + 0xa000, tail, 0x20, 5)]
        spare_beats = min(rest, self.burst) if self.spare is not None else 0
        rest -= spare_beats

        # narrow bursts to no target owe 256 beats each, so few AWs carry many beats
        while rest > 0:
            beats = min(rest, 256)
            plan.append(("none", UNMAPPED + len(plan) * 0x1000, beats, 0x21, 4))
            rest -= beats
        if spare_beats:
            spare, _, _ = await harness.target(self.spare)
            plan.append(("spare", spare + 0x8000, spare_beats, 0x22, 5))
        self.issuing = cocotb.start_soon(self._issue(plan))
        try:
            await accepted(harness, "aw", len(plan) + 1, after=start, timeout_ns=5000, quiet_ns=LOAD_QUIET_NS)
        except AssertionError:
            harness.log.warning("not every AW of the load was accepted before the trigger")

    async def _issue(self, plan):
        for kind, place, beats, ident, size in plan:
            data = burst_beats(place, self.harness.rng.randbytes(beats << size), size)
            self.writes.append((kind, await self.stream.issue(place, data, ident, size)))

    async def finish(self, timeout_ns=ANSWER_NS):
        """Opens the W gate and checks every answer owed by the victim."""
        try:
            await with_timeout(self._finish(), timeout_ns, "ns")
        except cocotb.triggers.SimTimeoutError:
            r_owed, w_owed = owed_beats(self.harness)
            raise AssertionError(f"requests to the contained port unanswered {timeout_ns} ns after the W gate "
                                 f"opened, {r_owed} R and {w_owed} W beats still owed") from None

    async def _finish(self):
        if self.stream is not None:
            self.stream.open()
            await self.issuing
        for task in self.reads:
            result = await task
            assert result.resp == SLVERR and result.data == b"\xff" * len(result.data), \
                f"read to the contained port answered {result.resp}"
        for kind, event in self.writes:
            if kind == "spare":
                continue
            await event.wait()
            want = SLVERR if kind == "victim" else DECERR
            assert event.data.resp == want, f"write to {kind} answered {event.data.resp}, expected {want}"
        if self.stream is not None:
            await self.stream.drained()
        self.held.stop()

    async def settle(self):
        """Answers the spare port's held reads once the bound is measured and checks its requests."""
        harness = self.harness
        if self.spare is not None:
            self.spare_held.stop()
            _, _, bar = await harness.target(self.spare)
            region = harness.region(self.spare, bar)
            pcie = harness.bars(self.spare)[0][1]
            for tlp in list(self.spare_held):
                for cpl in split_completions(tlp, harness.ep_id(self.spare), region, pcie):
                    harness.send_tlp(self.spare, cpl)
            for offset, task in self.spare_reads:
                result = await task
                assert result.resp == OKAY and result.data == bytes(region[offset:offset + len(result.data)])
        for kind, event in self.writes:
            await event.wait()
            if kind == "spare":
                assert event.data.resp == OKAY, f"write to the spare port answered {event.data.resp}"
        if self.stream is not None:
            self.stream.stop()
