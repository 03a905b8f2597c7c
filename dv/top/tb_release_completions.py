import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.pcie.core.tlp import CplStatus

import ref_model as rm
from env import PORT_CTRL_ENABLE, PORT_CTRL_PERST_RELEASE
from ref_inbound import enabled_bytes
from scoreboard import now_ns
from tb_contain_common import CONTAIN_STATUS, ERR_STATUS, OKAY, PORT_STATUS, ContainHarness, CreditHold, Traffic
from tb_dma_lib import DmaHarness

PORT_CTRL = 0x000
PORT_ON = PORT_CTRL_ENABLE | PORT_CTRL_PERST_RELEASE
LINK_DISABLE = 1 << 4
HOST_NS = 1.876

# few posted credits at the endpoint, so MMIO writes wait in the port once it stops returning them
ENDPOINT_CREDITS = (8, 128, 64, 64, 0, 0)
QUIET_NS = 500
ANSWER_US = 20


class ReleaseHarness(DmaHarness, ContainHarness):
    """Endpoint requesters and the inbound model, with the containment rules in the scoreboard."""

    async def _watchdog(self):
        await Timer(1_500_000, "ns")
        raise AssertionError("watchdog: test still running after 1.5 ms")


async def begin(dut):
    harness = ReleaseHarness(dut, phy_options={"credits": ENDPOINT_CREDITS})
    await harness.start()
    for port in harness.ports:
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    await harness.sync()
    return harness


def link_up(harness, port):
    try:
        return bool(int(harness.dut.phy_link_up_i.value) >> port & 1)
    except ValueError:
        return False


async def until(harness, predicate, timeout_ns, what):
    deadline = now_ns() + timeout_ns
    while not predicate():
        assert now_ns() < deadline, f"{what} not seen within {timeout_ns} ns"
        await RisingEdge(harness.dut.link_clk_i)
    return now_ns()


def mwr_sent(phy, since):
    return sum(1 for record in phy.tx_log[since:] if record.tlp.fmt_type in rm.MEM_WRITE_TYPES)


def sizes(harness, count, smallest, largest):
    return [harness.rng.randrange(smallest, largest + 1, 32) for _ in range(count)]


async def queue_writes(harness, port, lengths):
    """MMIO writes of the given lengths while the endpoint withholds its posted credits, so the later
    ones wait in the port's outbound posted queue. Each write is one MWr."""
    address, _, _ = await harness.target(port)
    phy = harness.phy(port)
    hold = CreditHold(harness, port, "P")
    since = len(phy.tx_log)
    count = len(lengths)
    tasks = []
    for index, length in enumerate(lengths):
        data = harness.rng.randbytes(length)
        tasks.append(cocotb.start_soon(harness.write(address + 0x200 * index, data, awid=index % 4)))
    left = -1
    while mwr_sent(phy, since) != left:
        left = mwr_sent(phy, since)
        await Timer(QUIET_NS, "ns")
    assert left < count, f"all {count} MMIO writes left on the link, so none waits in the port"
    return tasks, hold, count - left


async def read_on_return(harness, port, address, length):
    """Queues an endpoint MRd while the link trains, so the endpoint sends it as soon as its data link
    layer is active. Returns the read and the time the data link became active."""
    phy = harness.phy(port)
    await until(harness, lambda: not harness.disabled(port), 4000, f"port {port} link disable falling")
    # the physical-layer model empties its queues while the link is disabled
    await ClockCycles(harness.dut.link_clk_i, 2)
    assert not phy.link_up, f"port {port}: the link trained in {phy.train_cycles} link cycles, before the read " \
        "could be queued"
    read = await harness.dma[port].read_tlp(address, length)
    active = await until(harness, lambda: phy.dll.active, 40_000, f"port {port} data link active")
    return read, active


def first_beat(harness, port, read):
    for record in harness.phy(port).rx_log:
        tlp = record.tlp
        if tlp.fmt_type in rm.MEM_READ_TYPES and tlp.tag == read.tlp.tag and record.t_first is not None \
                and record.t_first >= read.sent:
            return record.t_first
    return None


def described(cpls):
    return ", ".join(f"(byte count {cpl.byte_count}, lower address {cpl.lower_address:#04x}, {len(cpl.data)} bytes, "
                     f"{cpl.status.name})" for cpl in cpls) or "none"


