import cocotb
from cocotb.triggers import ClockCycles, Timer

import ref_model as rm
from ref_inbound import enabled_bytes
from scoreboard import now_ns
from tb_contain_common import CONTAIN_STATUS, ERR_STATUS, PORT_STATUS, Traffic
from tb_contain_release import wait_data_link, wait_link_fall
from tb_release_completions import ReleaseHarness, answered, endpoint_traffic, until

HOST_NS = 1.876
CONTAIN_SOFTWARE = 1 << 0
CONTAIN_LINK_DOWN = 1 << 3

# long enough that every point of the sweep comes before the link trains again
TRAIN_CYCLES = 300
SOFTWARE_POINTS = (0, 1, 2, 4, 8, 16, 32, 64, 110, 160, 220)
LINK_DOWN_POINTS = (1, 3, 6, 12, 20, 40, 80)
DOWN_CYCLES = 60
# no data link can be active this soon after link up
EARLY_CYCLES = 6
FOLLOW_COUNT = 3
FOLLOW_BYTES = 64
FOLLOW_NS = 20_000


async def begin(dut):
    harness = ReleaseHarness(dut)
    await harness.start()
    for port in harness.ports:
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    await harness.sync()
    return harness


class SecondTrigger:
    """One port taken through two containments before its link trains again, then checked with endpoint
    traffic once the data link is active."""

    def __init__(self, harness, port):
        self.harness = harness
        self.dut = harness.dut
        self.port = port
        self.phy = harness.phy(port)
        self.dma = harness.dma[port]
        self.serial = 0
        self.mmio = None

    def reg(self, offset):
        return rm.port_reg(self.port, offset)

    async def first_containment(self, label):
        """Endpoint and MMIO traffic, a software trigger, and the link down it causes. Returns the
        time of the link fall."""
        harness = self.harness
        if self.mmio is None:
            self.mmio, _, _ = await harness.target(self.port)
        traffic = Traffic(harness, [(self.port, self.mmio)])
        reads = []
        writes = []
        endpoint = cocotb.start_soon(endpoint_traffic(harness, self.port, harness.high(self.port), reads, writes))
        await Timer(harness.rng.randint(800, 2000), "ns")
        trigger = await harness.software_trigger(self.port, f"software, {label} first")
        harness.cuts.append(trigger.time)
        fell = await wait_link_fall(harness, self.port)
        endpoint.cancel()
        await traffic.stop()

        # requests received before the trigger get no completion, and their writes may be lost
        for read in reads:
            self.dma.waiting.pop((int(read.tlp.requester_id), read.tlp.tag), None)
        for tlp in writes:
            harness.image.forget(enabled_bytes(tlp))
        return fell

    async def release(self, label, limit=6):
        """Writes ones to CONTAIN_STATUS until it reads zero. Returns the time of the first write and
        the bits found set again after it."""
        harness = self.harness
        await harness.apb_write(self.reg(CONTAIN_STATUS), 0xff)
        released = now_ns()
        again = []
        for _ in range(limit):
            status = await harness.apb_read(self.reg(CONTAIN_STATUS))
            if not status:
                return released, again
            again.append(status)
            await harness.apb_write(self.reg(CONTAIN_STATUS), 0xff)
            await Timer(100, "ns")
        raise AssertionError(f"port {self.port} {label}: CONTAIN_STATUS still {again[-1]:#04x} after {limit} clears")

    async def hold_check(self, label, since):
        """The port must keep its link disabled and the link down while contained."""
        await ClockCycles(self.dut.aclk_i, 60)
        if not self.harness.disabled(self.port):
            return [f"{label}: phy_link_disable_o low {now_ns() - since:.0f} ns after the second trigger while "
                    "the port is contained"]
        if self.phy.link_up:
            return [f"{label}: the link trained while the port was contained by the second trigger"]
        return []

    async def follow(self, label, released):
        """Endpoint writes and reads once the link is released: one MRd and one MWr queued while the link
        trains, so they leave as soon as the data link is active, then three MWr and an MRd of 231 bytes
        from an address ending in 0xbf9. Returns the problems seen."""
        harness = self.harness
        port = self.port
        mem = harness.env.mem
        self.serial += 1
        base = harness.low(port, 0x4000 * self.serial)
        harness.image.fill(base, 0x2000)
        problems = []

        await until(harness, lambda: not harness.disabled(port), 4000, f"{label}: link disable falling")
        # the physical-layer model empties its queues while the link is disabled
        await ClockCycles(self.dut.link_clk_i, 2)
        if self.phy.link_up:
            problems.append(f"{label}: the link was up again before the requests could be queued while it trained")
        writes = [(base + 0x1000, harness.rng.randbytes(FOLLOW_BYTES))]
        self.dma.write_tlp(*writes[0])
        early = await self.dma.read_tlp(base + 0x40, 64)
        try:
            await wait_data_link(harness, port)
        except AssertionError as error:
            raise AssertionError(f"{label}: {error}") from None
        active = now_ns()

        for index in range(FOLLOW_COUNT):
            address = base + 0x1100 + 0x100 * index
            data = harness.rng.randbytes(FOLLOW_BYTES)
            writes.append((address, data))
            self.dma.write_tlp(address, data)
        late = await self.dma.read_tlp(base + 0xbf9, 231)
        what = f"{label}, data link active {(active - released) / HOST_NS:.0f} host cycles after the last release"
        problems += await answered(harness, port, early, f"{what}, MRd queued while the link trained")
        problems += await answered(harness, port, late, f"{what}, MRd after the data link became active")

        deadline = now_ns() + FOLLOW_NS
        while any(bytes(mem.read(address, FOLLOW_BYTES)) != data for address, data in writes):
            if now_ns() > deadline:
                break
            await Timer(50, "ns")
        arrived = sum(bytes(mem.read(address, FOLLOW_BYTES)) == data for address, data in writes)
        if arrived < len(writes):
            status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
            problems.append(f"{what}: {arrived} of {len(writes)} MWr of {FOLLOW_BYTES} bytes reached host memory "
                            f"within {FOLLOW_NS} ns, PORT_STATUS {status:#010x}")
        wanted = [burst for address, _ in writes for burst in rm.inbound_bursts(address, FOLLOW_BYTES)]
        seen = [(aw.addr, aw.len + 1) for aw in harness.monitor.events["aw"] if aw.id == port and aw.time >= released]
        if seen != wanted:
            shown = [(hex(address), beats) for address, beats in seen]
            expected = [(hex(address), beats) for address, beats in wanted]
            problems.append(f"{what}: AW (address, beats) on m_axi after the release {shown}, expected {expected}")
        await harness.mmio_check(port, offset=0x100 * (self.serial % 16))
        status = await harness.apb_read(self.reg(CONTAIN_STATUS))
        if status:
            problems.append(f"{what}: CONTAIN_STATUS {status:#04x} after the traffic")
        await harness.apb_write(self.reg(ERR_STATUS), 0xffffffff)
        await harness.sync()
        return problems

    # second trigger by software

    async def software_point(self, offset):
        harness = self.harness
        label = f"software point {offset}"
        self.phy.train_cycles = TRAIN_CYCLES
        await self.first_containment(label)
        await ClockCycles(self.dut.aclk_i, harness.rng.randint(10, 80))
        await self.release(f"{label}, first release")
        await ClockCycles(self.dut.aclk_i, offset)
        if self.phy.link_up:
            raise AssertionError(f"{label}: the link trained before the second trigger")
        trigger = await harness.software_trigger(self.port, f"software, {label} second")
        if self.phy.link_up:
            raise AssertionError(f"{label}: the link trained before the second trigger took effect")
        await harness.expect_status(self.port, CONTAIN_SOFTWARE)
        problems = await self.hold_check(label, trigger.time)
        await ClockCycles(self.dut.aclk_i, harness.rng.randint(20, 200))
        released, again = await self.release(f"{label}, second release")
        harness.log.info("%s: second trigger %d host cycles after the first release, CONTAIN_STATUS set again "
                         "after the second release %s", label, offset, [hex(value) for value in again])
        problems += await self.follow(label, released)
        return problems

    # second trigger by a link down before the data link is active

    async def link_down_point(self, cycles):
        """A link down contains the port only once its data link is active. The port may reach DL_Active
        a few link cycles before the endpoint model, so a drop after the endpoint's data link is active
        must contain the port, one in the first EARLY_CYCLES link cycles after link up must not, and one
        in between may do either. A contained port must disable its link and be released again."""
        harness = self.harness
        label = f"link down point {cycles}"
        self.phy.train_cycles = harness.rng.randint(40, 120)
        await self.first_containment(label)
        await ClockCycles(self.dut.aclk_i, harness.rng.randint(10, 80))
        await self.release(f"{label}, first release")
        await until(harness, lambda: self.phy.link_up, 8000, f"{label}: link up after the first release")
        await ClockCycles(self.dut.link_clk_i, cycles)
        active = self.phy.dll.active
        self.phy.train_cycles = TRAIN_CYCLES
        self.phy.surprise_down(DOWN_CYCLES)
        fell = await wait_link_fall(harness, self.port)
        await Timer(400, "ns")
        status = await harness.apb_read(self.reg(CONTAIN_STATUS))
        contained = bool(status & CONTAIN_LINK_DOWN)
        disabled = [time for time in harness.disable_rise[self.port] if time >= fell]
        problems = []
        if active and not contained:
            problems.append(f"{label}: CONTAIN_STATUS {status:#04x} after a link down while the data link was "
                            "active, expected bit 3")
        if cycles <= EARLY_CYCLES and (status or disabled):
            problems.append(f"{label}: CONTAIN_STATUS {status:#04x}, link disable {bool(disabled)} after a link "
                            "down before the data link could be active, expected neither")
        if contained:
            # the bits are checked here, so the scoreboard takes them as optional and stays clean for the rest
            harness.trigger(self.port, None, f"{label} second", fell, reasons=[], optional=["link_down", "fatal"])
            try:
                await harness.wait_disabled(self.port, fell, timeout_ns=4000)
            except AssertionError:
                problems.append(f"{label}: phy_link_disable_o did not rise within 4000 ns of the link down")
            await ClockCycles(self.dut.aclk_i, harness.rng.randint(20, 200))
            released, again = await self.release(f"{label}, second release")
        else:
            released, again = now_ns(), []
        harness.log.info("%s: link down %d link cycles after link up (endpoint data link %s), CONTAIN_STATUS "
                         "%#04x, set again after the second release %s", label, cycles,
                         "active" if active else "not active", status, [hex(value) for value in again])
        problems += await self.follow(label, released)
        return problems


