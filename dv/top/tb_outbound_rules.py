import cocotb
from cocotb.triggers import RisingEdge, Timer

import ref_contain as rc
import ref_model as rm
from env import CLOCKS
from ref_pm import LINK_NS
from scoreboard import now_ns
from tb_common import Harness
from tb_contain_common import (CONTAIN_STATUS, OKAY, PORT_STATUS, SLVERR, STALL_LIMIT, ContainHarness, CreditHold,
                               Traffic, accepted, places, recover, start)

ONES = b"\xff"
STALL_UNIT_CYCLES = 1024
PORT_STATUS_LINK_UP = 0x1
PORT_STATUS_DL_ACTIVE = 0x2
PORT_STATUS_CONTAINED = 0x4
PORT_STATUS_OUTBOUND_IDLE = 1 << 20
CACHE_LINE_SIZE = 0x0c
BAR0 = 0x10


async def host_cycles(harness, count):
    for _ in range(count):
        await RisingEdge(harness.dut.aclk_i)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_config_write_inside_read_burst(dut):
    """A one-byte configuration write to the endpoint is accepted within 15 host cycles of a read burst
    that becomes two MRd, so its request can take a tag between theirs. Both are answered, the read with
    the endpoint's bytes, and reads after it still return their own data."""
    harness = Harness(dut)
    await harness.start(ten_bit_tags=True, mrrs=2)
    port = 0
    address, size, bar = await harness.target(port)
    region = harness.region(port, bar)
    assert harness.model.cfg[port].mrrs_bytes == 512 and harness.model.cfg[port].ten_bit_tags
    secondary = harness.model.cfg[port].secondary_bus
    config = harness.ecam(secondary, 0, 0, CACHE_LINE_SIZE)
    assert harness.model.decode(config).kind == "ecam_type0"
    phy = harness.phy(port)
    rng = harness.rng

    async def read_check(offset, length, ident):
        result = await harness.read(address + offset, length, arid=ident)
        assert result.resp == OKAY, f"read at {offset:#x}: {result.resp}"
        assert bytes(result.data) == bytes(region[offset:offset + length]), \
            f"read at {offset:#x} returned {bytes(result.data).hex()}, the endpoint holds " \
            f"{bytes(region[offset:offset + length]).hex()}"

    async def config_write(value):
        result = await harness.axi.write(config, bytes([value]), awid=2, size=0)
        assert result.resp == OKAY, f"configuration write: {result.resp}"

    # the first offset is the one reported, the rest are drawn
    offsets = [0] + [rng.randint(-15, 15) for _ in range(11)]
    between = 0
    for trial, skew in enumerate(offsets):
        offset = 0x400 * trial + 0x1e0
        first = len(phy.tx_log)
        if skew >= 0:
            read = cocotb.start_soon(read_check(offset, 96, 1))
            await host_cycles(harness, skew)
            write = cocotb.start_soon(config_write(trial))
        else:
            write = cocotb.start_soon(config_write(trial))
            await host_cycles(harness, -skew)
            read = cocotb.start_soon(read_check(offset, 96, 1))
        await read
        await write
        kinds = [record.tlp.fmt_type for record in phy.tx_log[first:]]
        if rm.CFG_WRITE_TYPES[0] in kinds and kinds.index(rm.CFG_WRITE_TYPES[0]) == 1 and len(kinds) == 3:
            between += 1

        # a later two-request read must land at its own offsets
        await read_check(offset + 0x200 - 0x20, 64, 1)
    await harness.sync()
    harness.log.info("configuration write sent between the two MRd of a burst in %d of %d trials", between,
                     len(offsets))
    await harness.finish()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_window_base_low_bits_ignored(dut):
    """Window 0 is programmed with AXI and PCIe bases that have bits set below SIZE. Those bits are
    ignored, so the window starts at the aligned AXI base and maps onto the aligned PCIe base."""
    harness = Harness(dut)
    await harness.start()
    port = 0
    region = harness.region(port, 0)
    secondary = harness.model.cfg[port].secondary_bus
    pcie_aligned = 0x8000_0000
    assert await harness.cfg_write(harness.ecam(secondary, 0, 0, BAR0), pcie_aligned) == OKAY
    await harness.sync()
    rng = harness.rng

    # the reported setting first, then drawn sizes below and above it
    settings = [(20, 0x5000_3000, 0x8003_5000)]
    for size in (rng.randint(13, 19), rng.randint(21, 31)):
        axi_aligned = 0x5000_0000 if size <= 28 else 0x8000_0000
        settings.append((size, axi_aligned | rng.randrange(1, 1 << (size - 12)) << 12,
                         pcie_aligned | rng.randrange(1, 1 << (size - 12)) << 12))
    for size, axi_base, pcie_base in settings:
        await harness.program_window(0, axi_base, pcie_base, size, port)
        mask = (1 << size) - 1
        axi_aligned = axi_base & ~mask
        reach = min(1 << size, len(region))
        offsets = [0x100, 0x3100] if size == 20 else []
        offsets += [rng.randrange(0, reach - 64, 4) for _ in range(2)]
        for offset in offsets:
            target = harness.model.decode(axi_aligned + offset)
            assert target.kind == "window" and target.window == 0 and target.pcie_address == pcie_aligned + offset, \
                f"the model maps {axi_aligned + offset:#x} to {target}"
            payload = rng.randbytes(64)
            what = f"SIZE {size}, AXI base {axi_base:#x}, PCIe base {pcie_base:#x}, access at {axi_aligned + offset:#x}"
            written = await harness.write(axi_aligned + offset, payload)
            assert written.resp == OKAY, f"{what}: write answered {written.resp}"

            # a read accepted after the write's B leaves behind the write, so the endpoint holds it by then
            result = await harness.read(axi_aligned + offset, 64)
            assert bytes(region[offset:offset + 64]) == payload, f"{what}: write did not reach PCIe {pcie_aligned + offset:#x}"
            assert result.resp == OKAY and bytes(result.data) == payload, \
                f"{what}: read answered {result.resp} with {bytes(result.data[:8]).hex()}"
        await harness.sync()
    await harness.finish()


