from collections import defaultdict

import cocotb
from cocotb.triggers import RisingEdge, Timer

import ref_contain as rc
import ref_model as rm
from ref_inbound import BEAT_BYTES, enabled_bytes
from scoreboard import now_ns
from tb_contain_common import CONTAIN_CTRL, CONTAIN_STATUS, ERR_STATUS, PORT_STATUS, start
from tb_contain_release import (ADVERTISED_POSTED, HOST_NS, LINK_NS, give_b, hold_b, inbound_after_release,
                                mem_quiet, posted_available, received, wait_data_link, wait_link_fall,
                                wait_received, watch_master, write_tlp)

BASE = 0x4000_0000
STRIDE = 0x4000

# three 256-byte writes back to back, then the 400-byte write whose last beat the sweep is placed on
LAYOUT = [(0x000, 256), (0x200, 256), (0x400, 256), (0x1000, 400)]
OFFSETS = range(-14, 8)
PHASES_NS = (0.0, 0.5, 1.0, 1.5)

# host cycles from a burst's last W to its B: the stated 30 first, then shorter ones that bring the B of
# the earlier writes back while a later write is still being handed to the AXI master
B_LATENCIES = (30, 4)

# a burst the register has not yet stopped is allowed these few cycles after the trigger
ISSUE_SLACK = 8


def tlp_beats(tlp):
    dwords = (3 if tlp.address < 1 << 32 else 4) + tlp.length
    return (dwords + 2 + 3) // 4


def write_bursts(harness):
    """Every write burst on m_axi as [AW, W beats, B], W beats in AW order and B in order per ID."""
    events = harness.master.events
    bursts = [[aw, [], None] for aw in events["aw"]]
    beats = iter(events["w"])
    for burst in bursts:
        for _ in range(burst[0].len + 1):
            beat = next(beats, None)
            if beat is None:
                break
            burst[1].append(beat)
    waiting = defaultdict(list)
    for burst in bursts:
        waiting[burst[0].id].append(burst)
    for b in events["b"]:
        pending = [burst for burst in waiting[b.id] if burst[2] is None]
        if pending:
            pending[0][2] = b
    return bursts


def check_point(harness, port, label, tlps, begin, trigger):
    """Per burst: one issued before the trigger completes whole with the TLP's bytes, nothing is issued
    later, and bytes of bursts never issued stay untouched in memory."""
    mem = harness.env.mem
    issued_by = trigger.time + ISSUE_SLACK * HOST_NS
    bursts = [burst for burst in write_bursts(harness) if burst[0].id == port and burst[0].time >= begin]
    problems = []
    for number, tlp in enumerate(tlps):
        wanted = enabled_bytes(tlp)
        words = sorted({address & ~(BEAT_BYTES - 1) for address in wanted})
        mine = [burst for burst in bursts if words[0] <= burst[0].addr <= words[-1]]
        covered = set()
        name = f"{label}: MWr {number + 1} to {tlp.address:#x} ({len(wanted)} bytes)"
        for aw, beats, b in mine:
            where = f"burst at {aw.addr:#x}, {aw.len + 1} beats, AW at {aw.time:.1f} ns"
            if aw.time > issued_by:
                problems.append(f"{name}: {where} issued {(aw.time - trigger.time) / HOST_NS:.0f} host cycles "
                                f"after the trigger, expected it discarded")
            if len(beats) != aw.len + 1:
                problems.append(f"{name}: {where} has {len(beats)} W beats")
                continue
            for index, beat in enumerate(beats):
                word = aw.addr + BEAT_BYTES * index
                covered.add(word)
                strobe = sum(1 << lane for lane in range(BEAT_BYTES) if word + lane in wanted)
                if beat.strb != strobe:
                    problems.append(f"{name}: {where}, beat at {word:#x} WSTRB {beat.strb:#010x}, expected "
                                    f"{strobe:#010x}")
                    break
                bad = [lane for lane in range(BEAT_BYTES) if strobe >> lane & 1
                       and beat.data[lane] != wanted[word + lane]]
                if bad:
                    problems.append(f"{name}: {where}, byte {word + bad[0]:#x} written "
                                    f"{beat.data[bad[0]]:#04x}, expected {wanted[word + bad[0]]:#04x}")
                    break
            if b is None:
                problems.append(f"{name}: {where} never got its B")
        if number < 2 and covered != set(words):
            missing = sorted(set(words) - covered)
            problems.append(f"{name}: on m_axi before the trigger, expected every burst to complete, "
                            f"{len(missing)} beats from {missing[0]:#x} never written")
        for address, value in wanted.items():
            word = address & ~(BEAT_BYTES - 1)
            seen = bytes(mem.read(address, 1))[0]
            expected = value if word in covered else 0
            if seen != expected:
                state = "written" if word in covered else "never issued"
                problems.append(f"{name}: memory at {address:#x} ({state}) holds {seen:#04x}, expected "
                                f"{expected:#04x}")
                break
    assert not problems, "\n  ".join([f"{len(problems)} problems:"] + problems[:12])


async def apb_time(harness, port):
    """Duration of one APB write, taken with a write of CONTAIN_CTRL that leaves it as it is."""
    address = rm.port_reg(port, CONTAIN_CTRL)
    started = now_ns()
    await harness.apb_write(address, harness.model.apb.value(address))
    return now_ns() - started


async def wait_started(harness, port, tlp, timeout_ns=20_000):
    deadline = now_ns() + timeout_ns
    while True:
        record = received(harness, port, tlp)
        if record is not None and record.t_first is not None:
            return record
        assert now_ns() < deadline, f"port {port}: the endpoint never started the MWr to {tlp.address:#x}"
        await RisingEdge(harness.dut.link_clk_i)


