from collections import defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import ref_model as rm
from scoreboard import now_ns
from tb_contain_common import CONTAIN_CTRL, CONTAIN_STATUS, OKAY, SLVERR, start

TICK = 0x040
CPL_TIMEOUT = 0x010
HOST_NS = 1.876
TICK_CYCLES = 20
TIMEOUT_US = 200

OFFERS = 24
IDS = 16
CLEAR_AT = 4
# falling edges between the trigger's completion and queueing the release, so the release completes at
# T + CLEAR_AT
CLEAR_LEAD = 1
WATCH_CYCLES = 16_000
FOLLOW_WRITE_ID = 0x40
FOLLOW_READ_ID = 0x41
REQUEST_BASE = 0x1000
FOLLOW_BASE = 0x2000

# A contained port answers within 2,000 host cycles of the trigger and a port whose data link is not
# active answers at once, so the same 2,000 cycles bound the answers after the link falls, the answers
# of a port whose link is up, and any refusal of an offered request on AW, W or AR.
BOUND = 2000

# the card is dead, so once down its link never finishes training
NEVER = 1 << 40


def cycles(begin, end):
    return round((end - begin) / HOST_NS)


def bit(handle, index):
    try:
        return int(handle.value) >> index & 1
    except ValueError:
        return 0


@dataclass
class Request:
    channel: str
    ident: int
    address: int
    length: int
    accepted: float
    last_w: float = None
    presented: float = None
    answered: float = None
    resp: int = None
    data: int = None


class Watch:
    """Per host cycle, how long AW, W and AR have been offered and refused, and the edges of one port's
    link and link disable."""

    CHANNELS = ("aw", "w", "ar")

    def __init__(self, harness, port):
        self.dut = harness.dut
        self.port = port
        self.handles = {name: (getattr(self.dut, f"s_axi_{name}valid_i"), getattr(self.dut, f"s_axi_{name}ready_o"))
                        for name in self.CHANNELS}
        self.since = None
        self.first_offer = {}
        self.refused = dict.fromkeys(self.CHANNELS)
        self.longest = {name: (0, None) for name in self.CHANNELS}
        self.link_falls = []
        self.link_rises = []
        self.disable_rises = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.aclk_i)
        link = bit(self.dut.phy_link_up_i, self.port)
        disable = bit(self.dut.phy_link_disable_o, self.port)
        while True:
            await edge
            time = now_ns()
            for name, (valid, ready) in self.handles.items():
                offered = int(valid.value)
                if offered and self.since is not None:
                    self.first_offer.setdefault(name, time)
                if offered and not int(ready.value):
                    if self.refused[name] is None:
                        self.refused[name] = time
                elif self.refused[name] is not None:
                    self._stalled(name, self.refused[name], time)
                    self.refused[name] = None

            now_link = bit(self.dut.phy_link_up_i, self.port)
            now_disable = bit(self.dut.phy_link_disable_o, self.port)
            if now_link != link:
                (self.link_rises if now_link else self.link_falls).append(time)
            if now_disable and not disable:
                self.disable_rises.append(time)
            link, disable = now_link, now_disable

    def _stalled(self, name, begin, end):
        if cycles(begin, end) > self.longest[name][0]:
            self.longest[name] = (cycles(begin, end), begin)

    def stop(self):
        """Longest refusal of each channel, counting one that still runs."""
        self.task.cancel()
        for name in self.CHANNELS:
            if self.refused[name] is not None:
                self._stalled(name, self.refused[name], now_ns())
        return self.longest


def one_beat(rng, index):
    """Offset and length of a request of 4 to 32 bytes within one 32-byte beat."""
    length = rng.randint(4, 32)
    return REQUEST_BASE + 0x40 * index + rng.randint(0, 32 - length), length


def selected(address, size=5):
    """Byte lanes that a one-beat burst selects."""
    low = address % rm.HOST_BYTES
    return range(low, (address & ~((1 << size) - 1)) % rm.HOST_BYTES + (1 << size))


def lanes(data, indices):
    return bytes(data >> (8 * lane) & 0xff for lane in indices)


