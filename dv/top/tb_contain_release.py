import itertools

import cocotb
from cocotb.triggers import RisingEdge, Timer
from cocotbext.pcie.core.tlp import Tlp, TlpType

import ref_contain as rc
import ref_model as rm
from env import PORT_CTRL_ENABLE, PORT_CTRL_PERST_RELEASE
from phy import OnxTlp
from ref_inbound import MasterMonitor
from scoreboard import now_ns
from tb_contain_common import CONTAIN_CTRL, CONTAIN_STATUS, ERR_STATUS, PORT_STATUS, start

PORT_CTRL = 0x000
HOST_NS = 1.876
LINK_NS = 2.0
HOST_BASE = 0x0010_0000
ADVERTISED_POSTED = (32, 256)


def link_up(harness, port):
    try:
        return bool(int(harness.dut.phy_link_up_i.value) >> port & 1)
    except ValueError:
        return False


async def wait_link_fall(harness, port, timeout_ns=4000):
    deadline = now_ns() + timeout_ns
    while link_up(harness, port):
        assert now_ns() < deadline, f"port {port}: phy_link_up_i did not fall within {timeout_ns} ns"
        await RisingEdge(harness.dut.aclk_i)
    return now_ns()


async def wait_data_link(harness, port, cycles=10_000):
    """Link up and data link active on both sides again, or a failure naming what was seen."""
    try:
        await harness.env.wait_link(port, timeout_cycles=cycles)
    except AssertionError as error:
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        stats = harness.phy(port).dll.stats
        raise AssertionError(f"{error}; after the release PORT_STATUS {status:#010x}, ERR_STATUS {errors:#x}, "
                             f"endpoint sent {stats['nak_sent']} Naks") from None


def write_tlp(harness, port, address, data):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = harness.ep_id(port)
    tlp.set_addr_be_data(address, data)
    return OnxTlp(tlp)


def received(harness, port, tlp):
    for record in harness.phy(port).rx_log:
        if record.tlp is tlp:
            return record
    return None


async def wait_received(harness, port, tlp, timeout_ns=20_000):
    """Time of the last beat of an endpoint TLP on phy_rx."""
    deadline = now_ns() + timeout_ns
    while True:
        record = received(harness, port, tlp)
        if record is not None and record.t_last is not None:
            return record.t_last
        assert now_ns() < deadline, f"port {port}: the endpoint never sent the MWr to {tlp.address:#x}"
        await RisingEdge(harness.dut.link_clk_i)


def watch_master(harness):
    harness.master = MasterMonitor(harness.dut)
    harness.master.start()


def write_bursts(harness, port, after=0.0):
    """AW handshakes of the port's writes on m_axi."""
    return [aw for aw in harness.master.events["aw"] if aw.id == port and aw.time >= after]


def hold_b(harness):
    harness.env.mem.b.set_pause_generator(itertools.repeat(1))


def give_b(harness):
    harness.env.mem.b.set_pause_generator(None)
    harness.env.mem.b.pause = False


async def mem_quiet(harness, timeout_ns=40_000):
    mem = harness.env.mem
    deadline = now_ns() + timeout_ns
    while mem.outstanding_writes or mem.b_pending:
        assert now_ns() < deadline, f"m_axi writes still open {timeout_ns} ns on: {mem.outstanding_writes}"
        await Timer(20, "ns")


def posted_available(harness, port):
    header, data = harness.phy(port).dll.fc["P"]
    return ((header.tx_limit - header.tx_consumed) % header.modulus,
            (data.tx_limit - data.tx_consumed) % data.modulus)


async def inbound_after_release(harness, port, count, base, size=64):
    """Endpoint writes after the release reach memory whole."""
    mem = harness.env.mem
    payloads = [(base + size * index, harness.rng.randbytes(size)) for index in range(count)]
    for address, data in payloads:
        harness.send_tlp(port, write_tlp(harness, port, address, data))
    deadline = now_ns() + 20_000
    while any(bytes(mem.read(address, size)) != data for address, data in payloads):
        if now_ns() > deadline:
            missing = sum(bytes(mem.read(address, size)) != data for address, data in payloads)
            status = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
            errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
            raise AssertionError(f"{missing} of {count} inbound writes after the release did not reach memory, "
                                 f"CONTAIN_STATUS {status:#x}, ERR_STATUS {errors:#x}")
        await Timer(100, "ns")