async def sweep_point(harness, port, index, offset, shift, release_after):
    """One point: the four writes, the trigger placed offset link cycles (plus shift ns) from the last
    beat of the 400-byte write, the release, the data link back and the checks. Returns the trigger's
    place measured from that last beat, in link cycles."""
    dut = harness.dut
    base = BASE + STRIDE * index
    label = f"point {index} (offset {offset:+d}, shift {shift} ns, B after {harness.env.mem.write_latency} cycles)"
    harness.phy(port).disable_delay = harness.rng.randint(24, 60)
    apb_ns = await apb_time(harness, port)
    begin = now_ns()
    tlps = [write_tlp(harness, port, base + place, harness.rng.randbytes(size)) for place, size in LAYOUT]
    for tlp in tlps:
        harness.send_tlp(port, tlp)
    record = await wait_started(harness, port, tlps[-1])
    last_beat = record.t_first + (tlp_beats(tlps[-1]) - 1) * LINK_NS
    wait = last_beat + offset * LINK_NS + shift - apb_ns - now_ns()
    if wait > 0:
        await Timer(round(wait * 1000), "ps")
    harness.log.info("%s: trigger", label)
    trigger = await harness.software_trigger(port, f"software, {label}")
    ended = await wait_received(harness, port, tlps[-1])
    place = (trigger.time - ended) / LINK_NS

    await wait_link_fall(harness, port)
    if release_after:
        while now_ns() < trigger.time + release_after * HOST_NS:
            await RisingEdge(dut.aclk_i)
    await harness.apb_write(rm.port_reg(port, CONTAIN_STATUS), 0xff)
    released = now_ns()
    await wait_data_link(harness, port)
    await mem_quiet(harness)
    harness.log.info("%s: trigger %.1f link cycles from the last beat, release %.0f host cycles after it, data "
                     "link active %.0f ns later", label, place, (released - trigger.time) / HOST_NS,
                     now_ns() - released)
    check_point(harness, port, label, tlps, begin, trigger)

    # the port forwards new writes once the data link is back
    await inbound_after_release(harness, port, 2, base + 0x2000)
    await mem_quiet(harness)
    status = await harness.apb_read(rm.port_reg(port, PORT_STATUS))
    assert status & 0x7 == 0x3, f"{label}: PORT_STATUS {status:#x} after the new writes, expected link up, " \
        "data link active and not contained"
    errors = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
    assert not errors & (rc.err_bit("receiver_overflow") | rc.err_bit("flow_control_protocol")), \
        f"{label}: ERR_STATUS {errors:#x} logs a receiver overflow or flow control protocol error"
    await harness.sync()
    return place


async def watchdog(limit_ns):
    await Timer(limit_ns, "ns")
    raise AssertionError(f"watchdog: sweep still running after {limit_ns} ns")


async def sweep(dut, release_after):
    harness = await start(dut)
    points = len(B_LATENCIES) * len(PHASES_NS) * len(OFFSETS)
    harness._dog.cancel()
    harness._dog = cocotb.start_soon(watchdog(points * 2500 + 100_000))
    watch_master(harness)
    port = 0
    mem = harness.env.mem
    await harness.set_mps_mrrs(port, mps_code=harness.params.mps_code_supported)

    # a short training keeps the many restarts of the sweep within the case's time
    harness.phy(port).train_cycles = 60
    places = []
    index = 0
    for latency in B_LATENCIES:
        mem.write_latency = latency
        for shift in PHASES_NS:
            for offset in OFFSETS:
                places.append(await sweep_point(harness, port, index, offset, shift, release_after))
                index += 1
    harness.log.info("trigger places from the last beat, link cycles: %s", sorted(round(p, 1) for p in places))
    assert min(places) <= OFFSETS[0] + 1 and max(places) >= OFFSETS[-1] - 1, \
        f"the triggers landed from {min(places):.1f} to {max(places):.1f} link cycles of the last beat, the " \
        f"sweep must reach {OFFSETS[0]} to {OFFSETS[-1]}"

    # posted credits come back whole once every write has retired
    hold_b(harness)
    payloads = [(BASE + STRIDE * index + 0x100 * n, harness.rng.randbytes(256)) for n in range(32)]
    for address, data in payloads:
        harness.send_tlp(port, write_tlp(harness, port, address, data))
    await Timer(2, "us")
    give_b(harness)
    deadline = now_ns() + 40_000
    while any(bytes(mem.read(address, 256)) != data for address, data in payloads):
        assert now_ns() < deadline, "writes after the sweep did not reach memory"
        await Timer(100, "ns")
    await mem_quiet(harness)
    deadline = now_ns() + 20_000
    while posted_available(harness, port) != ADVERTISED_POSTED and now_ns() < deadline:
        await Timer(200, "ns")
    available = posted_available(harness, port)
    assert available == ADVERTISED_POSTED, f"endpoint holds {available} posted credits once every write " \
        f"retired, the port advertises {ADVERTISED_POSTED}"
    harness.phy(port).disable_delay = 0
    harness.phy(port).train_cycles = 200
    mem.write_latency = 20
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


@cocotb.test()
async def test_trigger_while_payload_handed_over(dut):
    """Three 256-byte writes and a 400-byte write arrive back to back with B 30 host cycles after each
    burst, and a software trigger is swept over the link cycles from 14 before to 6 after the last beat
    of the 400-byte write, at four phases, with the release as soon as the link is down. Bursts issued
    before the trigger complete whole, nothing is issued after it, and new writes are forwarded after
    the release."""
    await sweep(dut, release_after=0)


@cocotb.test()
async def test_trigger_while_payload_handed_over_late_release(dut):
    """The same sweep with the release 300 host cycles after each trigger."""
    await sweep(dut, release_after=300)