def match(events, since):
    """Requests from the s_axi handshakes after since. Each B or R is taken by the oldest request of its
    ID still owed one, so a response that finds none is a stray or a duplicate."""
    requests = []
    waiting = {"aw": defaultdict(deque), "ar": defaultdict(deque)}
    w_last = []
    strays = []
    for event in (event for event in events if event.time >= since):
        if event.channel in ("aw", "ar"):
            request = Request(event.channel, event.ident, event.address, event.length, event.time)
            requests.append(request)
            waiting[event.channel][event.ident].append(request)
        elif event.channel == "w" and event.last:
            w_last.append(event.time)
        elif event.channel == "bvalid":
            queue = waiting["aw"][event.ident]
            if queue and queue[0].presented is None:
                queue[0].presented = event.time
        elif event.channel in ("b", "r"):
            queue = waiting["aw" if event.channel == "b" else "ar"][event.ident]
            if event.channel == "r" and not event.last:
                strays.append(f"R id {event.ident:#x} at {event.time:.1f} ns without RLAST for a one-beat read")
            if not queue:
                strays.append(f"{event.channel.upper()} id {event.ident:#x} resp {event.resp} at {event.time:.1f} ns "
                              "for no request that is owed one")
                continue
            request = queue.popleft()
            request.answered, request.resp, request.data = event.time, event.resp, event.data

    # W beats follow the AW order
    for request, time in zip((r for r in requests if r.channel == "aw"), w_last):
        request.last_w = time
    return requests, strays


