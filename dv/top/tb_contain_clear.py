from collections import Counter
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import ref_contain as rc
import ref_model as rm
from scoreboard import now_ns
from tb_contain_common import CONTAIN_STATUS, ERR_STATUS, PORT_STATUS, start
from tb_contain_release import wait_data_link, wait_link_fall, watch_master, write_tlp

HOST_PS = 1876
LINK_PS = 2000
IRQ_CTRL = 0x07c
IRQ_CONTAIN = 1 << 1
SWEEP = range(1, 41)
FOLLOW_COUNT = 3
FOLLOW_BYTES = 64
MALFORMED_BASE = 0x0020_0000
FOLLOW_BASE = 0x0040_0000
DISABLE_NS = 2000
FOLLOW_NS = 6000
SWEEP_RETRIES = 12
DWELL_POINTS = 40


def now_ps():
    return round(now_ns() * 1000)


def edges_in(reference, period, after, upto):
    """Rising edges of a clock in (after, upto]."""
    return (upto - reference) // period - (after - reference) // period


def next_edge(reference, period, after):
    return reference + ((after - reference) // period + 1) * period


@dataclass
class Point:
    target: int
    clear: int = None
    last_beat: int = None
    offset: int = None
    set_after: int = None
    contained: int = None
    contained_at: int = None
    status_after_clear: int = None
    notes: list = field(default_factory=list)


class Probe:
    """Host and link clock grids, and the spans in which irq_err_o shows the port contained. irq_err_o is
    sampled at falling host edges, so a span starts and ends at the rising edge before."""

    def __init__(self, harness, port):
        self.dut = harness.dut
        self.port = port
        self.host = None
        self.link = None
        self.spans = []
        self._high = False
        self._task = cocotb.start_soon(self._run())

    async def grids(self):
        await RisingEdge(self.dut.aclk_i)
        self.host = now_ps()
        await RisingEdge(self.dut.link_clk_i)
        self.link = now_ps()

    async def _run(self):
        edge = FallingEdge(self.dut.aclk_i)
        while True:
            await edge
            try:
                high = bool(int(self.dut.irq_err_o.value) >> self.port & 1)
            except ValueError:
                high = False
            rising = now_ps() - HOST_PS // 2
            if high and not self._high:
                self.spans.append([rising, None])
            elif self._high and not high:
                self.spans[-1][1] = rising
            self._high = high

    def span_after(self, time):
        for begin, end in self.spans:
            if begin > time:
                return begin, end
        return None

    def unsampled(self, begin):
        """No link edge falls inside the host cycle that starts at begin."""
        return next_edge(self.link, LINK_PS, begin) > begin + HOST_PS


class ClearSweep:
    def __init__(self, harness, port):
        self.harness = harness
        self.dut = harness.dut
        self.port = port
        self.phy = harness.phy(port)
        self.probe = Probe(harness, port)
        self.points = []
        self.span = None
        self.lead = None
        self.start_lag = Counter()
        self.set_after = {}
        self.serial = 0

    def reg(self, offset):
        return rm.port_reg(self.port, offset)

    # stimulus

    async def send_malformed(self, submit=None):
        """An MWr of 256 bytes while Max_Payload_Size is 128 bytes, handed to the endpoint at the given
        time when asked. Returns the TLP, its record, its first beat's time and the predicted time of its
        last beat."""
        address = MALFORMED_BASE + 0x200 * self.serial
        tlp = write_tlp(self.harness, self.port, address, self.harness.rng.randbytes(256))
        if submit is not None and submit > now_ps():
            await Timer(submit - now_ps(), "ps")
        submitted = now_ps()
        self.harness.send_tlp(self.port, tlp)
        record = None
        while record is None or record.t_first is None:
            await RisingEdge(self.dut.link_clk_i)
            record = next((item for item in self.phy.rx_log if item.tlp is tlp), None)
        first = round(record.t_first * 1000)
        self.start_lag[first - submitted] += 1
        while self.span is None and record.t_last is None:
            await RisingEdge(self.dut.link_clk_i)
        predicted = first + self.span if self.span is not None else round(record.t_last * 1000)
        return tlp, record, first, predicted

    async def clear_at(self, when):
        """Writes CONTAIN_STATUS so that the block takes the write at the host edge when, if there is
        still time. Returns the edge at which it was taken."""
        apb = self.harness.env.apb
        lead = self.lead if self.lead is not None else 2
        issue = when - lead * HOST_PS - HOST_PS // 2
        if issue > now_ps():
            await Timer(issue - now_ps(), "ps")
        issued = now_ps()
        apb.write_nowait(self.reg(CONTAIN_STATUS), 0xff)
        await apb.wait()
        taken = now_ps() + HOST_PS // 2
        events = [event for event in self.harness.sb.axi.events if event.channel == "apb" and event.last
                  and event.address == self.reg(CONTAIN_STATUS) and round(event.time * 1000) >= issued]
        if events:
            taken = round(events[0].time * 1000)
        pickup = next_edge(self.probe.host, HOST_PS, issued)
        self.lead = (taken - pickup) // HOST_PS
        return taken

    def allow_status(self, label):
        # the clear may come before the trigger reaches CONTAIN_STATUS, and the link down the port
        # causes may be recorded too, so bits 1 and 3 may be set until the next clear
        self.harness.trigger(self.port, None, label, now_ns() + 2.4, reasons=[], optional=["fatal", "link_down"])

    async def release(self, point, limit=6):
        for _ in range(limit):
            status = await self.harness.apb_read(self.reg(CONTAIN_STATUS))
            if not status:
                return
            point.notes.append(f"CONTAIN_STATUS {status:#04x} cleared again")
            await self.harness.apb_write(self.reg(CONTAIN_STATUS), 0xff)
            self.allow_status("release after the link went down")
            await Timer(200, "ns")
        raise AssertionError(f"port {self.port}: CONTAIN_STATUS still set after {limit} clears")

    async def follow_writes(self, base):
        """Three 64-byte MWr from the endpoint. Returns the problems seen, empty when every write reached
        m_axi whole and in order."""
        harness = self.harness
        mem = harness.env.mem
        begin = now_ns()
        payloads = [(base + 0x100 * index, harness.rng.randbytes(FOLLOW_BYTES)) for index in range(FOLLOW_COUNT)]
        for address, data in payloads:
            harness.send_tlp(self.port, write_tlp(harness, self.port, address, data))
        deadline = now_ns() + FOLLOW_NS
        while any(bytes(mem.read(address, FOLLOW_BYTES)) != data for address, data in payloads):
            if now_ns() > deadline:
                break
            await Timer(50, "ns")
        problems = []
        arrived = sum(bytes(mem.read(address, FOLLOW_BYTES)) == data for address, data in payloads)
        if arrived < FOLLOW_COUNT:
            problems.append(f"{arrived} of {FOLLOW_COUNT} MWr of {FOLLOW_BYTES} bytes reached m_axi within "
                            f"{FOLLOW_NS} ns")
        wanted = [burst for address, _ in payloads for burst in rm.inbound_bursts(address, FOLLOW_BYTES)]
        seen = [(aw.addr, aw.len + 1) for aw in harness.master.events["aw"]
                if aw.id == self.port and aw.time >= begin]
        if arrived == FOLLOW_COUNT and seen != wanted:
            shown = [(hex(address), beats) for address, beats in seen]
            expected = [(hex(address), beats) for address, beats in wanted]
            problems.append(f"AW (address, beats) on m_axi {shown}, expected {expected}")
        return problems

    # one point

    async def run_point(self, target, submit=None, label="sweep"):
        harness = self.harness
        port = self.port
        point = Point(target)
        self.serial += 1
        tlp, record, first, predicted = await self.send_malformed(submit)
        when = next_edge(self.probe.host, HOST_PS, predicted) + (target - 1) * HOST_PS
        harness.trigger(port, None, f"malformed, {label} clear {target}", predicted / 1000, reasons=[],
                        optional=["fatal", "link_down"])
        point.clear = await self.clear_at(when)
        self.allow_status(f"{label} clear {target}")
        point.status_after_clear = await harness.apb_read(self.reg(CONTAIN_STATUS))
        while record.t_last is None:
            await RisingEdge(self.dut.link_clk_i)
        point.last_beat = round(record.t_last * 1000)
        if self.span is None:
            self.span = point.last_beat - first
        point.offset = edges_in(self.probe.host, HOST_PS, point.last_beat, point.clear)

        # the trigger acted on: link disabled, down, and up again once released
        seen = []
        try:
            await harness.wait_disabled(port, record.t_first, timeout_ns=DISABLE_NS)
        except AssertionError:
            seen.append(f"phy_link_disable_o did not rise within {DISABLE_NS} ns of the TLP")
        if not seen:
            await wait_link_fall(harness, port)
            await Timer(300, "ns")
            await self.release(point)
            await wait_data_link(harness, port)
        else:
            link = "up" if self.phy.link_up else "down"
            seen.append(f"the link stayed {link}")
        problems = await self.follow_writes(FOLLOW_BASE + 0x1000 * self.serial)
        span = self.probe.span_after(point.last_beat - HOST_PS)
        if span is not None:
            point.contained_at = span[0]
            point.set_after = edges_in(self.probe.host, HOST_PS, point.last_beat, span[0])
            if span[1] is not None:
                point.contained = (span[1] - span[0]) // HOST_PS
        errors = await harness.apb_read(self.reg(ERR_STATUS))
        if not errors & rc.err_bit("malformed"):
            seen.append(f"ERR_STATUS {errors:#x} does not log the malformed TLP")
        if bytes(harness.env.mem.read(tlp.address, 256)) != bytes(256):
            seen.append("the malformed MWr reached memory")
        seen += problems
        if seen:
            status = await harness.apb_read(self.reg(PORT_STATUS))
            contain = await harness.apb_read(self.reg(CONTAIN_STATUS))
            if point.set_after is None:
                shown = "irq_err_o never showed the port contained"
            else:
                length = f"{point.contained} host cycles" if point.contained is not None else "ever since"
                shown = f"irq_err_o showed the port contained from {point.set_after} host cycles after that " \
                        f"beat for {length}"
            raise AssertionError(
                f"port {port}: CONTAIN_STATUS cleared {point.offset} host cycles after the last beat of a "
                f"malformed MWr ({shown}, CONTAIN_STATUS {point.status_after_clear:#04x} right after the "
                f"clear). Expected the link disabled, down and up again and every later MWr on m_axi; seen: "
                + "; ".join(seen) + f"; PORT_STATUS {status:#010x}, CONTAIN_STATUS {contain:#04x}")
        await harness.apb_write(self.reg(ERR_STATUS), 0xffffffff)
        await harness.sync()
        if point.set_after is not None:
            phase = (next_edge(self.probe.host, HOST_PS, point.last_beat) - point.last_beat) // 125
            self.set_after.setdefault(phase, Counter())[point.set_after] += 1
        self.points.append(point)
        harness.log.info("%s point: clear %d host cycles after the last beat (aimed at %d), contained %s cycles "
                         "after it for %s, status after the clear %#04x %s", label, point.offset, target,
                         point.set_after, point.contained, point.status_after_clear, " ".join(point.notes))
        return point

    # a containment of one host cycle that the link clock cannot sample directly

    def predict(self, first):
        """Host edge at which a malformed MWr whose first beat is at first sets the containment."""
        last = first + self.span
        phase = (next_edge(self.probe.host, HOST_PS, last) - last) // 125
        counts = self.set_after.get(phase) or sum(self.set_after.values(), Counter())
        set_after = counts.most_common(1)[0][0]
        return last, set_after, next_edge(self.probe.host, HOST_PS, last) + (set_after - 1) * HOST_PS

    def aim(self, wanted):
        """A time ahead, halfway between link edges, at which to hand over a malformed MWr so that its
        containment begins in a host cycle of the wanted kind."""
        lag = self.start_lag.most_common(1)[0][0]
        for step in range(4, 200):
            submit = next_edge(self.probe.link, LINK_PS, now_ps()) + step * LINK_PS - LINK_PS // 2
            _, set_after, begin = self.predict(submit + lag)
            if wanted(begin):
                return submit, set_after
        raise AssertionError("no start time found for the wanted phase")


@cocotb.test()
async def test_clear_after_link_trigger(dut):
    """A malformed MWr contains port 0, and software clears CONTAIN_STATUS at each of the 40 host cycles
    after its last beat, then at the phases where the containment lasts one host cycle and no link edge
    falls inside it. Every time the link must be disabled, go down and come back, and three 64-byte MWr
    from the endpoint must reach m_axi."""
    harness = await start(dut)
    watch_master(harness)
    port = 0
    sweep = ClearSweep(harness, port)
    await sweep.probe.grids()
    await harness.apb_write(rm.port_reg(port, IRQ_CTRL), IRQ_CONTAIN)
    await harness.sync()
    assert harness.model.cfg[port].mps_bytes == 128, f"Max_Payload_Size {harness.model.cfg[port].mps_bytes}"

    # the clear at each host cycle after the last beat
    for target in [SWEEP[-1]] + list(SWEEP[:-1]):
        await sweep.run_point(target)
    for _ in range(SWEEP_RETRIES):
        missed = sorted(set(SWEEP) - {point.offset for point in sweep.points})
        if not missed:
            break
        await sweep.run_point(missed[0], label="sweep again")
    missed = sorted(set(SWEEP) - {point.offset for point in sweep.points})
    assert not missed, f"the sweep never cleared CONTAIN_STATUS at host cycles {missed} after the last beat"

    # clears at and one cycle after the rise of irq_err_o, so that the containment lasts one host cycle,
    # aimed at host cycles that no link edge samples. Both that rise and the edge before it are aimed at,
    # because irq_err_o may be registered after CONTAIN_STATUS.
    probe = sweep.probe
    kinds = {"rise": probe.unsampled, "edge before": lambda begin: probe.unsampled(begin - HOST_PS)}
    combos = [(name, delta) for name in kinds for delta in (0, 1)]

    def meets(point, combo):
        name, delta = combo
        return point.set_after is not None and point.offset == point.set_after + delta \
            and kinds[name](point.contained_at)

    met = Counter(combo for point in sweep.points for combo in combos if meets(point, combo))
    for attempt in range(DWELL_POINTS):
        wanted = [combo for combo in combos if not met[combo]]
        if not wanted:
            break
        name, delta = wanted[attempt % len(wanted)]
        submit, set_after = sweep.aim(kinds[name])
        point = await sweep.run_point(set_after + delta, submit=submit, label=f"phase ({name}, {delta})")
        met.update(combo for combo in combos if meets(point, combo))
    missing = [combo for combo in combos if not met[combo]]
    assert not missing, f"clears at the phases where no link edge samples the containment were never met: {missing}"
    harness.log.info("points %d, unsampled short containments met %s", len(sweep.points), dict(met))
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)
