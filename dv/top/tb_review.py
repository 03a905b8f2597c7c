import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.dllp import DllpType
from cocotbext.pcie.core.tlp import Tlp, TlpType

import ref_contain as rc
import ref_model as rm
from phy import (HDR_MOD, MSG_PM_AS_NAK, MSG_PME_TO_ACK, MSG_PME_TURN_OFF, MSG_TYPES, ROUTE_LOCAL, SEQ_MOD, OnxTlp,
                 tlp_class)
from ref_pm import ASPM_NAK_HOLD_OFF, LINK_NS, PmModel
from scoreboard import now_ns, request_bytes
from tb_common import Harness
from tb_contain_common import CreditHold, split_completions
from tb_contain_common import start as contain_start
from tb_pm_common import PinLog, configure_pm, link_clock, pm_trace, wait_until

OKAY = AxiResp.OKAY
SLVERR = AxiResp.SLVERR
PME_STATUS = 0x070
PME_CTRL = 0x074
CONTAIN_STATUS = 0x008
CLEARANCE_LIMIT = 512
LIVE_TIMEOUT_US = 30
CPL_TIMEOUT = 0x010
CRS_CTRL = 0x014
ERR_STATUS = 0x030
ERR_COUNT = 0x058
ERR_LOG_CODE = 0x038
MESSAGE_NAMES = {MSG_PME_TURN_OFF: "PME_Turn_Off", MSG_PM_AS_NAK: "PM_Active_State_Nak",
                 MSG_PME_TO_ACK: "PME_TO_Ack"}
# link cycles the transmit path stays held once the ASPM L1 request is on phy_rx, and the wait for the
# Nak after the release, which together stay inside the hold-off that follows a Nak
NAK_OWED_CYCLES = 256
NAK_WAIT_CYCLES = 1500
TURN_OFF_BOUND_CYCLES = 128
REPLAY_TIMEOUT = 0x01c
# the replay buffer is filled to three quarters by writes of FILL_WRITE_BYTES, then by one-dword writes
# until one waits SENT_WAIT_CYCLES for room
FILL_BASE = 0x1000
FILL_WRITE_BYTES = 256
SMALL_BASE = 0x4000
SMALL_STRIDE = 64
SMALL_FOOTPRINT_MIN = 16
SENT_WAIT_CYCLES = 1000
READ_BASE = 0xc000
READ_STRIDE = 64
READS_BEHIND_MAX = 3
WRITE_ID = 0x10
READ_ID = 0x40
STREAM_LEAD_US = 2
STREAM_CAP_US = 20
STREAM_STOP_US = 40