async def trigger_release(harness, port):
    """Software trigger, then the release as the next APB access, then the link disable dropped."""
    trigger = await harness.software_trigger(port, "software, quick release")
    await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
    released = now_ns()
    deadline = released + 4000
    while harness.disabled(port):
        assert now_ns() < deadline, f"port {port} still holds its link disabled 4 us after the release"
        await RisingEdge(harness.dut.link_clk_i)
    await Timer(200, "ns")
    return trigger, released


@cocotb.test()
async def test_release_before_link_down(dut):
    """A release that reaches the port before the PHY has taken the link down: the data link comes back
    and requests are forwarded again."""
    harness = await start(dut)
    port = 0
    phy = harness.phy(port)
    for attempt in range(4):
        phy.disable_delay = harness.rng.randint(20, 120)
        trigger, released = await trigger_release(harness, port)
        await wait_data_link(harness, port)
        harness.log.info("attempt %d: PHY delay %d link cycles, release %.0f ns after the trigger, link up %.0f ns "
                         "after the release", attempt, phy.disable_delay, released - trigger.time,
                         now_ns() - released)
        status = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        assert status == 0, f"attempt {attempt}: CONTAIN_STATUS {status:#x} after the release"
        errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        assert not errors & rc.err_bit("dll_protocol"), f"attempt {attempt}: ERR_STATUS {errors:#x} logs a DLL " \
            "protocol error"
        await harness.mmio_check(port, offset=0x100 * attempt)
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        assert status & 0x7 == 0x3, f"attempt {attempt}: PORT_STATUS {status:#x} after the traffic"
        assert phy.dll.stats["nak_sent"] == 0, f"the endpoint sent {phy.dll.stats['nak_sent']} Naks"
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    phy.disable_delay = 0
    await harness.finish(allow_strays=True)