async def finish(harness, port):
    await harness.mmio_check(port)
    await harness.drain()
    await harness.idle()
    await Timer(500, "ns")
    errors = [e for e in harness.sb.check(allow_strays=True) if not e.startswith("inbound:")]
    errors += harness.image.differences()
    errors += [text for _, text in harness.phy(port).errors[:4]]
    assert not errors, "at the end:\n  " + "\n  ".join(errors[:40])


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_second_software_trigger_while_link_down(dut):
    """Port 0 is contained by software with endpoint and MMIO traffic, the PHY takes the link down and
    software releases it. At each point from 0 to 220 host cycles after that release, before the link
    trains, software contains the port again, then releases it. Once the data link is active every
    endpoint write must reach m_axi in order and every endpoint read must get its completions."""
    harness = await begin(dut)
    port = 0
    second = SecondTrigger(harness, port)
    problems = []
    for offset in SOFTWARE_POINTS:
        problems += await second.software_point(offset)
    assert not problems, "requests after the second release:\n  " + "\n  ".join(problems)
    await finish(harness, port)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_link_down_while_link_down(dut):
    """Port 0 is contained by software with endpoint and MMIO traffic, the PHY takes the link down and
    software releases it. The link trains, and at each point from 1 to 80 link cycles later the PHY takes
    it down again, which contains the port once the data link is active and is trained again unasked before
    that. Once the data link is active again, every endpoint write must reach m_axi in order and every
    endpoint read must get its completions."""
    harness = await begin(dut)
    port = 0
    second = SecondTrigger(harness, port)
    problems = []
    for cycles in LINK_DOWN_POINTS:
        problems += await second.link_down_point(cycles)
    assert not problems, "requests after the second release:\n  " + "\n  ".join(problems)
    await finish(harness, port)