def is_turn_off(record):
    return record.tlp.is_message() and record.tlp.msg_code == MSG_PME_TURN_OFF


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_pme_turn_off_behind_withheld_credits(dut):
    """The endpoint withholds posted credits for 10,000 link cycles with MMIO writes queued, and software
    requests PME_Turn_Off meanwhile. Every write whose B came before the request reaches the endpoint
    before PME_Turn_Off."""
    harness = Harness(dut)
    await harness.start()
    port = harness.ports[0]
    phy = harness.phy(port)
    axi, size, bar = await harness.target(port)
    pcie = dict((index, base) for index, base, _, _ in harness.bars(port))[bar]
    region = harness.region(port, bar)

    # more writes than the endpoint has posted header credits
    hold = CreditHold(harness, port, "P")
    count = 96
    length = 64
    payloads = [harness.rng.randbytes(length) for _ in range(count)]
    done = {}

    async def write(index):
        result = await harness.write(axi + index * length, payloads[index], awid=index % 8)
        done[index] = (now_ns(), result.resp)

    tasks = [cocotb.start_soon(write(index)) for index in range(count)]
    await wait_until(lambda: len(hold.held) >= 1, link_clock(harness), 20000, "first write withheld")
    settled = -1
    while settled != len(done):
        settled = len(done)
        await Timer(2, "us")
    queued = sorted(index for index, (_, resp) in done.items() if resp == OKAY)
    assert len(queued) > len(hold.held), \
        f"only {len(queued)} writes answered and {len(hold.held)} withheld: none is waiting for credits"

    # the request, then credits withheld for well over the drain time
    messages = len(phy.tx_log)
    requested = now_ns()
    await harness.apb_write(rm.port_reg(port, PME_CTRL), 0x1)
    await harness.env.cycles_link(10000)
    early = [record for record in phy.tx_log[messages:] if is_turn_off(record)]
    harness.log.info("%d writes queued before the request, %d withheld, PME_Turn_Off on the link while "
                     "withheld: %s", len(queued), len(hold.held), bool(early))
    hold.release()

    for task in tasks:
        await task
    await wait_until(lambda: any(is_turn_off(record) for record in phy.tx_log[messages:]), link_clock(harness),
                     40000, f"PME_Turn_Off on the link\n  {pm_trace(phy)}")
    await Timer(2, "us")

    # link order
    writes = {}
    turn_off = None
    for position, record in enumerate(phy.tx_log):
        tlp = record.tlp
        if tlp.fmt_type in rm.MEM_WRITE_TYPES and pcie <= tlp.address < pcie + count * length:
            writes.setdefault((tlp.address - pcie) // length, position)
        elif is_turn_off(record) and turn_off is None and position >= messages:
            turn_off = position
    assert turn_off is not None
    late = [index for index in queued if writes.get(index, len(phy.tx_log)) > turn_off]
    assert not late, (f"{len(late)} of {len(queued)} posted writes queued before PME_Turn_Off was requested "
                      f"at {requested:.0f} ns reached the endpoint after it (first write {late[0]}, "
                      f"PME_Turn_Off at {phy.tx_log[turn_off].t_last:.0f} ns)")

    # data and state
    for index, payload in enumerate(payloads):
        assert bytes(region[index * length:(index + 1) * length]) == payload, f"write {index} data"
    assert all(resp == OKAY for _, resp in done.values())
    contained = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
    assert contained == 0, f"CONTAIN_STATUS {contained:#x}"
    await poll_to_ack(harness, port)
    await harness.finish(allow_strays=True)


async def poll_to_ack(harness, port, cycles=4000):
    for _ in range(cycles // 16):
        if await harness.apb_read(rm.port_reg(port, PME_STATUS)) & 2:
            await harness.apb_write(rm.port_reg(port, PME_STATUS), 0x7)
            return
        await harness.host_cycles(16)
    raise AssertionError(f"port {port} PME_STATUS.TO_ACK not set after PME_Turn_Off")


def bar_base(harness, port, bar):
    return dict((index, base) for index, base, _, _ in harness.bars(port))[bar]


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_completion_flood_late_and_crs(dut):
    """An inbound write waits for its B while the endpoint answers with a stream of late completions for
    timed-out reads, configuration retries and the completions of live reads, more than the completion
    clearance holds. Completions over the limit are dropped and logged as unexpected, their requests end by
    completion timeout, and every other load returns its own data."""
    harness = Harness(dut)
    await harness.start()
    port = 0
    await harness.set_ten_bit_tags(port, True)
    address, size, bar = await harness.target(port)
    region = harness.region(port, bar)
    pcie = bar_base(harness, port, bar)
    completer = harness.ep_id(port)
    phy = harness.phy(port)
    mem = harness.env.mem

    # reads that time out, their requests kept for late answers
    await harness.set_port_reg(port, CPL_TIMEOUT, 1)
    held = harness.intercept(port, lambda tlp: tlp.fmt_type in rm.MEM_READ_TYPES)
    stale_reads = 80
    for first in range(0, stale_reads, 16):
        batch = [cocotb.start_soon(harness.read(address + 0x200 * index, 512, arid=index % 64))
                 for index in range(first, first + 16)]
        for task in batch:
            result = await task
            assert (result.resp, bytes(result.data)) == (SLVERR, b"\xff" * 512), "timed-out read"
    held.stop()
    stale = list(held)
    assert len(stale) == stale_reads
    await harness.set_port_reg(port, CPL_TIMEOUT, LIVE_TIMEOUT_US)
    await harness.set_port_reg(port, ERR_STATUS, 0xffffffff)

    # an inbound write whose B is held, so every later completion waits for clearance
    mem.b.set_pause_generator(itertools.repeat(1))
    write = Tlp()
    write.fmt_type = TlpType.MEM_WRITE
    write.requester_id = completer
    write.address = 0x0010_0000
    write.first_be = 0xf
    write.last_be = 0xf
    write.set_data(harness.rng.randbytes(64))
    harness.send_tlp(port, write)
    await Timer(2, "us")
    assert mem.entries("AW"), "the inbound write never reached m_axi"
    written = [position for position, record in enumerate(phy.rx_log) if record.tlp.fmt_type == TlpType.MEM_WRITE]
    flood_start = written[-1] + 1

    # configuration reads answered with CRS every time
    limit = 15
    await harness.set_port_reg(port, CRS_CTRL, limit)
    retried = {}

    def crs(tlp):
        register = tlp.address & 0xffc
        retried[register] = retried.get(register, 0) + 1
        return Tlp.create_crs_completion_for_tlp(tlp, completer)

    retries = harness.intercept(port, lambda tlp: tlp.fmt_type == TlpType.CFG_READ_0, respond=crs)
    secondary = harness.model.cfg[port].secondary_bus
    registers = (0x08, 0x0c, 0x2c, 0x3c)
    configs = [(register, cocotb.start_soon(harness.cfg_read(harness.ecam(secondary, 0, 0, register))))
               for register in registers]

    # live reads before and after the late completions
    live = []

    def live_reads(first, count):
        for index in range(first, first + count):
            place = 0xc000 + 0x100 * index
            live.append((place, cocotb.start_soon(harness.read(address + place, 256, arid=0x80 + index))))

    live_reads(0, 8)
    await Timer(1, "us")
    late = 0
    for request in stale:
        for cpl in split_completions(request, completer, region, pcie):
            harness.send_tlp(port, cpl)
            late += 1
    live_reads(8, 8)
    await wait_until(lambda: not phy.dll.tx_queue and phy.dll.idle(), link_clock(harness), 100_000,
                     "the completion flood sent")
    await Timer(4, "us")
    status = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
    contained = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
    assert not status & rc.err_bit("receiver_overflow"), f"ERR_STATUS {status:#x} reports a receiver overflow"
    assert status & rc.err_bit("unexpected_completion"), f"ERR_STATUS {status:#x} lacks unexpected completion"
    assert contained == 0, f"CONTAIN_STATUS {contained:#x} during the completion flood"

    # the completions behind the write, in arrival order: the first CLEARANCE_LIMIT wait, the rest are dropped
    released = now_ns()
    waiting = [record for record in phy.rx_log[flood_start:]
               if record.tlp.is_completion() and record.t_last is not None and record.t_last < released]
    dropped = {id(record.tlp) for record in waiting[CLEARANCE_LIMIT:]}
    harness.sb.over_clearance_limit(port, [record.seq for record in waiting[CLEARANCE_LIMIT:]],
                                    phy.rx_log[flood_start].t_first - 4.0)
    harness.log.info("%d late completions, %d configuration retries, %d live reads: %d completions behind the "
                     "inbound write, %d over the limit", late, sum(retried.values()), len(live), len(waiting),
                     len(dropped))
    assert dropped, f"only {len(waiting)} completions waited, the flood did not reach the limit"

    # the write retires and every load is answered
    mem.b.set_pause_generator(None)
    mem.b.pause = False
    answers = {SLVERR: 0, OKAY: 0}
    for place, task in live:
        result = await task
        requests = [record for record in phy.tx_log if record.tlp.fmt_type in rm.MEM_READ_TYPES
                    and record.tlp.address == pcie + place]
        assert len(requests) == 1, f"live read at {place:#x} sent as {len(requests)} requests"
        tag = requests[0].tlp.tag
        own = [record for record in waiting if record.tlp.tag == tag and record.t_first > requests[0].t_last]
        lost = any(id(record.tlp) in dropped for record in own)
        answers[result.resp] = answers.get(result.resp, 0) + 1
        if lost:
            assert (result.resp, bytes(result.data)) == (SLVERR, b"\xff" * 256), \
                f"live read at {place:#x} with a completion over the limit answered {result.resp}"
        else:
            assert (result.resp, bytes(result.data)) == (OKAY, bytes(region[place:place + 256])), \
                f"live read at {place:#x} with its completions waiting answered {result.resp} or other data"
    for register, task in configs:
        value, resp = await task
        expected = OKAY if retried.get(register, 0) == limit + 1 else SLVERR
        assert (value, resp) == (0xffffffff, expected), \
            f"configuration read of {register:#x} after {retried.get(register, 0)} CRS: {value:#x} {resp}"
    retries.stop()
    harness.log.info("live reads: %d with data, %d by completion timeout", answers[OKAY], answers[SLVERR])
    assert answers[OKAY], "no live read kept its data"
    await check_mmio(harness, port, address, region)
    await harness.finish(allow_strays=True)


async def check_mmio(harness, port, address, region, offset=0x800, length=256):
    payload = harness.rng.randbytes(length)
    assert (await harness.write(address + offset, payload)).resp == OKAY
    result = await harness.read(address + offset, length)
    assert (result.resp, bytes(result.data)) == (OKAY, payload), f"port {port} MMIO read back"
    assert bytes(region[offset:offset + length]) == payload


def host_write(harness, port, address, data):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE
    tlp.requester_id = harness.ep_id(port)
    tlp.address = address
    tlp.first_be = 0xf
    tlp.last_be = 0xf
    tlp.set_data(data)
    return OnxTlp(tlp)


def naks_sent(phy, after):
    return [time for time, direction, dllp in phy.dllp_log
            if direction == "tx" and dllp.type.name == "NAK" and time >= after]


async def link_quiet(harness, port):
    phy = harness.phy(port)
    await wait_until(lambda: not phy.rx_pending and not phy.rx_beats and phy.dll.idle(), link_clock(harness),
                     20000, "endpoint transmitter idle")


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def test_rx_nullified_then_good(dut):
    """The endpoint sends a nullified TLP and then the same sequence number as a good TLP, later a TLP
    with a framing error and a nullified TLP whose inverted LCRC is wrong. Only the last two are Naked,
    only the last is logged, and every write lands exactly once with its own data."""
    harness = Harness(dut)
    await harness.start()
    port = 0
    phy = harness.phy(port)
    mem = harness.env.mem
    stats = phy.dll.stats
    await harness.set_port_reg(port, ERR_STATUS, 0xffffffff)
    await harness.set_port_reg(port, ERR_COUNT, 0xffffffff)
    base = 0x0020_0000
    expected = {}

    def send(index, data):
        address = base + 0x100 * index
        expected[address] = data
        return phy.send_tlp(host_write(harness, port, address, data))

    async def landed(what):
        try:
            await link_quiet(harness, port)
            await wait_until(lambda: all(mem.read(a, len(d)) == d for a, d in expected.items()),
                             harness.dut.aclk_i, 20000, f"{what}: every write in host memory")
        except AssertionError as error:
            state = [await harness.apb_read(rm.port_reg(port, offset)) for offset in (CONTAIN_STATUS, ERR_STATUS,
                                                                                       ERR_LOG_CODE, ERR_COUNT)]
            header = [await harness.apb_read(rm.port_reg(port, 0x040 + 4 * index)) for index in range(4)]
            raise AssertionError(f"{error}: CONTAIN_STATUS {state[0]:#x}, ERR_STATUS {state[1]:#x}, ERR_LOG_CODE "
                                 f"{state[2]:#x} header {' '.join(f'{dword:08x}' for dword in header)}, ERR_COUNT "
                                 f"{state[3]:#x}, endpoint DLL {stats}") from None

    async def logged():
        status = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        counts = await harness.apb_read(rm.port_reg(port, ERR_COUNT))
        return status, counts & 0xff

    send(0, harness.rng.randbytes(64))
    await landed("first write")

    # nullified, then the same sequence number as a good TLP to the same address
    await link_quiet(harness, port)
    naks = stats["naks"]
    replays = stats["replays"]
    start = now_ns()
    junk = harness.rng.randbytes(64)
    nullified = phy.send_nullified_tlp(host_write(harness, port, base + 0x100, junk))
    good = send(1, harness.rng.randbytes(64))
    await landed("nullified then good")
    sent = [record for record in phy.rx_log if record.tlp is good]
    assert sent and sent[0].seq == nullified.seq, \
        f"stimulus: the good TLP has seq {sent[0].seq if sent else None}, the nullified one {nullified.seq}"
    await Timer(2, "us")
    assert not naks_sent(phy, start), f"Nak at {naks_sent(phy, start)} ns after a nullified TLP"
    assert (stats["naks"], stats["replays"]) == (naks, replays), "the endpoint replayed after a nullified TLP"
    status, bad = await logged()
    assert not status & rc.err_bit("bad_tlp") and bad == 0, \
        f"nullified TLP logged: ERR_STATUS {status:#x}, {bad} bad TLPs counted"

    # more traffic, then a framing error
    for index in range(2, 6):
        send(index, harness.rng.randbytes(16 * index))
    await landed("writes after the nullified TLP")
    start = now_ns()
    # alone on the link, because a TLP right behind it would arrive out of sequence, a bad TLP of its own
    phy.inject("rx", "framing", match="tlp")
    send(6, harness.rng.randbytes(128))
    await landed("framing error")
    send(7, harness.rng.randbytes(16))
    await landed("write after the framing error")
    await Timer(1, "us")
    assert naks_sent(phy, start), "no Nak after a TLP with a framing error"
    assert stats["naks"] > naks, "the endpoint saw no Nak after a framing error"
    status, bad = await logged()
    assert not status & rc.err_bit("bad_tlp") and bad == 0, \
        f"framing error logged: ERR_STATUS {status:#x}, {bad} bad TLPs counted"

    # nullified with a wrong inverted LCRC is a bad TLP
    await link_quiet(harness, port)
    start = now_ns()
    phy.send_nullified_tlp(host_write(harness, port, base + 0x900, junk), bad_lcrc=True)
    send(8, harness.rng.randbytes(64))
    await landed("bad nullified TLP")
    await Timer(1, "us")
    assert naks_sent(phy, start), "no Nak after a nullified TLP with a bad LCRC"
    status, bad = await logged()
    assert status & rc.err_bit("bad_tlp") and bad == 1, \
        f"bad nullified TLP: ERR_STATUS {status:#x}, {bad} bad TLPs counted, expected one"

    bursts = [entry for entry in mem.entries("AW") if base <= entry.addr < base + 0x1000]
    assert len(bursts) == len(expected), f"{len(bursts)} bursts written for {len(expected)} writes"
    assert mem.read(base + 0x900, 64) != junk
    await harness.finish(allow_strays=True)


def message_code(sig):
    """Message code of a TLP whose first beat is offered on phy_tx, None for any other beat."""
    if not sig["phy_tx_sop_o"] or sig["phy_tx_dllp_o"]:
        return None
    raw = sig["phy_tx_data_o"].to_bytes(16, "little")
    try:
        kind = TlpType((raw[4] >> 5, raw[4] & 0x1f))
    except ValueError:
        return None
    return raw[11] if kind in MSG_TYPES else None


def messages_sent(phy, first):
    return [record for record in phy.tx_log[first:] if record.tlp.is_message()]


def describe(records):
    return ", ".join(f"{MESSAGE_NAMES.get(r.tlp.msg_code, hex(r.tlp.msg_code))} seq {r.seq} at {r.t_first:.0f} ns"
                     for r in records) or "none"


def requests_received(phy, kind):
    return sum(1 for _, direction, dllp in phy.dllp_log if direction == "rx" and dllp.type == kind)


def tx_beat(sig):
    return tuple(sig[name] for name in ("phy_tx_data_o", "phy_tx_sop_o", "phy_tx_eop_o", "phy_tx_dllp_o",
                                        "phy_tx_last_dws_o"))


async def turn_off_with_nak_owed(harness, pm, port, hold_at):
    """One PME_Turn_Off held on phy_tx (before its first beat is taken, or after the first of its two
    beats) while the endpoint asks for ASPM L1 and the port owes PM_Active_State_Nak. Returns the problems
    found."""
    phy = harness.phy(port)
    clock = link_clock(harness)
    what = f"PME_Turn_Off held {'before its first beat' if hold_at == 'first' else 'after its first beat'}"
    first = len(phy.tx_log)
    entries = phy.l1_entries
    naks = phy.ep_pm_naks
    offered = []
    waiting = [None]
    changed = []

    def watch(sig, taken):
        beat = tx_beat(sig)
        if waiting[0] is not None and beat != waiting[0]:
            changed.append(phy.now)
        waiting[0] = None if taken else beat
        if message_code(sig) == MSG_PME_TURN_OFF:
            offered.append((phy.now, taken))
            if taken and hold_at == "second":
                phy.tx_stall_probability = 1.0

    phy.on_tx_beat.append(watch)
    if hold_at == "first":
        phy.tx_stall_probability = 1.0
    await harness.apb_write(rm.port_reg(port, PME_CTRL), 0x1)
    pm.turn_off(port)
    await wait_until(lambda: offered and (hold_at == "first" or offered[-1][1]), clock, 4000,
                     f"{what}: its first beat offered on phy_tx")
    await harness.env.cycles_link(16)
    assert not any(is_turn_off(record) for record in phy.tx_log[first:]), f"{what}: sent whole while held"

    # the request meets a TLP waiting
    assert pm.aspm_l1_response(port, tlp_waiting=True) == "nak"
    requests = requests_received(phy, DllpType.PM_ACT_ST_REQ_L1)
    phy.ep_request_l1("aspm")
    await wait_until(lambda: requests_received(phy, DllpType.PM_ACT_ST_REQ_L1) > requests, clock, 4000,
                     f"{what}: PM_Active_State_Request_L1 on phy_rx")
    await harness.env.cycles_link(NAK_OWED_CYCLES)
    phy.tx_stall_probability = 0.0
    phy.on_tx_beat.remove(watch)
    released = now_ns()
    return await answered_once(harness, port, what, first, entries, naks, released, offered, changed)


async def answered_once(harness, port, what, first, entries, naks, released, offered, changed):
    """After the release, exactly one PME_Turn_Off and one PM_Active_State_Nak from the root port, and no
    L1 entry. Returns the problems found."""
    phy = harness.phy(port)
    clock = link_clock(harness)

    # the endpoint stops asking before the hold-off ends, so a later Nak answers no new request
    try:
        await wait_until(lambda: phy.ep_pm_naks > naks, clock, NAK_WAIT_CYCLES, "PM_Active_State_Nak")
    except AssertionError:
        phy.ep_cancel_l1()
    await wait_until(lambda: any(is_turn_off(record) for record in phy.tx_log[first:]), clock, 4000,
                     f"{what}: PME_Turn_Off on phy_tx after the release\n  {pm_trace(phy)}")
    await Timer(2, "us")

    sent = messages_sent(phy, first)
    turn_offs = [record for record in sent if record.tlp.msg_code == MSG_PME_TURN_OFF]
    nak_records = [record for record in sent if record.tlp.msg_code == MSG_PM_AS_NAK]
    problems = []
    if len(turn_offs) != 1 or len(nak_records) != 1:
        problems.append(f"{what}, released at {released:.0f} ns: {len(turn_offs)} PME_Turn_Off and "
                        f"{len(nak_records)} PM_Active_State_Nak on phy_tx, expected one each ({describe(sent)})")
    codes = [record.tlp.msg_code for record in sent]
    twice = sorted({code for code in codes if codes.count(code) > 1} - {MSG_PME_TURN_OFF})
    if twice:
        problems.append(f"{what}: messages {[hex(code) for code in twice]} sent more than once")
    for record in nak_records:
        tlp = record.tlp
        if tlp.routing != ROUTE_LOCAL or tlp.requester_id != harness.model.requester_id(port):
            problems.append(f"{what}: PM_Active_State_Nak with routing {tlp.routing}, requester {tlp.requester_id}")
    if phy.ep_pm_naks - naks != len(nak_records):
        problems.append(f"{what}: the endpoint took {phy.ep_pm_naks - naks} PM_Active_State_Nak")
    if changed:
        problems.append(f"{what}: an offered beat changed before it was taken, at {changed[0]:.0f} ns")
    if phy.l1_entries != entries:
        problems.append(f"{what}: L1 entered after a request the port had to reject")
    harness.log.info("%s: offered %d times before it was taken, messages %s", what,
                     sum(1 for _, taken in offered if not taken), describe(sent))
    return problems


async def sent_within(condition, clock, cycles):
    edge = RisingEdge(clock)
    for _ in range(cycles):
        if condition():
            return True
        await edge
    return condition()


async def turn_off_with_replay_full(harness, pm, port, reads):
    """The endpoint withholds its Acks while MMIO writes fill the replay buffer and the given number of
    MMIO reads queue behind them, so a PME_Turn_Off requested then waits to be taken, and the endpoint asks
    for ASPM L1 meanwhile. Once the Acks flow exactly one PME_Turn_Off and one PM_Active_State_Nak reach
    the endpoint, every write once and in order, and every read returns its data. Returns the problems
    found."""
    phy = harness.phy(port)
    clock = link_clock(harness)
    what = f"PME_Turn_Off behind a full replay buffer and {reads} reads"
    axi, size, bar = await harness.target(port)
    pcie = bar_base(harness, port, bar)
    region = harness.region(port, bar)
    replay_bytes = harness.params.replay_bytes
    fill_count = replay_bytes * 3 // 4 // FILL_WRITE_BYTES
    small_limit = replay_bytes // SMALL_FOOTPRINT_MIN
    assert SMALL_BASE >= FILL_BASE + fill_count * FILL_WRITE_BYTES and \
        READ_BASE >= SMALL_BASE + SMALL_STRIDE * small_limit and READ_BASE + READ_STRIDE * reads <= size, \
        "stimulus: BAR too small"

    # a replay timer longer than the whole hold, so the port never replays the filler
    replay_timeout = harness.model.apb.value(rm.port_reg(port, REPLAY_TIMEOUT))
    await harness.set_port_reg(port, REPLAY_TIMEOUT, 0xffff)
    await wait_until(lambda: not phy.dll.ack_owed and not phy.rx_beats and not phy.rx_pending
                     and phy.ack_delivered_seq == (phy.wire_next_seq - 1) % SEQ_MOD, clock, 4000,
                     f"{what}: every root port TLP acknowledged before the hold")
    await harness.env.cycles_link(16)
    first = len(phy.tx_log)
    entries = phy.l1_entries
    naks = phy.ep_pm_naks
    writes = []
    loads = []
    offered = []
    waiting = [None]
    changed = []

    def watch(sig, taken):
        beat = tx_beat(sig)
        if waiting[0] is not None and beat != waiting[0]:
            changed.append(phy.now)
        waiting[0] = None if taken else beat
        if message_code(sig) == MSG_PME_TURN_OFF:
            offered.append((phy.now, taken))

    phy.on_tx_beat.append(watch)

    def write_positions(write):
        """Positions in phy.tx_log of the MWr TLPs of one write since the start, and the bytes they carry."""
        low = pcie + write["offset"]
        high = low + len(write["payload"])
        positions = []
        carried = []
        for position in range(first, len(phy.tx_log)):
            tlp = phy.tx_log[position].tlp
            if tlp.fmt_type in rm.MEM_WRITE_TYPES and low <= tlp.address < high:
                positions.append(position)
                carried += request_bytes(tlp)
        return positions, sorted(carried) == list(range(low, high))

    def start_write(offset, length):
        write = {"offset": offset, "payload": harness.rng.randbytes(length), "resp": None}
        writes.append(write)

        async def issue():
            write["resp"] = (await harness.write(axi + offset, write["payload"], awid=WRITE_ID)).resp

        write["task"] = cocotb.start_soon(issue())
        return write

    def start_read(offset, ident):
        read = {"offset": offset, "resp": None, "data": None}
        loads.append(read)

        async def issue():
            result = await harness.read(axi + offset, 4, arid=ident)
            read["resp"], read["data"] = result.resp, bytes(result.data)

        read["task"] = cocotb.start_soon(issue())

    # Acks held from here, three quarters of the replay buffer filled at once
    phy.ep_withhold_acks()
    fill = [start_write(FILL_BASE + index * FILL_WRITE_BYTES, FILL_WRITE_BYTES) for index in range(fill_count)]
    await wait_until(lambda: all(write_positions(write)[1] for write in fill), clock, 20000,
                     f"{what}: the {fill_count} writes filling three quarters of the replay buffer on phy_tx")

    # then one-dword writes, one at a time, until one is not sent for want of replay room
    stuck = None
    for index in range(small_limit):
        write = start_write(SMALL_BASE + index * SMALL_STRIDE, 4)
        if not await sent_within(lambda: write_positions(write)[1], clock, SENT_WAIT_CYCLES):
            stuck = write
            break
        await write["task"]
    assert stuck is not None, f"stimulus: {len(writes)} writes sent with Acks withheld and the replay buffer not full"
    credits = phy.dll.fc["P"]
    assert all((credit.rx_allocated - credit.rx_received) % credit.modulus for credit in credits) and \
        phy.dll.update_due["P"] is None, f"stimulus: write {len(writes) - 1} waits for posted credits, not replay room"
    await sent_within(lambda: stuck["resp"] is not None, clock, SENT_WAIT_CYCLES)

    # reads behind it, which PME_Turn_Off need not wait for
    for index in range(reads):
        start_read(READ_BASE + index * READ_STRIDE, READ_ID + index)
    await harness.env.cycles_link(SENT_WAIT_CYCLES)
    filled = now_ns()

    # the request, then the ASPM L1 request, which meets TLPs unacknowledged
    await harness.apb_write(rm.port_reg(port, PME_CTRL), 0x1)
    pm.turn_off(port)
    await harness.env.cycles_link(2 * TURN_OFF_BOUND_CYCLES)
    assert pm.aspm_l1_response(port, tlp_waiting=True, unacknowledged=True) == "nak"
    requests = requests_received(phy, DllpType.PM_ACT_ST_REQ_L1)
    phy.ep_request_l1("aspm")
    await wait_until(lambda: requests_received(phy, DllpType.PM_ACT_ST_REQ_L1) > requests, clock, 4000,
                     f"{what}: PM_Active_State_Request_L1 on phy_rx")
    await harness.env.cycles_link(NAK_OWED_CYCLES)
    early = messages_sent(phy, first) + [record for record in phy.tx_log[first:]
                                         if record.tlp.fmt_type in rm.MEM_READ_TYPES]
    assert not early and not write_positions(stuck)[0], \
        f"stimulus: the waiting write or {describe(early)} sent with the replay buffer full"
    phy.ep_withhold_acks(False)
    released = now_ns()
    problems = await answered_once(harness, port, what, first, entries, naks, released, offered, changed)
    phy.on_tx_beat.remove(watch)

    # every write sent once and in order and every read answered, each with its own data
    for request in writes + loads:
        await with_timeout(request["task"], 20, "us")
    order = []
    for write in writes:
        positions, whole = write_positions(write)
        sent_bytes = sum(len(request_bytes(phy.tx_log[position].tlp)) for position in positions)
        if not whole or sent_bytes != len(write["payload"]):
            problems.append(f"{what}: write at {write['offset']:#x} of {len(write['payload'])} bytes sent as "
                            f"{sent_bytes} bytes in {len(positions)} TLPs")
        data = bytes(region[write["offset"]:write["offset"] + len(write["payload"])])
        if write["resp"] != OKAY or data != write["payload"]:
            problems.append(f"{what}: write at {write['offset']:#x} answered {write['resp']} or other data")
        order.append(min(positions, default=None))
    if None not in order and order != sorted(order):
        problems.append(f"{what}: writes on phy_tx out of their AW order")
    wrong = [read["offset"] for read in loads
             if read["resp"] != OKAY or read["data"] != bytes(region[read["offset"]:read["offset"] + 4])]
    if wrong:
        problems.append(f"{what}: {len(wrong)} reads answered with an error or other data, the first at {wrong[0]:#x}")
    harness.log.info("%s: %d writes sent with Acks withheld, replay buffer full at %.0f ns, Acks released at "
                     "%.0f ns", what, len(writes) - 1, filled, released)
    await harness.set_port_reg(port, REPLAY_TIMEOUT, replay_timeout)
    return problems


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_turn_off_with_nak_owed(dut):
    """The PHY holds phy_tx_ready low while a PME_Turn_Off is offered, before its first beat is taken and
    again after it, and then the endpoint withholds its Acks until the replay buffer is full and the data
    link layer does not take the PME_Turn_Off offered to it. The endpoint asks for ASPM L1 meanwhile. After
    the release exactly one PME_Turn_Off and one PM_Active_State_Nak reach the endpoint each time."""
    harness = Harness(dut)
    await harness.start()
    pm = PmModel(harness.model)
    port = harness.ports[0]
    await configure_pm(harness, port, aspm=2, l1ss=0, l1_idle=32)
    await Timer(1, "us")
    problems = []
    # the transmit path ahead of the replay buffer holds a few TLPs, how many is not specified, so the
    # full replay buffer is tried with 0 to READS_BEHIND_MAX reads queued behind the last write
    for hold_at in ["first", "second"] + list(range(READS_BEHIND_MAX + 1)):
        if isinstance(hold_at, int):
            problems += await turn_off_with_replay_full(harness, pm, port, hold_at)
        else:
            problems += await turn_off_with_nak_owed(harness, pm, port, hold_at)
        await poll_to_ack(harness, port)
        # past the hold-off of the last PM_Active_State_Nak
        await Timer(ASPM_NAK_HOLD_OFF * LINK_NS, "ns")
    assert not problems, "\n  ".join(problems)
    await configure_pm(harness, port, aspm=0)
    await harness.finish(allow_strays=True)


class RequestStream:
    """MMIO writes to fresh addresses in the lower half of a BAR and reads of the upper half, which nothing
    writes, from several AXI IDs at once until stopped."""

    def __init__(self, harness, axi, region, writers=6, readers=3):
        self.harness = harness
        self.axi = axi
        self.region = region
        self.rng = random.Random(harness.rng.random())
        self.running = True
        self.write_limit = len(region) // 2
        self.next_write = 0
        self.writes = []
        self.reads = []
        self.exhausted = False
        self.tasks = [cocotb.start_soon(self._writer(WRITE_ID + index)) for index in range(writers)]
        self.tasks += [cocotb.start_soon(self._reader(READ_ID + index)) for index in range(readers)]

    async def _writer(self, ident):
        while self.running:
            length = self.rng.choice((64, 128, 256, 512))
            # one AXI burst each, so B responses map to writes one to one
            if self.next_write % 4096 + length > 4096:
                self.next_write += 4096 - self.next_write % 4096
            if self.next_write + length > self.write_limit:
                self.exhausted = True
                return
            write = {"offset": self.next_write, "payload": self.rng.randbytes(length), "id": ident, "resp": None}
            self.next_write += length
            self.writes.append(write)
            write["resp"] = (await self.harness.write(self.axi + write["offset"], write["payload"], awid=ident)).resp

    async def _reader(self, ident):
        while self.running:
            length = self.rng.choice((64, 256, 512))
            offset = self.write_limit + 64 * self.rng.randrange((len(self.region) - self.write_limit - length) // 64)
            read = {"offset": offset, "length": length, "id": ident, "resp": None, "data": None}
            self.reads.append(read)
            result = await self.harness.read(self.axi + offset, length, arid=ident)
            read["resp"], read["data"] = result.resp, bytes(result.data)

    async def stop(self, timeout_us):
        self.running = False
        for task in self.tasks:
            try:
                await with_timeout(task, timeout_us, "us")
            except SimTimeoutError:
                pass

    def unanswered(self):
        return [request for request in self.writes + self.reads if request["resp"] is None]


def b_times(harness, stream, axi, since):
    """Time of the B handshake of each write of the stream, by its offset."""
    events = harness.sb.axi.events
    times = {}
    for ident in {write["id"] for write in stream.writes}:
        addresses = [event.address - axi for event in events
                     if event.channel == "aw" and event.ident == ident and event.time >= since]
        responses = [event.time for event in events
                     if event.channel == "b" and event.ident == ident and event.time >= since]
        times.update(zip(addresses, responses))
    return times


def write_tlps(phy, pcie, write):
    """Positions in phy.tx_log of the MWr TLPs of one write, and whether they cover all its bytes."""
    low = pcie + write["offset"]
    high = low + len(write["payload"])
    positions = []
    covered = set()
    for position, record in enumerate(phy.tx_log):
        tlp = record.tlp
        if tlp.fmt_type in rm.MEM_WRITE_TYPES and low <= tlp.address < high:
            positions.append(position)
            covered.update(request_bytes(tlp))
    return positions, covered == set(range(low, high))


def posted_header_limits(phy):
    """(time the port took the DLLP, cumulative posted header credit limit) for every InitFC1 and UpdateFC
    of posted credits the endpoint sent since link up, with None for infinite credits."""
    limits = []
    total = None
    last = None
    for time, direction, dllp in phy.dllp_log:
        if direction != "rx":
            continue
        if dllp.type == DllpType.INIT_FC1_P and last is None:
            total = last = dllp.hdr_fc
            limits.append((time + LINK_NS, total or None))
        elif dllp.type == DllpType.UPDATE_FC_P and last is not None and total:
            total += (dllp.hdr_fc - last) % HDR_MOD
            last = dllp.hdr_fc
            limits.append((time + LINK_NS, total))
    return limits


def credit_time(phy, needed):
    """When the port received the posted header credit limit that covers the needed-th posted TLP."""
    for time, total in posted_header_limits(phy):
        if total is None or total >= needed:
            return time
    return None


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_pme_turn_off_in_request_stream(dut):
    """Software requests PME_Turn_Off in the middle of a stream of MMIO writes and reads that keeps the port's
    outbound path busy. The message follows every write whose B came before the request and leaves within
    128 link cycles of the latest of the request, the last of those writes' TLPs and the posted header credit
    it needs, whatever the stream does meanwhile."""
    harness = Harness(dut, bar_size=1 << 20)
    await harness.start()
    port = harness.ports[0]
    phy = harness.phy(port)
    clock = link_clock(harness)
    # slightly above the wire rate, so the PHY model never lowers phy_tx_ready_i for rate
    phy.set_link_rate(throttle=1.1)
    axi, _, bar = await harness.target(port)
    pcie = bar_base(harness, port, bar)
    region = harness.region(port, bar)
    ready = PinLog(dut.phy_tx_ready_i, clock)
    replays = []
    logged = [len(phy.tx_log)]

    def on_packet(packet):
        if packet.kind == "tlp":
            if packet.nullified or len(phy.tx_log) == logged[0]:
                replays.append((packet.t_first, packet.seq))
            logged[0] = len(phy.tx_log)

    phy.on_tx_packet.append(on_packet)

    # stream, then the request in its middle
    start = now_ns()
    stream = RequestStream(harness, axi, region)
    await Timer(STREAM_LEAD_US, "us")
    first = len(phy.tx_log)
    await harness.apb_write(rm.port_reg(port, PME_CTRL), 0x1)
    await harness.host_cycles(2)
    request = [event for event in harness.sb.axi.events if event.channel == "apb" and event.last
               and event.address == rm.port_reg(port, PME_CTRL)][-1]
    requested = request.time
    responses = b_times(harness, stream, axi, start)
    before = [write for write in stream.writes if responses.get(write["offset"], requested) < requested]
    assert before, "stimulus: no write had its B before the PME_Turn_Off request"

    def turn_off_position():
        for position in range(first, len(phy.tx_log)):
            if is_turn_off(phy.tx_log[position]):
                return position
        return None

    def waited_for():
        """(time of the last beat of the last TLP of the earlier writes, position of that TLP), None while
        some of them are still to be sent."""
        last = None
        for write in before:
            positions, whole = write_tlps(phy, pcie, write)
            if not whole:
                return None
            last = positions[-1] if last is None else max(last, positions[-1])
        return phy.tx_log[last].t_last, last

    def bound_events(last):
        credit = credit_time(phy, posted_rank(last[1]) + 1)
        if credit is None:
            return None
        # the APB write completes on the host clock and is counted from the next link edge
        return {"the APB write": requested + LINK_NS, "the last posted TLP": last[0],
                "the posted header credit": credit}

    def posted_rank(position):
        return sum(1 for record in phy.tx_log[:position + 1] if tlp_class(record.tlp) == "P")

    # keep the stream going until the message is sent or the bound is past by a margin
    bound_ns = TURN_OFF_BOUND_CYCLES * LINK_NS
    events = None
    while turn_off_position() is None and now_ns() < requested + STREAM_CAP_US * 1000:
        await harness.env.cycles_link(32)
        if events is None:
            last = waited_for()
            if last is not None:
                events = bound_events(last)
        if events is not None and now_ns() > max(events.values()) + bound_ns + 1000:
            break
    stopped = now_ns()
    position = turn_off_position()
    sent_in_stream = position is not None
    writes_behind = sum(1 for record in phy.tx_log[first:position] if record.tlp.fmt_type in rm.MEM_WRITE_TYPES)
    await stream.stop(STREAM_STOP_US)
    assert not stream.exhausted, "stimulus: the stream ran out of fresh write addresses"
    if position is None:
        await wait_until(lambda: turn_off_position() is not None, clock, 40000,
                         f"PME_Turn_Off on phy_tx after the stream stopped\n  {pm_trace(phy)}")
        position = turn_off_position()
    turn_off = phy.tx_log[position]
    await Timer(2, "us")

    problems = []

    # every request answered, with its own data
    missing = stream.unanswered()
    if missing:
        problems.append(f"{len(missing)} of {len(stream.writes) + len(stream.reads)} requests unanswered "
                        f"{STREAM_STOP_US} us after the stream stopped, the first {missing[0]}")
    wrong = [write["offset"] for write in stream.writes if write["resp"] is not None and (write["resp"] != OKAY or
             bytes(region[write["offset"]:write["offset"] + len(write["payload"])]) != write["payload"])]
    wrong += [read["offset"] for read in stream.reads if read["resp"] is not None and
              (read["resp"] != OKAY or read["data"] != bytes(region[read["offset"]:read["offset"] + read["length"]]))]
    if wrong:
        problems.append(f"{len(wrong)} requests answered with an error or other data, the first at {wrong[0]:#x}")

    # (a) the order
    late = []
    for write in before:
        positions, whole = write_tlps(phy, pcie, write)
        if not whole or positions[-1] > position:
            late.append(write["offset"])
    if late:
        problems.append(f"{len(late)} of {len(before)} writes whose B came before the PME_Turn_Off request at "
                        f"{requested:.0f} ns have TLPs after it (first at offset {late[0]:#x}), PME_Turn_Off at "
                        f"{turn_off.t_first:.0f} ns")

    # (b) the bound, which holds with phy_tx_ready_i high and no replay
    if events is None:
        last = waited_for()
        assert last is not None and not late, "\n  ".join(problems)
        events = bound_events(last)
        assert events is not None, "PME_Turn_Off sent without the posted header credit it needs"
    latest_name, latest = max(events.items(), key=lambda item: item[1])
    held = [time for time, value in ready.changes if not value >> port & 1 and start <= time <= turn_off.t_first]
    assert not held, f"stimulus: phy_tx_ready_i low at {held[0]:.0f} ns, before PME_Turn_Off"
    replayed = [(time, seq) for time, seq in replays if time <= turn_off.t_first]
    assert not replayed, f"stimulus: TLP seq {replayed[0][1]} replayed or nullified at {replayed[0][0]:.0f} ns"
    cycles = (turn_off.t_first - latest) / LINK_NS
    summary = ", ".join(f"{name} at {time:.0f} ns" for name, time in events.items())
    harness.log.info("%d writes before the request and %d after, %d reads; %s; PME_Turn_Off first beat at %.0f ns, "
                     "%.0f link cycles after %s, %d MWr sent between the request and it",
                     len(before), len(stream.writes) - len(before), len(stream.reads), summary, turn_off.t_first,
                     cycles, latest_name, writes_behind)
    if not sent_in_stream:
        problems.append(f"no PME_Turn_Off on phy_tx while the stream ran, up to {stopped:.0f} ns ({summary}, bound "
                        f"{TURN_OFF_BOUND_CYCLES} link cycles); it left at {turn_off.t_first:.0f} ns once the stream "
                        f"had stopped, {cycles:.0f} link cycles after {latest_name}")
    elif cycles > TURN_OFF_BOUND_CYCLES:
        problems.append(f"PME_Turn_Off first beat at {turn_off.t_first:.0f} ns, {cycles:.0f} link cycles after "
                        f"{latest_name} ({summary}), bound {TURN_OFF_BOUND_CYCLES}")
    assert not problems, "\n  ".join(problems)
    await poll_to_ack(harness, port)
    await harness.finish(allow_strays=True)