@cocotb.test()
async def test_contain_with_writes_on_m_axi(dut):
    """Three inbound writes wait for B on m_axi and a fourth ends just after a software trigger. The
    three complete, the fourth is never written, and the restarted posted credits start from the
    advertised values with no overflow."""
    harness = await start(dut)
    watch_master(harness)
    port = 0
    mem = harness.env.mem
    await harness.set_mps_mrrs(port, mps_code=harness.params.mps_code_supported)

    for attempt in range(3):
        # the PHY takes the link down only after the late write has ended
        harness.phy(port).disable_delay = harness.rng.randint(24, 120)
        base = HOST_BASE + 0x10000 * attempt
        mem.write(base, bytes(0x1000))
        hold_b(harness)
        begin = now_ns()
        early = [(base + 0x100 * index, harness.rng.randbytes(256)) for index in range(3)]
        for address, data in early:
            harness.send_tlp(port, write_tlp(harness, port, address, data))
        while len(mem.entries("W")) < len([e for e in mem.entries("W") if e.time < begin]) + 24:
            await RisingEdge(dut.aclk_i)

        # APB write time, so the trigger lands 8 to 12 link cycles before the late write's last beat
        started = now_ns()
        await harness.apb_write(rm.port_reg(port, CONTAIN_CTRL), harness.model.apb.value(rm.port_reg(port,
                                                                                                   CONTAIN_CTRL)))
        apb_ns = now_ns() - started
        late_address = base + 0x800
        late = write_tlp(harness, port, late_address, harness.rng.randbytes(400))
        harness.send_tlp(port, late)
        while True:
            record = received(harness, port, late)
            if record is not None and record.t_first is not None:
                break
            await RisingEdge(dut.link_clk_i)
        beats = (3 + 100 + 2 + 3) // 4
        last = record.t_first + (beats - 1) * LINK_NS
        lead = harness.rng.randint(8, 12) * LINK_NS
        wait = last - lead - apb_ns - now_ns()
        if wait > 0:
            await Timer(round(wait, 3), "ns")
        trigger = await harness.software_trigger(port, "software, writes on m_axi")
        ended = await wait_received(harness, port, late)
        harness.log.info("attempt %d: late write's last beat %.1f link cycles after the trigger", attempt,
                         (ended - trigger.time) / LINK_NS)
        assert ended > trigger.time, "the late write ended before the trigger"
        for address, _ in early:
            aw = [e for e in write_bursts(harness, port, begin) if e.addr == address]
            assert aw and aw[0].time < trigger.time, f"the write to {address:#x} was not on m_axi at the trigger"

        # B comes back while the port is contained or after the release
        give = cocotb.start_soon(give_b_at(harness, trigger.time + harness.rng.randint(10, 2000)))
        await wait_link_fall(harness, port)
        while now_ns() < trigger.time + 300 * HOST_NS:
            await RisingEdge(dut.aclk_i)
        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        await give
        await wait_data_link(harness, port)
        await mem_quiet(harness)
        harness.log.info("B at %s", [round(e.time) for e in mem.entries("B") if e.time >= begin])

        for address, data in early:
            assert bytes(mem.read(address, 256)) == data, f"attempt {attempt}: write on m_axi at {address:#x} " \
                "did not complete"
        assert not [e for e in write_bursts(harness, port, begin) if late_address <= e.addr < late_address + 400], \
            f"attempt {attempt}: the write that ended after the trigger was issued on m_axi"
        assert bytes(mem.read(late_address, 400)) == bytes(400), "the write after the trigger reached memory"

        # credits from the advertised values: the endpoint fills the queue while B is held
        available = posted_available(harness, port)
        assert available == ADVERTISED_POSTED, f"attempt {attempt}: endpoint holds {available} posted credits " \
            f"after the restart, the port advertises {ADVERTISED_POSTED}"
        watch = cocotb.start_soon(watch_credits(harness, port))
        hold_b(harness)
        follow = base + 0x1000
        payloads = [(follow + 0x100 * index, harness.rng.randbytes(256)) for index in range(40)]
        for address, data in payloads:
            harness.send_tlp(port, write_tlp(harness, port, address, data))
        await Timer(3, "us")
        give_b(harness)
        deadline = now_ns() + 40_000
        while any(bytes(mem.read(address, 256)) != data for address, data in payloads):
            assert now_ns() < deadline, f"attempt {attempt}: writes after the release did not reach memory"
            await Timer(100, "ns")
        await mem_quiet(harness)
        deadline = now_ns() + 20_000
        while posted_available(harness, port) != ADVERTISED_POSTED and now_ns() < deadline:
            await Timer(200, "ns")
        watch.cancel()
        available = posted_available(harness, port)
        assert available == ADVERTISED_POSTED, f"attempt {attempt}: endpoint holds {available} posted credits " \
            f"once every write retired, the port advertises {ADVERTISED_POSTED}"
        errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        assert not errors & (rc.err_bit("receiver_overflow") | rc.err_bit("flow_control_protocol")), \
            f"attempt {attempt}: ERR_STATUS {errors:#x}"
        status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
        assert status & 0x7 == 0x3, f"attempt {attempt}: PORT_STATUS {status:#x} after the writes"
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
        await harness.sync()

    # triggers at random moments of a write stream, so some writes are taken just before a trigger
    for attempt in range(4):
        harness.phy(port).disable_delay = harness.rng.randint(0, 60)
        mem.write_latency = harness.rng.randint(50, 300)
        base = HOST_BASE + 0x80000 + 0x10000 * attempt
        stream = cocotb.start_soon(write_stream(harness, port, base))
        await Timer(harness.rng.randint(300, 1500), "ns")
        trigger = await harness.software_trigger(port, "software, write stream")
        await wait_link_fall(harness, port)
        stream.cancel()
        while now_ns() < trigger.time + 300 * HOST_NS:
            await RisingEdge(dut.aclk_i)
        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        await wait_data_link(harness, port)
        await mem_quiet(harness)
        harness.log.info("stream attempt %d: B latency %d host cycles", attempt, mem.write_latency)
        await inbound_after_release(harness, port, 40, base + 0x8000, size=256)
        await mem_quiet(harness)
        errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        assert not errors & (rc.err_bit("receiver_overflow") | rc.err_bit("flow_control_protocol")), \
            f"stream attempt {attempt}: ERR_STATUS {errors:#x}"
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
        await harness.sync()
    mem.write_latency = 20
    harness.phy(port).disable_delay = 0
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


async def write_stream(harness, port, base):
    index = 0
    while True:
        harness.send_tlp(port, write_tlp(harness, port, base + 0x100 * (index % 64), harness.rng.randbytes(256)))
        index += 1
        await Timer(harness.rng.randint(20, 80), "ns")


async def give_b_at(harness, time):
    if time > now_ns():
        await Timer(round(time - now_ns(), 3), "ns")
    harness.log.info("B released at %.1f ns", now_ns())
    give_b(harness)


async def watch_credits(harness, port):
    while True:
        header, data = posted_available(harness, port)
        assert header <= ADVERTISED_POSTED[0] and data <= ADVERTISED_POSTED[1], \
            f"port {port} granted {header} posted header and {data} data credits, more than it advertises"
        await Timer(10, "ns")