async def answered(harness, port, read, what):
    """Problems with the completions of one endpoint read, from the reference model's split rule and the
    host memory image."""
    tlp = read.tlp
    start = tlp.address + tlp.get_first_be_offset()
    total = tlp.get_be_byte_count()
    wanted = f"{what}: MRd {start:#x} of {total} bytes (tag {tlp.tag:#x}) expected completions in address " \
             f"order from lower address {start & 0x7f:#04x} and byte count {total}"
    try:
        await read.wait(ANSWER_US)
    except AssertionError:
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        bursts = [ar for ar in harness.monitor.events["ar"] if ar.time >= read.sent]
        return [f"{wanted}, seen {described(read.completions)} in {ANSWER_US} us ({len(bursts)} AR on m_axi since the "
                f"MRd, PORT_STATUS {status:#010x})"]
    problems = rm.completion_split_ok(start, total, read.completions, harness.model.cfg[port].mps_bytes)
    problems += [f"status {cpl.status.name}" for cpl in read.completions if cpl.status != CplStatus.SC]
    if not problems and read.expected is not None and read.data() != read.expected:
        problems.append("data differs from host memory")
    if problems:
        return [f"{wanted}, seen {described(read.completions)}: " + "; ".join(problems)]
    return []


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_read_as_data_link_returns(dut):
    """MMIO writes wait in the outbound posted queue at a software trigger. After the release the
    endpoint reads host memory as soon as the data link is active again, with the link trained in a
    different time at each point. Every read must get its completions."""
    harness = await begin(dut)
    port = 0
    phy = harness.phy(port)
    problems = []
    for attempt, training in enumerate((20, 30, 40, 50, 60, 70, 90)):
        phy.train_cycles = training
        address = harness.low(port, 0x400 * attempt + 0x40)
        harness.image.fill(address, 64)
        tasks, hold, queued = await queue_writes(harness, port, sizes(harness, 24, 32, 512))
        trigger = await harness.software_trigger(port, f"software, point {attempt}")
        harness.cuts.append(trigger.time)
        for task in tasks:
            await task
        await until(harness, lambda: not link_up(harness, port), 4000, f"point {attempt}: link down after the trigger")
        hold.drop()
        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        await harness.apb_write(rm.port_reg(port, PORT_CTRL), PORT_ON)
        released = now_ns()
        read, active = await read_on_return(harness, port, address, 64)
        what = f"point {attempt} (training {training} link cycles, {queued} MWr queued at the trigger, data link " \
               f"active {(active - released) / HOST_NS:.0f} host cycles after the release)"
        found = await answered(harness, port, read, what)
        sent = first_beat(harness, port, read)
        harness.log.info("%s: MRd on phy_rx %s after the data link became active, %s", what,
                         "never" if sent is None else f"{(sent - active) / HOST_NS:.0f} host cycles",
                         "failed" if found else "completed")
        problems += found
        await harness.sync()
    assert not problems, "reads after the release:\n  " + "\n  ".join(problems)
    await finish(harness, port)


async def finish(harness, port):
    """MMIO traffic, then the inbound model over the whole run. Posted credits are checked on the port
    whose link restarted, from its last restart."""
    await harness.mmio_check(port)
    checker = await harness.finish_dma(credits=False, allow_strays=True)
    checker.errors = []
    checker.check_credits(port, harness.phy(port), since=harness.cuts[-1], expect_all_returned=False)
    assert not checker.errors, "posted credits after the last restart:\n  " + "\n  ".join(checker.errors[:20])