async def poll_port_status(harness, port, mask, value, timeout_ns=40_000):
    """Reads PORT_STATUS back to back until the masked bits hold value, and returns it."""
    deadline = now_ns() + timeout_ns
    while now_ns() < deadline:
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        if status & mask == value:
            return status
    raise AssertionError(f"port {port} PORT_STATUS {status:#x} never had {value:#x} under {mask:#x}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_read_after_release_while_discarding(dut):
    """The endpoint withholds posted credits while writes queue to the port with reads beside them.
    Software contains and releases the port. A read accepted once PORT_STATUS shows the data link active
    and the port not contained is forwarded and answered with data, whatever the port still discards."""
    # a PHY that trains in 24 link cycles brings the link back while the queued writes are discarded
    harness = await start(dut, phy_options={"credits": (2, 1024, 64, 64, 0, 0), "train_cycles": 24})
    port = 0
    address, size, bar = await harness.target(port)
    region = harness.region(port, bar)
    rng = harness.rng
    hold = CreditHold(harness, port, "P")
    begin = now_ns()
    writes = [cocotb.start_soon(harness.write(address + 0x200 * index, rng.randbytes(rng.randint(32, 512)),
                                              awid=index % 4))
              for index in range(24)]
    reads = [cocotb.start_soon(harness.read(address + 0x8000 + 0x100 * index, 64, arid=8 + index))
             for index in range(4)]
    await accepted(harness, "ar", 4, after=begin)
    try:
        await accepted(harness, "aw", 24, after=begin, timeout_ns=5000, quiet_ns=500)
    except AssertionError:
        harness.log.info("part of the writes wait for queue space at the trigger")
    assert len(hold.held) >= 2, f"{len(hold.held)} writes reached the endpoint, the credits were not used up"

    trigger = await harness.software_trigger(port, "software, posted credits withheld")
    hold.drop()
    for task in writes:
        assert (await task).resp in (OKAY, SLVERR)
    for index, task in enumerate(reads):
        result = await task
        offset = 0x8000 + 0x100 * index
        assert (result.resp, bytes(result.data)) in ((OKAY, bytes(region[offset:offset + 64])), (SLVERR, ONES * 64)), \
            f"read {index} answered {result.resp}"
    harness.check_bounds([trigger])

    # release, then a read as soon as the port reports its data link active and no containment
    await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
    status = await poll_port_status(harness, port, PORT_STATUS_LINK_UP | PORT_STATUS_DL_ACTIVE | PORT_STATUS_CONTAINED,
                                    PORT_STATUS_LINK_UP | PORT_STATUS_DL_ACTIVE)
    offset = 0x9000
    result = await harness.read(address + offset, 32)
    harness.log.info("PORT_STATUS %#x before the read, outbound idle %d", status,
                     bool(status & PORT_STATUS_OUTBOUND_IDLE))
    assert result.resp == OKAY, f"read after the release (PORT_STATUS {status:#x}) answered {result.resp}"
    assert bytes(result.data) == bytes(region[offset:offset + 32]), "read after the release returned other bytes"
    await harness.env.wait_link(port)
    await harness.sync()
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_contain_while_reads_wait_for_np_credits(dut):
    """The endpoint advertises two non-posted header credits and returns none, and twelve 512-byte reads
    of four MRd each queue to the port. A software trigger 0 to 60 host cycles later answers every read
    with SLVERR within the bound, and the port carries traffic after the release."""
    harness = await start(dut, phy_options={"credits": (64, 1024, 2, 64, 0, 0)})
    port = 0
    await harness.set_mps_mrrs(port, mrrs_code=0)
    assert harness.model.cfg[port].mrrs_bytes == 128
    address, size, bar = await harness.target(port)
    rng = harness.rng
    for trial, delay in enumerate([0] + [rng.randint(0, 60) for _ in range(3)]):
        hold = CreditHold(harness, port, "NP")
        reads = [cocotb.start_soon(harness.read(address + 0x200 * index, 512, arid=index)) for index in range(12)]
        await host_cycles(harness, delay)
        trigger = await harness.software_trigger(port, f"software {delay} host cycles after twelve reads")
        hold.drop()
        for index, task in enumerate(reads):
            result = await task
            assert result.resp == SLVERR and bytes(result.data) == ONES * 512, \
                f"trial {trial}: read {index} answered {result.resp}"
        harness.check_bounds([trigger])
        await harness.expect_status(port, rc.contain_bit("software"))
        await harness.release(port)
    await recover(harness, port)
    await harness.finish(allow_strays=True)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_link_reset_in_write_traffic(dut):
    """Four ports carry writes and reads when the link domain is reset at a random moment, in some
    trials with the posted queues full behind withheld credits. Every request is answered within the
    bound and each port carries traffic after its release."""
    harness = ContainHarness(dut, phy_options={"credits": (4, 64, 64, 64, 0, 0)})
    await harness.start()
    assert len(harness.ports) == 4, "needs the four-port build"
    targets = await places(harness)
    rng = harness.rng
    clock, reset, _ = CLOCKS["link"]
    clock = getattr(dut, clock)
    reset = getattr(dut, reset)
    for trial in range(8):
        withheld = trial % 2 == 1
        holds = [CreditHold(harness, port, "P") for port in harness.ports] if withheld else []
        traffic = Traffic(harness, targets)
        writes = []
        for index in range(32):
            port, place = rng.choice(targets)
            writes.append(cocotb.start_soon(harness.write(place + 0x4000 + 0x200 * index,
                                                          rng.randbytes(rng.choice([4, 32, 100, 256, 512])),
                                                          awid=0x20 + index % 8)))
        await Timer(rng.randint(100, 1500), "ns")
        await RisingEdge(clock)
        reset.value = 0
        triggers = harness.sb.domain_reset("link", now_ns())
        await Timer(rng.randint(2, 40) * LINK_NS, "ns")
        await RisingEdge(clock)
        reset.value = 1
        for hold in holds:
            hold.drop()
        traffic.running = False
        await traffic.stop()
        for task in writes:
            assert (await task).resp in (OKAY, SLVERR)
        harness.check_bounds(triggers)
        await Timer(1, "us")
        for port in harness.ports:
            await harness.expect_status(port, rc.contain_bit("link_reset"))
            await harness.release(port)
    for port in harness.ports:
        await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_stall_limit_lowered(dut):
    """A posted write waits at the head of the queue for 3,200 link cycles under STALL_LIMIT 8, and
    STALL_LIMIT is then written 1. The head has already waited past the new limit, so the port is
    contained within about one unit of the write."""
    harness = await start(dut, phy_options={"credits": (2, 64, 64, 64, 0, 0)})
    port = 0
    address, size, bar = await harness.target(port)
    await harness.set_port_reg(port, STALL_LIMIT, 8)
    hold = CreditHold(harness, port, "P")
    begin = now_ns()
    for index in range(3):
        result = await harness.write(address + 0x100 * index, harness.rng.randbytes(32), awid=1)
        assert result.resp == OKAY
    waiting = now_ns()
    await Timer(200, "ns")
    sent = [entry for entry in harness.sb.link.tx if entry.port == port and entry.t_first >= begin
            and entry.tlp.fmt_type in rm.MEM_WRITE_TYPES]
    assert len(sent) == 2 and len(hold.held) == 2, f"{len(sent)} MWr sent against 2 posted header credits"

    await harness.env.cycles_link(3200 - 100)
    assert not harness.disabled(port), "port contained before the limit was lowered"
    await harness.apb_write(rm.port_reg(port, STALL_LIMIT), 1)
    lowered = now_ns()
    harness.log.info("STALL_LIMIT lowered %.0f ns after the third write's B", lowered - waiting)
    bound = 2 * STALL_UNIT_CYCLES * LINK_NS + 1000
    rise = await harness.wait_disabled(port, lowered, timeout_ns=10_000 * LINK_NS)
    assert rise - lowered <= bound, \
        f"stall containment {rise - lowered:.0f} ns after STALL_LIMIT was lowered, bound {bound:.0f} ns"
    harness.log.info("stall containment %.0f ns after STALL_LIMIT was lowered", rise - lowered)
    trigger = harness.trigger(port, "stall", "outbound stall after STALL_LIMIT lowered", rise, slack=0.0)
    harness.check_bounds([trigger])
    await harness.expect_status(port, rc.contain_bit("stall"))
    hold.drop()
    await harness.set_port_reg(port, STALL_LIMIT, 0)
    await recover(harness, port)
    await harness.finish(allow_strays=True)