@cocotb.test()
async def test_quick_release_discards_waiting_writes(dut):
    """Inbound writes wait for a slow WREADY at a software trigger, and the port is released as soon as
    the link is down. Only the writes already issued on m_axi at the trigger reach memory."""
    harness = await start(dut)
    watch_master(harness)
    port = 0
    mem = harness.env.mem
    mem.set_backpressure(w=0.95)
    for attempt in range(3):
        base = HOST_BASE + 0x10000 * attempt
        mem.write(base, bytes(0x1000))
        begin = now_ns()
        writes = []
        for index in range(12):
            address = base + 0x100 * index
            data = harness.rng.randbytes(64)
            tlp = write_tlp(harness, port, address, data)
            harness.send_tlp(port, tlp)
            writes.append((address, data, tlp))
        pick = harness.rng.randint(2, 7)
        await wait_received(harness, port, writes[pick][2])
        for _ in range(harness.rng.randint(5, 34)):
            await RisingEdge(dut.aclk_i)
        trigger = await harness.software_trigger(port, "software, quick release")
        await wait_link_fall(harness, port)
        for _ in range(harness.rng.randint(2, 12)):
            await RisingEdge(dut.aclk_i)
        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        await harness.apb_write(rm.port_reg(port, PORT_CTRL), PORT_CTRL_ENABLE | PORT_CTRL_PERST_RELEASE)
        released = now_ns()
        await wait_data_link(harness, port)
        await mem_quiet(harness)

        # a burst the register has not yet stopped is allowed these few cycles after the trigger
        issued_by = trigger.time + 8 * HOST_NS
        waiting = 0
        for address, data, tlp in writes:
            bursts = [e for e in write_bursts(harness, port, begin) if e.addr == address]
            record = received(harness, port, tlp)
            if bursts and bursts[0].time <= issued_by:
                assert bytes(mem.read(address, 64)) == data, f"attempt {attempt}: write to {address:#x} issued " \
                    "before the trigger did not complete"
                continue
            if record is not None and record.t_last is not None and record.t_last < trigger.time:
                waiting += 1
            assert not bursts, f"attempt {attempt}: write to {address:#x} issued on m_axi at {bursts[0].time:.1f} " \
                f"ns, {(bursts[0].time - trigger.time) / HOST_NS:.0f} host cycles after the trigger and " \
                f"{(bursts[0].time - released) / HOST_NS:.0f} after the release"
            assert bytes(mem.read(address, 64)) == bytes(64), f"attempt {attempt}: write to {address:#x} not " \
                "issued at the trigger reached memory"
        harness.log.info("attempt %d: %d writes waited at the trigger, release %.0f ns after it", attempt, waiting,
                         released - trigger.time)
        await harness.sync()
    mem.set_backpressure()
    await inbound_after_release(harness, port, 8, HOST_BASE + 0x40000)
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


@cocotb.test()
async def test_release_while_b_owed(dut):
    """Inbound writes wait a fixed time for B at a software trigger and the port is released as soon
    as the link is down. The partner finishes flow control initialisation first and the data link
    must still become active."""
    harness = await start(dut)
    watch_master(harness)
    port = 0
    mem = harness.env.mem
    phy = harness.phy(port)

    # the endpoint repeats its InitFC rounds rarely, so it finishes as soon as it sees the port's InitFC2
    phy.dll.init_fc_interval = 2000
    for attempt in range(6):
        mem.write_latency = harness.rng.randint(76, 200)

        # a link that trains fast comes back while the B are still owed
        phy.train_cycles = harness.rng.randint(20, 120)
        base = HOST_BASE + 0x10000 * attempt
        begin = now_ns()
        for index in range(3):
            harness.send_tlp(port, write_tlp(harness, port, base + 0x100 * index, harness.rng.randbytes(64)))
        while len(write_bursts(harness, port, begin)) < 3:
            await RisingEdge(dut.aclk_i)
        await RisingEdge(dut.aclk_i)
        trigger = await harness.software_trigger(port, "software, B owed")
        owed = mem.outstanding_writes
        await wait_link_fall(harness, port)
        await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
        released = now_ns()
        await wait_data_link(harness, port)
        harness.log.info("attempt %d: B after %d host cycles, training %d link cycles, %d owed at the trigger, data "
                         "link active %.0f ns after the release", attempt, mem.write_latency, phy.train_cycles, owed,
                         now_ns() - released)
        assert owed, f"attempt {attempt}: no B was owed at the trigger"
        await mem_quiet(harness)
        await harness.sync()
    mem.write_latency = 20
    phy.train_cycles = 200
    await inbound_after_release(harness, port, 8, HOST_BASE + 0x40000)
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)