async def endpoint_traffic(harness, port, base, reads, writes):
    dma = harness.dma[port]
    rng = harness.rng
    while True:
        offset = rng.randrange(0, 0x3000, 4)
        if rng.random() < 0.5:
            writes += dma.write(base + offset, rng.randbytes(rng.randint(4, 512)))
        else:
            reads += await dma.read(base + offset, rng.randint(4, 512))
        await Timer(rng.randint(20, 200), "ns")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_read_after_release_with_traffic(dut):
    """Random MMIO reads and writes and endpoint reads and writes on the port at a software trigger,
    the release once the link is down, then an endpoint MRd of 231 bytes from an address ending in
    0xbf9, sent from 0 to 112 host cycles after the data link is active. Every completion must come,
    in address order."""
    harness = await begin(dut)
    port = 0
    phy = harness.phy(port)
    dma = harness.dma[port]
    rng = harness.rng
    mmio, _, _ = await harness.target(port)
    harness.image.fill(harness.high(port), 0x4000)
    problems = []
    for attempt, delay in enumerate(range(0, 120, 8)):
        phy.train_cycles = rng.randint(30, 60)
        address = harness.low(port, 0x1000 * attempt + 0xbf9)
        harness.image.fill(address, 231)
        traffic = Traffic(harness, [(port, mmio)])
        reads = []
        writes = []
        endpoint = cocotb.start_soon(endpoint_traffic(harness, port, harness.high(port), reads, writes))
        await Timer(rng.randint(1000, 3000), "ns")
        trigger = await harness.software_trigger(port, f"software, point {attempt}")
        harness.cuts.append(trigger.time)
        await until(harness, lambda: not link_up(harness, port), 4000, f"point {attempt}: link down after the trigger")
        endpoint.cancel()
        await traffic.stop()

        # requests received before the trigger get no completion, and their writes may be lost
        for read in reads:
            dma.waiting.pop((int(read.tlp.requester_id), read.tlp.tag), None)
        for tlp in writes:
            harness.image.forget(enabled_bytes(tlp))

        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        released = now_ns()
        await until(harness, lambda: not harness.disabled(port), 4000, f"point {attempt}: link disable falling")
        active = await until(harness, lambda: phy.dll.active, 40_000, f"point {attempt}: data link active")
        if delay:
            await ClockCycles(dut.aclk_i, delay)
        read = await dma.read_tlp(address, 231)
        what = f"point {attempt} (data link active {(active - released) / HOST_NS:.0f} host cycles after the " \
               f"release, MRd {delay} host cycles later)"
        found = await answered(harness, port, read, what)
        harness.log.info("%s: %s", what, "failed" if found else "completed")
        problems += found
        await harness.sync()
    assert not problems, "reads after the release:\n  " + "\n  ".join(problems)
    await finish(harness, port)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_read_after_link_restart(dut):
    """Software takes the link down without a containment, by clearing PORT_CTRL.ENABLE or by setting
    Link Disable, while MMIO writes wait in the outbound posted queue, and brings it back. The
    endpoint reads host memory as soon as the data link is active again and must get its completions."""
    harness = await begin(dut)
    port = 0
    phy = harness.phy(port)
    link = harness.root_cfg(port, rm.CFG_LINK_CONTROL)

    async def set_apb(value):
        await harness.apb_write(rm.port_reg(port, PORT_CTRL), value)

    async def set_cfg(value):
        assert await harness.cfg_write(link, value) == OKAY, "Link Control write failed"

    ways = (
        ("PORT_CTRL.ENABLE cleared", lambda: set_apb(PORT_CTRL_PERST_RELEASE), lambda: set_apb(PORT_ON)),
        ("Link Disable set", lambda: set_cfg(LINK_DISABLE), lambda: set_cfg(0)),
    )
    problems = []
    for attempt, training in enumerate((20, 40, 60, 30, 50, 70)):
        way, switch_off, switch_on = ways[attempt % 2]
        phy.train_cycles = training
        address = harness.low(port, 0x400 * attempt + 0x80)
        harness.image.fill(address, 64)
        # the first eight take the endpoint's credits and the rest fill about 4 KiB of the posted queue.
        # every write is taken before the switch-off, because a Link Disable write waits behind them on
        # s_axi and an AW taken while the data link is down gets SLVERR
        tasks, hold, queued = await queue_writes(harness, port, sizes(harness, 8, 32, 256) + sizes(harness, 12, 256, 320))
        for task in tasks:
            result = await task
            assert result.resp == OKAY, f"point {attempt}: MMIO write before {way} answered {result.resp}"
        await switch_off()
        fell = await until(harness, lambda: not link_up(harness, port), 4000,
                           f"point {attempt}: link down after {way}")
        harness.sb.note("link_down", port)
        harness.cuts.append(fell)
        hold.drop()
        await switch_on()
        restored = now_ns()
        read, active = await read_on_return(harness, port, address, 64)
        what = f"point {attempt} ({way}, {queued} MWr queued, data link active {(active - restored) / HOST_NS:.0f} " \
               f"host cycles after the switch-on)"
        found = await answered(harness, port, read, what)
        harness.log.info("%s: %s", what, "failed" if found else "completed")
        problems += found
        contained = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        assert contained == 0, f"point {attempt}: {way} contained the port, CONTAIN_STATUS {contained:#x}"
        await harness.sync()
    assert not problems, "reads after the link restart:\n  " + "\n  ".join(problems)
    await finish(harness, port)