@cocotb.test()
async def test_quick_release_dead_link(dut):
    """A software trigger, the release four host cycles later and a link that never trains again, with
    a write and a read offered every cycle meanwhile. Every request is answered once, the channels keep
    accepting and a request to another port is not held up."""
    harness = await start(dut)
    port = 0
    other = 1 if harness.params.num_ports > 1 else None
    rng = harness.rng
    master = harness.axi

    await harness.apb_write(TICK, TICK_CYCLES)
    await harness.apb_write(rm.port_reg(port, CPL_TIMEOUT), TIMEOUT_US)
    await harness.sync()
    address, _, bar = await harness.target(port)
    region = harness.region(port, bar)
    before = bytes(region)
    follow_port = port if other is None else other
    follow_address, _, follow_bar = await harness.target(follow_port)
    follow_region = harness.region(follow_port, follow_bar)

    # the manager queues every request at once, so AW, W and AR each stay offered while refused
    for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.read_if.ar_channel):
        channel.queue_occupancy_limit = -1
    watch = Watch(harness, port)
    harness.phy(port).train_cycles = NEVER
    writes = [one_beat(rng, index) for index in range(OFFERS)]
    reads = [one_beat(rng, OFFERS + index) for index in range(OFFERS)]

    # trigger, with the offers from the next cycle on
    await harness.software_trigger(port, "software, quick release with a dead link")
    watch.since = now_ns()
    tasks = []
    for index in range(OFFERS):
        offset, length = writes[index]
        tasks.append(cocotb.start_soon(harness.write(address + offset, rng.randbytes(length), awid=index % IDS)))
        offset, length = reads[index]
        tasks.append(cocotb.start_soon(harness.read(address + offset, length, arid=index % IDS)))

    # release
    for _ in range(CLEAR_LEAD):
        await FallingEdge(dut.aclk_i)
    await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
    await RisingEdge(dut.aclk_i)
    apb = [e for e in harness.sb.axi.events if e.channel == "apb" and e.last and e.time >= watch.since]
    clear = [e.time for e in apb if e.address == rm.port_reg(port, CONTAIN_STATUS)][0]
    T = [e.time for e in apb if e.address == rm.port_reg(port, CONTAIN_CTRL)][0]

    # the dead card, watched
    while cycles(T, now_ns()) < WATCH_CYCLES:
        await RisingEdge(dut.aclk_i)

    # follow-up to a port whose link is up, or with one port to the dead one
    follow_write = FOLLOW_BASE + rng.randrange(0, 0x100, 32)
    follow_read = follow_write + 0x100
    follow_data = rng.randbytes(32)
    old_write = bytes(follow_region[follow_write:follow_write + 32])
    old_read = bytes(follow_region[follow_read:follow_read + 32])
    follow_offered = now_ns()
    tasks.append(cocotb.start_soon(harness.write(follow_address + follow_write, follow_data, awid=FOLLOW_WRITE_ID)))
    tasks.append(cocotb.start_soon(harness.read(follow_address + follow_read, 32, arid=FOLLOW_READ_ID)))
    while cycles(follow_offered, now_ns()) <= BOUND:
        await RisingEdge(dut.aclk_i)
    end = now_ns()
    refusals = watch.stop()

    problems = []
    counts = defaultdict(int)
    requests, strays = match(harness.sb.axi.events, watch.since)
    problems += strays
    counts["responses matched"] = sum(r.answered is not None for r in requests)

    # stimulus as given
    first = {name: cycles(T, time) for name, time in watch.first_offer.items()}
    if cycles(T, clear) != CLEAR_AT:
        problems.append(f"stimulus: release completed at T+{cycles(T, clear)}, not T+{CLEAR_AT}")
    if first.get("aw") != 1 or first.get("ar") != 1:
        problems.append(f"stimulus: first AW and AR offered at T+{first.get('aw')} and T+{first.get('ar')}, not T+1")
    falls = [time for time in watch.link_falls if time >= T]
    fall = falls[0] if falls else None
    if fall is None:
        problems.append(f"port {port} link never went down after the trigger")
    if watch.link_rises:
        problems.append(f"port {port} link came up again at T+{cycles(T, watch.link_rises[0])}")
    disable = [time for time in watch.disable_rises if time >= T]

    # every offer accepted, and no channel refusing one for long
    wanted = OFFERS + 1
    for channel in ("aw", "ar"):
        counts[f"{channel} accepted"] = sum(1 for r in requests if r.channel == channel)
        if counts[f"{channel} accepted"] != wanted:
            problems.append(f"{counts[f'{channel} accepted']} of {wanted} {channel.upper()} offered were accepted by "
                            f"T+{cycles(T, end)}")
    counts["w accepted"] = sum(1 for e in harness.sb.axi.events if e.channel == "w" and e.time >= watch.since)
    if counts["w accepted"] != wanted:
        problems.append(f"{counts['w accepted']} of {wanted} W beats offered were accepted by T+{cycles(T, end)}")
    for name, (length, begin) in refusals.items():
        counts["channels watched"] += 1
        if length > BOUND:
            problems.append(f"{name.upper()}READY low for {length} host cycles from T+{cycles(T, begin)} while "
                            f"{name.upper()}VALID was high")

    # each answer: response, data and time
    for request in requests:
        what = f"{request.channel.upper()} id {request.ident:#x} at {request.address:#x} accepted at " \
            f"T+{cycles(T, request.accepted)}"
        if request.answered is None:
            problems.append(f"{what} never answered")
            continue
        answer = f"answered at T+{cycles(T, request.answered)}"
        if request.channel == "aw":
            counts["b after w"] += 1
            if request.last_w is None or request.presented is None or request.presented <= request.last_w:
                problems.append(f"{what}: B presented before the write's last W beat was accepted")

        followed = request.ident in (FOLLOW_WRITE_ID, FOLLOW_READ_ID)
        healthy = followed and other is not None
        want = OKAY if healthy else SLVERR
        counts["responses checked"] += 1
        if request.resp != want:
            problems.append(f"{what} {answer} with resp {request.resp}, expected {int(want)}")
        if request.channel == "ar":
            indices = selected(request.address)
            expected = old_read[:len(indices)] if healthy else b"\xff" * len(indices)
            counts["read data checked"] += 1
            if lanes(request.data, indices) != expected:
                problems.append(f"{what} {answer} with data {lanes(request.data, indices).hex()}, expected "
                                f"{expected.hex()}")

        if followed:
            origin, label = follow_offered, "being offered"
            counts["follow-up"] += 1
        elif request.accepted <= clear:
            origin, label = T, "the trigger"
            counts["accepted while contained"] += 1
        else:
            origin, label = fall, "the link went down"
            counts["accepted after the release"] += 1
        if origin is not None and cycles(origin, request.answered) > BOUND:
            problems.append(f"{what} {answer}, {cycles(origin, request.answered)} host cycles after {label}")

    # endpoint memory: the dead port's writes discarded, the follow-up write done on a healthy port
    counts["endpoint memory checked"] += 1
    if other is not None:
        if bytes(region) != before:
            problems.append(f"port {port} endpoint memory changed by writes accepted after the trigger")
        written = bytes(follow_region[follow_write:follow_write + 32])
        if written != follow_data:
            problems.append(f"port {other} endpoint holds {written.hex()} after the write with id "
                            f"{FOLLOW_WRITE_ID:#x}, expected {follow_data.hex()}")
    elif bytes(region) != before or bytes(follow_region[follow_write:follow_write + 32]) != old_write:
        problems.append(f"port {port} endpoint memory changed by writes accepted after the trigger")

    harness.log.info("release at T+%d, link disable rose at %s, link fell at %s, longest refusals %s",
                     cycles(T, clear), [f"T+{cycles(T, time)}" for time in disable],
                     f"T+{cycles(T, fall)}" if fall is not None else "never",
                     {name: length for name, (length, _) in refusals.items()})
    for request in requests:
        harness.log.info("%s id %#04x accepted T+%d answered %s resp %s", request.channel.upper(), request.ident,
                         cycles(T, request.accepted),
                         f"T+{cycles(T, request.answered)}" if request.answered is not None else "never", request.resp)
    harness.log.info("checked %s", dict(counts))
    assert not problems, f"{len(problems)} problems:\n  " + "\n  ".join(problems[:40])
    for name in ("accepted while contained", "accepted after the release", "follow-up", "read data checked",
                 "b after w", "channels watched", "responses matched", "endpoint memory checked"):
        assert counts[name] > 0, f"nothing {name}"

    # the manager's own view of every answer
    for _ in range(4):
        await RisingEdge(dut.aclk_i)
    unfinished = sum(not task.done() for task in tasks)
    assert not unfinished, f"the AXI manager still waits for {unfinished} answers the monitor saw"
    for task in tasks:
        task.result()
