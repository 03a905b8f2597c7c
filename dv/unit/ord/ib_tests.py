"""Receive filter, inbound queues and completion delivery. TLPs are built with cocotbext-pcie (and
by hand for messages, which its Tlp class does not pack), sent as back-to-back link beats, and every
host-side delivery, message event, error record and credit return is checked against a model of
the receive rules of the PCI Express base specification. Inbound ordering is checked from the
retire pulses the test gives: a non-posted request or completion reported clear must have every
earlier queued posted TLP retired, and each completion delivered before it was clear gets exactly
one later clearance, in arrival order."""

import os
import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.dllp import Dllp, DllpType
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from ord_model import bytes_to_beats, gated_clocks, make_rng

ACLK_PS, LINK_PS = 1876, 2000
DL_INACTIVE, DL_INIT, DL_ACTIVE = 0, 1, 2
ERR = {"malformed": 1, "unsupported": 2, "poisoned": 3, "unexpected": 5, "overflow": 6}
CAP = (32, 256, 32)
MSG_QUEUED = (0x20, 0x21, 0x22, 0x23, 0x24, 0x25, 0x26, 0x27, 0x18, 0x1B)
MSG_EVENT = (0x30, 0x31, 0x33, 0x10, 0x00, 0x7F)
# messages a root port does not implement: PM_Active_State_Nak, Set_Slot_Power_Limit, Vendor_Defined
# Type 0 and OBFF
MSG_UNSUPPORTED = (0x14, 0x50, 0x7E, 0x12)
# completions the build holds waiting for clearance
WAIT_DEPTH = int(os.environ.get("ORD_WAIT_DEPTH", "256"))
# completions taken ahead of their clearance at most, a quarter of the clearance count range
LAG_LIMIT = 2 ** (int(os.environ.get("ORD_CNT_W", "12")) - 2)


def message(code, route, data=b"", tc=0, requester=0x0200, tag=0, dw2=0, dw3=0):
    fmt = 0b011 if data else 0b001
    dw0 = (fmt << 29) | ((0b10000 | route) << 24) | (tc << 20) | ((len(data) // 4) & 0x3FF)
    dw1 = (requester << 16) | (tag << 8) | code
    return struct.pack(">LLLL", dw0, dw1, dw2, dw3) + bytes(data)


def header_dwords(raw):
    n = 4 if raw[0] & 0x20 else 3
    return [struct.unpack(">L", raw[4 * i:4 * i + 4])[0] for i in range(n)]


def classify(raw, mps):
    """Expected handling of a received TLP: (route, error, unsupported) with route one of posted,
    np, cpl, event or drop. Written from the TLP formation and handling rules of the base
    specification for the requests and completions a root port receives."""
    dw0 = struct.unpack(">L", raw[0:4])[0]
    fmt, typ = dw0 >> 29, (dw0 >> 24) & 0x1F
    tc, td, ep = (dw0 >> 20) & 7, (dw0 >> 15) & 1, (dw0 >> 14) & 1
    at = (dw0 >> 10) & 3
    length = dw0 & 0x3FF
    has_data, four = fmt & 2, fmt & 1
    if fmt & 4:
        return "drop", "malformed", False
    dws = (length or 1024) if has_data else 0
    if len(raw) // 4 != (4 if four else 3) + dws + td:
        return "drop", "malformed", False
    dw1 = struct.unpack(">L", raw[4:8])[0]
    first_be, last_be = dw1 & 0xF, (dw1 >> 4) & 0xF
    too_long = dws * 4 > mps
    if typ >> 3 == 0b10:
        code = dw1 & 0xFF
        vendor = code in (0x7E, 0x7F)
        if not four or too_long or (tc and not vendor):
            return "drop", "malformed", False
        if code in MSG_QUEUED:
            return ("drop", "malformed", False) if has_data else ("posted", None, False)
        if code in MSG_EVENT:
            return "event", None, False
        return "drop", "unsupported", False
    if typ == 0b00000:
        addr_lo = struct.unpack(">L", raw[12:16] if four else raw[8:12])[0]
        n = length or 1024
        crosses = (addr_lo & 0xFFF) // 4 + n > 1024
        bad_be = last_be != 0 if n == 1 else (first_be == 0 or last_be == 0)
        if has_data:
            if too_long or crosses or bad_be:
                return "drop", "malformed", False
            if at:
                return "drop", "unsupported", False
            if ep:
                return "drop", "poisoned", False
            return "posted", None, False
        if crosses or bad_be:
            return "drop", "malformed", False
        if at:
            return "np", "unsupported", True
        return "np", None, False
    if typ in (0b00001, 0b00010, 0b00100, 0b00101, 0b01100, 0b01101, 0b01110):
        if typ == 0b00001 and has_data:
            return "drop", "malformed", False
        if typ in (0b00010, 0b00100, 0b00101) and (four or length != 1 or last_be):
            return "drop", "malformed", False
        if typ in (0b01100, 0b01101, 0b01110) and not has_data:
            return "drop", "malformed", False
        return "np", "unsupported", True
    if typ == 0b01010:
        if four or too_long:
            return "drop", "malformed", False
        return "cpl", None, False
    if typ == 0b01011:
        return "drop", "malformed" if four else "unexpected", False
    return "drop", "malformed", False


def credits_of(raw):
    """Receive credit class and data credits a TLP takes."""
    dw0 = struct.unpack(">L", raw[0:4])[0]
    fmt, typ = dw0 >> 29, (dw0 >> 24) & 0x1F
    dws = ((dw0 & 0x3FF) or 1024) if fmt & 2 else 0
    if typ in (0b01010, 0b01011):
        return "cpl", 0
    if typ >> 3 == 0b10 or (typ == 0 and fmt & 2):
        return "p", (dws + 3) // 4
    if typ in (0b00000, 0b00001, 0b00010, 0b00100, 0b00101, 0b01100, 0b01101, 0b01110):
        return "np", 0
    return "p", (dws + 3) // 4


class Sent:
    def __init__(self, raw, route, err, ur, posted_before):
        self.raw = raw
        self.route = route
        self.err = err
        self.ur = ur
        self.posted_before = posted_before
        self.hdr = header_dwords(raw)
        dw0 = self.hdr[0]
        self.dws = ((dw0 & 0x3FF) or 1024) if (dw0 >> 29) & 2 else 0
        hsize = 16 if raw[0] & 0x20 else 12
        self.payload = raw[hsize:hsize + 4 * self.dws]
        self.tag = None
        if route == "cpl":
            self.tag = ((dw0 >> 23 & 1) << 9) | ((dw0 >> 19 & 1) << 8) | ((self.hdr[2] >> 8) & 0xFF)


class InboundEnv:
    def __init__(self, dut, rng, mps=512):
        self.dut = dut
        self.rng = rng
        self.mps = mps
        self.link_queue = []          # (raw, drop)
        self.expect = {"posted": [], "np": [], "cpl": [], "event": [], "err": []}
        self.queued_posted = 0        # posted TLPs accepted so far, in arrival order
        self.retired = 0
        self.retire_times = []
        self.waiting = []             # completions delivered before they were clear
        self.got = {"posted": 0, "np": 0, "cpl": 0, "event": 0, "err": 0, "pulse": 0,
                    "seen_early": 0, "dropped": 0}
        self.taken_posted = 0         # posted TLPs handed over whole since the last restart
        self.limit = list(CAP)        # partner's view of our credit limits
        self.used = [0, 0, 0]
        self.ignore_credits = False
        self.idle_prob = 0.0
        self.gap_prob = 0.0
        self.p_ready_prob = 0.8
        self.np_ready_prob = 0.7
        self.cpl_ready_prob = 0.95
        self.retire_delay = (0, 60)
        self.np_hold = False
        self.p_hold = False
        self.host_cycle = 0
        self.link_cycle = 0
        self.checking = True
        self.cut = 0
        self.posted_room = None
        self.open_items = 0           # deliveries started at the host port and not yet ended

    async def start(self):
        d = self.dut
        d.aresetn.value = 0
        d.link_rst_n.value = 0
        for name in ("contain", "h_contain", "dl_rx_valid", "dl_rx_drop", "fc_dllp_valid", "ib_p_ready",
                     "ib_p_retire", "ib_np_ready", "ib_cpl_ready"):
            getattr(d, name).value = 0
        d.fc_tx_ready.value = 1
        d.dl_state.value = DL_INACTIVE
        d.mps.value = {128: 0, 256: 1, 512: 2}[self.mps]
        await gated_clocks(d, [(d.aclk, ACLK_PS), (d.link_clk, LINK_PS)])
        await Timer(20, unit="ns")
        d.aresetn.value = 1
        d.link_rst_n.value = 1
        await self.bring_up()
        for coro in (self._link_driver(), self._fc_monitor(), self._link_monitor(), self._host()):
            cocotb.start_soon(coro)

    async def bring_up(self):
        d = self.dut
        for _ in range(30):
            await RisingEdge(d.link_clk)
        d.dl_state.value = DL_INIT
        for _ in range(40):
            await RisingEdge(d.link_clk)
        for init2 in (0, 1):
            for cls in (0, 1, 2):
                await RisingEdge(d.link_clk)
                d.fc_dllp_valid.value = 1
                d.fc_dllp_cls.value = cls
                d.fc_dllp_init2.value = init2
                d.fc_dllp_hdr.value = 0
                d.fc_dllp_data.value = 0
            await RisingEdge(d.link_clk)
            d.fc_dllp_valid.value = 0
            for _ in range(30):
                await RisingEdge(d.link_clk)
        assert int(d.fc_init_done.value), "flow control initialization did not finish"
        d.dl_state.value = DL_ACTIVE
        self.limit = list(CAP)
        self.used = [0, 0, 0]

    # traffic
    def send(self, raw, drop=False):
        self.link_queue.append((bytes(raw), drop))

    def _expect(self, raw):
        route, err, ur = classify(raw, self.mps)
        if route == "posted" and self.posted_room is not None:
            # a partner that ignores the credits: writes past them overflow
            if self.posted_room == 0:
                route, err = "drop", "overflow"
            else:
                self.posted_room -= 1
        item = Sent(raw, route, err, ur, self.queued_posted)
        if route == "posted":
            self.queued_posted += 1
        if route in self.expect:
            self.expect[route].append(item)
        if err is not None:
            self.expect["err"].append((ERR[err], item.hdr))
        return item

    def mwr(self, dws=None, addr64=None, ep=False, td=False):
        rng = self.rng
        tlp = Tlp()
        dws = dws or rng.randint(1, self.mps // 4)
        addr64 = rng.random() < 0.4 if addr64 is None else addr64
        tlp.fmt_type = TlpType.MEM_WRITE_64 if addr64 else TlpType.MEM_WRITE
        page = (rng.randrange(1, 1 << 16) << 32 if addr64 else 0) | (rng.randrange(1 << 19) << 12)
        offset = rng.randrange(0, 1024 - dws + 1) * 4
        tlp.requester_id = PcieId.from_int(rng.randrange(1 << 16))
        tlp.tag = rng.randrange(256)
        tlp.set_addr_be_data(page + offset, bytes(rng.getrandbits(8) for _ in range(4 * dws)))
        tlp.ep = ep
        raw = bytes(tlp.pack())
        if td:
            raw = bytes([raw[0], raw[1] | 0x80]) + raw[2:] + b"\xde\xad\xbe\xef"
        return raw

    def mrd(self, addr64=False):
        rng = self.rng
        tlp = Tlp()
        tlp.fmt_type = TlpType.MEM_READ_64 if addr64 else TlpType.MEM_READ
        base = (rng.randrange(1, 1 << 16) << 32 if addr64 else 0) | (rng.randrange(1 << 19) << 12)
        n = rng.randint(1, 128)
        tlp.set_addr_be(base + rng.randrange(0, 4096 - 4 * n), 4 * n)
        tlp.requester_id = PcieId.from_int(rng.randrange(1 << 16))
        tlp.tag = rng.randrange(256)
        return bytes(tlp.pack())

    def cpl(self, dws=None, tag=None):
        rng = self.rng
        tlp = Tlp()
        dws = rng.randint(0, self.mps // 4) if dws is None else dws
        tlp.fmt_type = TlpType.CPL_DATA if dws else TlpType.CPL
        tlp.completer_id = PcieId.from_int(rng.randrange(1 << 16))
        tlp.requester_id = PcieId.from_int(0x0100)
        tlp.tag = rng.randrange(1 << 10) if tag is None else tag
        tlp.status = CplStatus.SC if dws else rng.choice((CplStatus.SC, CplStatus.UR, CplStatus.CA))
        tlp.byte_count = 4 * dws if dws else 0
        tlp.lower_address = rng.randrange(32) * 4
        tlp.ep = dws and rng.random() < 0.05
        if dws:
            tlp.data = bytearray(rng.getrandbits(8) for _ in range(4 * dws))
            tlp.length = dws
        return bytes(tlp.pack())

    def random_tlp(self):
        rng = self.rng
        r = rng.random()
        if r < 0.5:
            return self.mwr(td=rng.random() < 0.05)
        if r < 0.65:
            return self.mrd(addr64=rng.random() < 0.3)
        if r < 0.85:
            return self.cpl()
        if r < 0.93:
            code = rng.choice(MSG_QUEUED)
            route = 0b100 if code < 0x28 and code >= 0x20 else (0b000 if code == 0x18 else 0b101)
            return message(code, route, requester=rng.randrange(1 << 16))
        code = rng.choice(MSG_EVENT)
        data = bytes(rng.getrandbits(8) for _ in range(4)) if code == 0x7F else b""
        tc = rng.randrange(8) if code == 0x7F else 0
        return message(code, 0b000 if code >= 0x30 else 0b100, data=data, tc=tc,
                       requester=rng.randrange(1 << 16), dw2=rng.getrandbits(32),
                       dw3=rng.getrandbits(32))

    # link side
    def _fits(self, raw):
        cls, data = credits_of(raw)
        if cls == "cpl" or self.ignore_credits:
            return True
        if cls == "p":
            return ((self.limit[0] - self.used[0]) % 256 >= 1 and
                    (self.limit[1] - self.used[1]) % 4096 >= data)
        return (self.limit[2] - self.used[2]) % 256 >= 1

    def _take(self, raw):
        cls, data = credits_of(raw)
        if cls == "p":
            self.used[0] += 1
            self.used[1] += data
        elif cls == "np":
            self.used[2] += 1

    async def _link_driver(self):
        d = self.dut
        while True:
            await RisingEdge(d.link_clk)
            d.dl_rx_valid.value = 0
            d.dl_rx_drop.value = 0
            if not self.link_queue or not self._fits(self.link_queue[0][0]):
                continue
            raw, drop = self.link_queue.pop(0)
            self._take(raw)
            if not drop:
                self._expect(raw)
            beats = bytes_to_beats(raw)
            for i, (value, count) in enumerate(beats):
                if i:
                    await RisingEdge(d.link_clk)
                    while self.rng.random() < self.gap_prob:
                        d.dl_rx_valid.value = 0
                        await RisingEdge(d.link_clk)
                d.dl_rx_valid.value = 1
                d.dl_rx_sop.value = int(i == 0)
                d.dl_rx_eop.value = int(i == len(beats) - 1)
                d.dl_rx_last_dws.value = count
                d.dl_rx_data.value = value
                d.dl_rx_drop.value = int(drop and i == len(beats) - 1)
            if drop:
                # the link layer replays it; the partner counted its credits once
                self.link_queue.insert(0, (raw, False))
                cls, data = credits_of(raw)
                if cls == "p":
                    self.used[0] -= 1
                    self.used[1] -= data
                elif cls == "np":
                    self.used[2] -= 1
            while self.rng.random() < self.idle_prob:
                await RisingEdge(d.link_clk)
                d.dl_rx_valid.value = 0

    async def _fc_monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.link_clk)
            await ReadOnly()
            self.link_cycle += 1
            if int(d.fc_tx_valid.value) and int(d.fc_tx_ready.value):
                dllp = Dllp.unpack(struct.pack(">L", int(d.fc_tx_dllp.value)))
                if dllp.type == DllpType.UPDATE_FC_P:
                    self.limit[0], self.limit[1] = dllp.hdr_fc, dllp.data_fc
                elif dllp.type == DllpType.UPDATE_FC_NP:
                    self.limit[2] = dllp.hdr_fc
            assert not int(d.fc_err_valid.value)

    async def _link_monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.link_clk)
            await ReadOnly()
            if not self.checking:
                continue
            if int(d.msg_valid.value):
                assert self.expect["event"], "unexpected message event"
                item = self.expect["event"].pop(0)
                hdr = int(d.msg_hdr.value)
                got = [(hdr >> (32 * i)) & 0xFFFFFFFF for i in range(4)]
                assert got == item.hdr, f"message event {got} != {item.hdr}"
                self.got["event"] += 1
            if int(d.err_valid.value):
                assert self.expect["err"], f"unexpected error record {int(d.err_code.value)}"
                code, hdr = self.expect["err"].pop(0)
                value = int(d.err_hdr.value)
                got = [(value >> (32 * i)) & 0xFFFFFFFF for i in range(len(hdr))]
                assert int(d.err_code.value) == code and got == hdr, \
                    f"error record {int(d.err_code.value)} {got} != {code} {hdr}"
                self.got["err"] += 1

    # host side
    async def _host(self):
        d = self.dut
        rng = self.rng
        p_data = b""
        cpl_data = b""
        cpl_item = None
        p_item = None
        while True:
            await RisingEdge(d.aclk)
            self.host_cycle += 1
            d.ib_p_ready.value = int(not self.p_hold and rng.random() < self.p_ready_prob)
            d.ib_np_ready.value = int(not self.np_hold and rng.random() < self.np_ready_prob)
            d.ib_cpl_ready.value = int(rng.random() < self.cpl_ready_prob)
            retire = bool(self.retire_times) and self.retire_times[0] <= self.host_cycle
            d.ib_p_retire.value = int(retire)
            await ReadOnly()
            if not self.checking:
                p_item = cpl_item = None
                if int(d.ib_p_valid.value) and int(d.ib_p_ready.value) and int(d.ib_p_abort.value):
                    self.cut += int(d.ib_p_eop.value)
            elif int(d.aresetn.value):
                # posted stream
                if int(d.ib_p_valid.value) and int(d.ib_p_ready.value):
                    if int(d.ib_p_sop.value):
                        assert p_item is None
                        p_item = self._pop("posted")
                        value = int(d.ib_p_hdr.value)
                        got = [(value >> (32 * i)) & 0xFFFFFFFF for i in range(len(p_item.hdr))]
                        assert got == p_item.hdr, f"posted header {got} != {p_item.hdr}"
                        p_data = b""
                    n = int(d.ib_p_dws.value)
                    p_data += int(d.ib_p_data.value).to_bytes(32, "little")[:4 * n]
                    if int(d.ib_p_eop.value):
                        assert not int(d.ib_p_abort.value), "abort without a restart"
                        assert p_data == p_item.payload, "posted payload"
                        last = self.retire_times[-1] if self.retire_times else 0
                        delay = rng.randint(*self.retire_delay)
                        self.retire_times.append(max(last + 1, self.host_cycle + delay))
                        p_item = None
                        self.got["posted"] += 1
                        self.taken_posted += 1
                # non-posted
                if int(d.ib_np_valid.value) and int(d.ib_np_ready.value):
                    item = self._pop("np")
                    value = int(d.ib_np_hdr.value)
                    got = [(value >> (32 * i)) & 0xFFFFFFFF for i in range(len(item.hdr))]
                    assert got == item.hdr, f"non-posted header {got} != {item.hdr}"
                    assert int(d.ib_np_ur.value) == int(item.ur)
                    if int(d.ib_np_clear.value):
                        assert item.posted_before <= self.retired, (
                            f"read reported clear with {item.posted_before} posted before it and "
                            f"{self.retired} retired")
                    if int(d.ib_np_seen.value):
                        assert item.posted_before <= self.taken_posted, (
                            f"read reported seen with {item.posted_before} posted before it and "
                            f"{self.taken_posted} handed over")
                        if not int(d.ib_np_clear.value):
                            self.got["seen_early"] += 1
                    else:
                        assert not int(d.ib_np_clear.value), "clear without seen"
                    self.got["np"] += 1
                # completions
                # the aborted rest of a completion cut by a restart is dropped by the host
                cut = int(d.ib_cpl_abort.value) and cpl_item is None
                if int(d.ib_cpl_valid.value) and int(d.ib_cpl_ready.value) and not cut:
                    if int(d.ib_cpl_sop.value):
                        assert cpl_item is None
                        cpl_item = self._pop("cpl")
                        value = int(d.ib_cpl_hdr.value)
                        got = [(value >> (32 * i)) & 0xFFFFFFFF for i in range(3)]
                        assert got == cpl_item.hdr, f"completion header {got} != {cpl_item.hdr}"
                        if int(d.ib_cpl_drop.value):
                            # over the clearance limit: passed on as clear, to be dropped
                            assert int(d.ib_cpl_clear.value), "dropped completion not marked clear"
                            assert len(self.waiting) == WAIT_DEPTH, (
                                f"completion dropped with {len(self.waiting)} waiting")
                            self.got["dropped"] += 1
                        elif int(d.ib_cpl_clear.value):
                            assert cpl_item.posted_before <= self.retired, \
                                "completion clear too early"
                        else:
                            assert len(self.waiting) < WAIT_DEPTH, "more completions wait than held"
                            self.waiting.append(cpl_item)
                        cpl_data = b""
                    n = int(d.ib_cpl_dws.value)
                    cpl_data += int(d.ib_cpl_data.value).to_bytes(32, "little")[:4 * n]
                    if not int(d.ib_cpl_sop.value):
                        assert not int(d.ib_cpl_drop.value), "drop marked after the first beat"
                    if int(d.ib_cpl_eop.value):
                        assert not int(d.ib_cpl_abort.value)
                        assert cpl_data == cpl_item.payload, "completion payload"
                        cpl_item = None
                        self.got["cpl"] += 1
                if int(d.ib_cpl_clear_valid.value):
                    assert self.waiting, "clearance without a waiting completion"
                    item = self.waiting.pop(0)
                    assert int(d.ib_cpl_clear_tag.value) == item.tag, "clearance out of order"
                    assert item.posted_before <= self.retired, "clearance before the writes retired"
                    self.got["pulse"] += 1
            if retire:
                self.retire_times.pop(0)
                self.retired += 1
            self.open_items = int(p_item is not None) + int(cpl_item is not None)
            await Timer(1, unit="ps")

    def _pop(self, route):
        assert self.expect[route], f"unexpected {route} delivery"
        return self.expect[route].pop(0)

    def outstanding(self):
        return (len(self.link_queue) + sum(len(v) for v in self.expect.values()) +
                len(self.waiting) + len(self.retire_times) + self.open_items)

    async def drain(self, limit=100000):
        d = self.dut
        for _ in range(limit):
            await RisingEdge(d.link_clk)
            if not self.outstanding():
                return
        raise AssertionError(f"did not drain: link {len(self.link_queue)} "
                             f"{ {k: len(v) for k, v in self.expect.items()} } waiting "
                             f"{len(self.waiting)} retires {len(self.retire_times)}")

    async def credits_back(self):
        """After the UpdateFC timer every credit taken is advertised again."""
        d = self.dut
        for _ in range(1200):
            await RisingEdge(d.link_clk)
        await ReadOnly()
        got = (int(d.rx_p_hdr_avail.value), int(d.rx_p_data_avail.value),
               int(d.rx_np_hdr_avail.value))
        await Timer(1, unit="ps")
        assert got == CAP, f"receive credits {got} after draining, expected {CAP}"
        assert [(self.limit[i] - self.used[i]) % (4096 if i == 1 else 256) for i in range(3)] == \
            list(CAP), "the partner must see every credit back"


@cocotb.test()
async def test_rx_traffic(dut):
    """Random posted writes, reads, completions and messages, mostly back to back, with link-layer
    drops and replays, host backpressure and delayed retirement."""
    env = InboundEnv(dut, make_rng("rx_traffic"), mps=512)
    await env.start()
    # back to back for the most part, with an occasional idle beat inside or between TLPs
    env.idle_prob = 0.05
    env.gap_prob = 0.02
    for _ in range(500):
        env.send(env.random_tlp(), drop=env.rng.random() < 0.05)
    await env.drain()
    assert env.got["posted"] > 200 and env.got["np"] > 50 and env.got["cpl"] > 60
    assert env.got["event"] > 10 and env.got["pulse"] > 10
    await env.credits_back()


@cocotb.test()
async def test_rx_single_beats(dut):
    """Single-beat TLPs back to back with no idle beat, and a drop on every fifth one."""
    env = InboundEnv(dut, make_rng("single"), mps=256)
    env.p_ready_prob = env.np_ready_prob = env.cpl_ready_prob = 1.0
    await env.start()
    for i in range(300):
        kind = i % 3
        raw = env.mwr(dws=1, addr64=False) if kind == 0 else env.mrd() if kind == 1 else env.cpl(dws=0)
        env.send(raw, drop=i % 5 == 4)
    await env.drain()
    assert env.got["posted"] == 100 and env.got["np"] == 100 and env.got["cpl"] == 100
    await env.credits_back()


@cocotb.test()
async def test_rx_cpl_line_rate(dut):
    """Completions of the largest size back to back at line rate, with short ones between them,
    are all taken while the host drains the queue at full rate: completion credits are infinite,
    so the completion queue must hold a whole completion arriving while the one before it is
    still crossing to the host side."""
    env = InboundEnv(dut, make_rng("cpl_line_rate"), mps=512)
    env.cpl_ready_prob = 1.0
    await env.start()
    for _ in range(6):
        for dws in (128, 3, 123, 128, 1, 125):
            env.send(env.cpl(dws=dws))
    await env.drain()
    assert env.got["cpl"] == 36 and env.got["err"] == 0
    await env.credits_back()


@cocotb.test()
async def test_rx_unnamed_messages(dut):
    """Messages the port does not implement are logged as unsupported requests, whatever their
    routing, while Unlock and Vendor_Defined Type 1 are dropped silently."""
    env = InboundEnv(dut, make_rng("unnamed"), mps=256)
    await env.start()
    rng = env.rng
    unsupported = []
    for code in MSG_UNSUPPORTED:
        for route in (0b000, 0b011, 0b100):
            data = bytes(rng.getrandbits(8) for _ in range(4)) if code in (0x50, 0x7E) else b""
            tc = rng.randrange(8) if code == 0x7E else 0
            unsupported.append(message(code, route, data=data, tc=tc, requester=rng.randrange(1 << 16),
                                       dw2=rng.getrandbits(32), dw3=rng.getrandbits(32)))
    for raw in unsupported:
        assert classify(raw, 256) == ("drop", "unsupported", False)
        env.send(env.random_tlp())
        env.send(raw)
    silent = [message(0x00, 0b011), message(0x7F, 0b000, data=b"\1\2\3\4", tc=3),
              message(0x7F, 0b100)]
    for raw in silent:
        assert classify(raw, 256) == ("event", None, False)
        env.send(raw)
    await env.drain()
    assert env.got["err"] == len(unsupported)
    await env.credits_back()


@cocotb.test()
async def test_rx_errors(dut):
    """Malformed, unsupported and poisoned TLPs are discarded and logged with their header (a
    non-posted unsupported request is queued for its completion), and good TLPs around them
    are delivered."""
    env = InboundEnv(dut, make_rng("errors"), mps=256)
    await env.start()
    rng = env.rng
    bad = []
    prefix = bytes([0x91, 0, 0, 0]) + env.mwr(dws=2)
    bad.append(prefix)
    cross = Tlp()
    cross.fmt_type = TlpType.MEM_WRITE
    cross.requester_id = PcieId.from_int(7)
    cross.set_addr_be_data(0x1FF8, bytes(range(16)))
    bad.append(bytes(cross.pack()))
    bad.append(env.mwr(dws=65))                           # above MPS 256
    extra = env.mwr(dws=3)
    bad.append(extra + b"\0\0\0\0")                       # one dword more than its length
    bad.append(env.mwr(dws=3)[:-4])                       # one dword less
    one = bytearray(env.mwr(dws=1, addr64=False))
    one[7] |= 0x30                                        # last BE on a one-dword write
    bad.append(bytes(one))
    bad.append(message(0x20, 0b100, tc=1))                # INTx with a traffic class
    bad.append(message(0x19, 0b011))                      # PME_Turn_Off is never received
    bad.append(message(0x12, 0b100))                      # OBFF is not supported
    bad.append(env.mwr(dws=4, ep=True))                   # poisoned write
    lk = bytearray(env.cpl(dws=2))
    lk[0] = (lk[0] & 0xE0) | 0x0B                         # CplDLk without a locked request
    bad.append(bytes(lk))
    io = Tlp()
    io.fmt_type = TlpType.IO_WRITE
    io.requester_id = PcieId.from_int(0x300)
    io.tag = 5
    io.set_addr_be_data(0x1000, b"\1\2\3\4")
    bad.append(bytes(io.pack()))                          # unsupported request, queued
    cfg = Tlp()
    cfg.fmt_type = TlpType.CFG_READ_1
    cfg.requester_id = PcieId.from_int(0x301)
    cfg.dest_id = PcieId.from_int(0x0208)
    cfg.length = 1
    cfg.first_be = 0xF
    bad.append(bytes(cfg.pack()))                         # unsupported request, queued
    lk_rd = Tlp()
    lk_rd.fmt_type = TlpType.MEM_READ_LOCKED
    lk_rd.requester_id = PcieId.from_int(0x302)
    lk_rd.set_addr_be(0x2000, 8)
    bad.append(bytes(lk_rd.pack()))
    translated = bytearray(env.mwr(dws=2))
    translated[2] |= 0b10 << 2                            # address type: translated
    bad.append(bytes(translated))
    request = bytearray(env.mrd())
    request[2] |= 0b01 << 2                               # address type: translation request
    bad.append(bytes(request))
    unknown = bytearray(env.mrd())
    unknown[0] = (unknown[0] & 0xE0) | 0x1B               # reserved type
    bad.append(bytes(unknown))
    for raw in bad:
        env.send(env.random_tlp())
        env.send(raw)
    await env.drain()
    assert env.got["err"] == len(bad)
    await env.credits_back()


@cocotb.test()
async def test_rx_overflow(dut):
    """A partner that ignores the advertised credits overflows the posted queue: the excess TLPs
    are discarded as receiver overflow and those within the credits are delivered."""
    env = InboundEnv(dut, make_rng("overflow"), mps=256)
    await env.start()
    env.p_hold = True
    env.ignore_credits = True
    env.posted_room = 32
    for _ in range(40):
        env.send(env.mwr(dws=8, addr64=False))
    await env.drain_errors_and_link()
    env.ignore_credits = False
    env.posted_room = None
    env.used = [32, 64, 0]
    env.p_hold = False
    await env.drain()
    assert env.got["posted"] == 32 and env.got["err"] == 8


async def drain_errors_and_link(self, limit=5000):
    for _ in range(limit):
        await RisingEdge(self.dut.link_clk)
        if not self.expect["err"] and not self.link_queue:
            return
    raise AssertionError("overflow errors missing")


InboundEnv.drain_errors_and_link = drain_errors_and_link


@cocotb.test()
async def test_rx_ordering(dut):
    """A read held at the host port while more posted writes than the counters count pass and
    retire, then released; completions arriving behind unretired writes wait for them."""
    env = InboundEnv(dut, make_rng("ordering"), mps=128)
    env.retire_delay = (0, 20)
    await env.start()
    env.np_hold = True
    env.send(env.mrd())
    for _ in range(300):
        env.send(env.mwr(dws=env.rng.randint(1, 8)))
    for _ in range(600):
        await RisingEdge(dut.link_clk)
    await env.drain_posted()
    env.np_hold = False
    env.send(env.mrd())
    # Slow retirement: completions and reads behind the writes must wait for them. The small
    # build's waiting list has 16 entries, so thirty can fill it, and a completion that finds it
    # full is passed on marked to be dropped.
    env.retire_delay = (200, 400)
    for _ in range(30):
        env.send(env.mwr(dws=4))
        env.send(env.cpl(dws=env.rng.randint(0, 8)))
        if env.rng.random() < 0.3:
            env.send(env.mrd())
    await env.drain()
    assert env.got["pulse"] + env.got["dropped"] > 20, \
        "completions must have waited for their clearance or found the list full"
    assert env.got["seen_early"] > 0, "reads behind unretired writes must be reported seen"
    await env.credits_back()


@cocotb.test()
async def test_rx_cpl_flood(dut):
    """Completions behind a posted write that does not retire: the first ones fill the waiting
    list and each later one goes on at once marked to be dropped, up to the lag limit, past which
    the rest stay queued. Once the write retires every waiting completion gets its clearance in
    order, the queued ones are delivered, and nothing more is dropped."""
    env = InboundEnv(dut, make_rng("cpl_flood"), mps=128)
    env.retire_delay = (10 ** 9, 10 ** 9)
    await env.start()
    env.send(env.mwr(dws=4))
    assert LAG_LIMIT > WAIT_DEPTH + 8
    extra = LAG_LIMIT - WAIT_DEPTH
    held = 8
    for index in range(WAIT_DEPTH + extra):
        env.send(env.cpl(dws=env.rng.choice((0, 1, 8, 32)) if index % 3 else 0))
    for _ in range(held):
        env.send(env.cpl(dws=0))
    quiet = 0
    while quiet < 2000:
        await RisingEdge(dut.link_clk)
        quiet = 0 if env.link_queue or env.open_items else quiet + 1
    assert len(env.expect["cpl"]) == held, (
        f"{len(env.expect['cpl'])} completions left at the lag limit, expected {held}")
    assert env.got["dropped"] == extra, f"{env.got['dropped']} dropped, expected {extra}"
    assert len(env.waiting) == WAIT_DEPTH
    assert env.got["pulse"] == 0

    # The write retires: one clearance per waiting completion, in order, and the queued ones are
    # delivered. Those that arrive before the list has drained may still find it full.
    env.retire_delay = (0, 40)
    env.retire_times = [env.host_cycle + 5 + i for i in range(len(env.retire_times))]
    await env.drain()
    assert env.got["pulse"] >= WAIT_DEPTH
    assert env.got["dropped"] <= extra + held
    dropped = env.got["dropped"]
    for _ in range(2):
        env.send(env.mwr(dws=4))
        for _ in range(WAIT_DEPTH // 2):
            env.send(env.cpl())
    await env.drain()
    assert env.got["dropped"] == dropped, "a completion was dropped below the limit"
    await env.credits_back()


async def drain_posted(self, limit=100000):
    for _ in range(limit):
        await RisingEdge(self.dut.link_clk)
        if not self.link_queue and not self.expect["posted"] and not self.retire_times:
            return
    raise AssertionError("posted writes did not drain")


InboundEnv.drain_posted = drain_posted


async def reset_one_side(dut, host):
    env = InboundEnv(dut, make_rng("ib_reset_host" if host else "ib_reset_link"), mps=256)
    await env.start()
    for _ in range(200):
        env.send(env.random_tlp())
    for _ in range(500):
        await RisingEdge(dut.link_clk)
    assert env.got["posted"] > 5
    env.checking = False
    env.link_queue = []
    if host:
        dut.aresetn.value = 0
    else:
        dut.link_rst_n.value = 0
    for _ in range(20):
        await RisingEdge(dut.link_clk)
    dut.aresetn.value = 1
    dut.link_rst_n.value = 1
    if not host:
        # link reset: the link goes down and flow control starts again
        dut.dl_state.value = DL_INACTIVE
    for _ in range(100):
        await RisingEdge(dut.link_clk)
    while int(dut.l_restart.value) or int(dut.h_restart.value):
        await RisingEdge(dut.link_clk)
    dut.dl_state.value = DL_INACTIVE
    for _ in range(10):
        await RisingEdge(dut.link_clk)
    # everything before the restart is gone; start again from a fresh model
    env.expect = {k: [] for k in env.expect}
    env.waiting = []
    env.retire_times = []
    env.queued_posted = 0
    env.taken_posted = 0
    env.retired = 0
    for _ in range(50):
        await RisingEdge(dut.aclk)
    await env.bring_up()
    env.checking = True
    for _ in range(200):
        env.send(env.random_tlp())
    await env.drain()
    assert env.got["posted"] > 40
    dut._log.info("posted TLPs cut by the restart: %d", env.cut)
    await env.credits_back()


@cocotb.test()
async def test_reset_host_alone(dut):
    """The host side is reset in mid-traffic; traffic after the restart is complete and ordered,
    and every credit comes back."""
    await reset_one_side(dut, host=True)


@cocotb.test()
async def test_reset_link_alone(dut):
    """The link side is reset in mid-traffic; traffic after the restart is complete and ordered."""
    await reset_one_side(dut, host=False)


async def cut_completion(dut, env, hold=False):
    """Start a 16-beat completion to the host, then reset the link side for one cycle with the host
    port ready through the restart (or held until it ends), which is shorter than the rest of the
    completion. Returns the log of delivered beats (sop, eop, abort, restart) and the number
    delivered before the cut."""
    beats = []

    async def watch():
        while True:
            await RisingEdge(dut.aclk)
            await ReadOnly()
            if int(dut.ib_cpl_valid.value) and int(dut.ib_cpl_ready.value):
                beats.append((int(dut.ib_cpl_sop.value), int(dut.ib_cpl_eop.value),
                              int(dut.ib_cpl_abort.value), int(dut.h_restart.value)))

    env.cpl_ready_prob = 0.0
    await env.start()
    cocotb.start_soon(watch())
    env.send(env.cpl(dws=128))
    for _ in range(2000):
        await RisingEdge(dut.aclk)
        if int(dut.ib_cpl_valid.value):
            break
    assert int(dut.ib_cpl_valid.value), "the completion never reached the host port"
    # let the whole completion reach the queue, then take its first beat only
    for _ in range(40):
        await RisingEdge(dut.aclk)
    env.cpl_ready_prob = 1.0
    while not beats:
        await RisingEdge(dut.aclk)
    env.cpl_ready_prob = 0.0
    for _ in range(4):
        await RisingEdge(dut.aclk)
    before = len(beats)
    assert beats == [(1, 0, 0, 0)], beats

    env.checking = False
    dut.link_rst_n.value = 0
    await RisingEdge(dut.link_clk)
    dut.link_rst_n.value = 1
    dut.dl_state.value = DL_INACTIVE
    while not int(dut.h_restart.value):
        await RisingEdge(dut.aclk)
    if hold:
        while int(dut.h_restart.value):
            await RisingEdge(dut.aclk)
    env.cpl_ready_prob = 1.0
    for _ in range(100):
        await RisingEdge(dut.link_clk)
    while int(dut.l_restart.value) or int(dut.h_restart.value):
        await RisingEdge(dut.link_clk)
    env.expect = {k: [] for k in env.expect}
    env.waiting = []
    env.retire_times = []
    env.queued_posted = 0
    env.taken_posted = 0
    env.retired = 0
    await env.bring_up()
    return beats, before


@cocotb.test()
async def test_reset_link_cuts_completion(dut):
    """A completion cut by a restart of the inbound queue is marked aborted on every beat after the
    cut, including beats delivered once the restart has ended, up to its last beat."""
    await check_cut(dut, InboundEnv(dut, make_rng("ib_cut_cpl"), mps=512), hold=False)


@cocotb.test()
async def test_reset_link_cut_held(dut):
    """As above with the host port not ready while the restart lasts: the beat offered when the
    restart ends stays valid until taken, and the rest of the completion is marked aborted."""
    await check_cut(dut, InboundEnv(dut, make_rng("ib_cut_held"), mps=512), hold=True)


async def check_cut(dut, env, hold):
    beats, before = await cut_completion(dut, env, hold)
    # the rest of the cut completion goes out with no new completion data to take
    for _ in range(200):
        await RisingEdge(dut.aclk)
    ends = [i for i, (_, eop, _, _) in enumerate(beats) if eop]
    assert ends, f"the cut completion never ended: {beats}"
    rest = beats[before:ends[0] + 1]
    assert len(rest) == 15, f"the cut completion has 16 beats, delivered {before} + {len(rest)}"
    assert len(beats) == ends[0] + 1, f"beats after the cut completion ended: {beats}"
    assert hold or any(restart for _, _, _, restart in rest), "no beat went during the restart"
    assert not rest[-1][3], "the cut completion must run on past the restart for this test"
    for sop, _, abort, _ in rest:
        assert not sop and abort, f"beat after the cut not marked aborted: {rest}"
    # completions received afterwards are delivered whole
    env.checking = True
    for _ in range(4):
        env.send(env.cpl(dws=128))
    await env.drain()
    assert env.got["cpl"] == 4


@cocotb.test()
async def test_reset_link_completion_after_cut(dut):
    """Completions received after a restart that cut a completion are delivered whole: the host
    discards the aborted beats of the cut one."""
    env = InboundEnv(dut, make_rng("ib_cut_next"), mps=512)
    await cut_completion(dut, env)
    env.checking = True
    for _ in range(4):
        env.send(env.cpl(dws=env.rng.randint(1, 128)))
    await env.drain()
    assert env.got["cpl"] == 4


@cocotb.test()
async def test_reset_link_cuts_posted(dut):
    """A posted write cut by a restart of the inbound queue, with the host port held until the
    restart ends: the rest of it is marked aborted, and writes received afterwards are delivered
    with their own payload from the restarted payload RAM."""
    env = InboundEnv(dut, make_rng("ib_cut_posted"), mps=512)
    beats = []

    async def watch():
        while True:
            await RisingEdge(dut.aclk)
            await ReadOnly()
            if int(dut.ib_p_valid.value) and int(dut.ib_p_ready.value):
                beats.append((int(dut.ib_p_sop.value), int(dut.ib_p_eop.value),
                              int(dut.ib_p_abort.value)))

    env.p_ready_prob = 0.0
    await env.start()
    cocotb.start_soon(watch())
    env.send(env.mwr(dws=128))
    for _ in range(2000):
        await RisingEdge(dut.aclk)
        if int(dut.ib_p_valid.value):
            break
    assert int(dut.ib_p_valid.value), "the write never reached the host port"
    for _ in range(40):
        await RisingEdge(dut.aclk)
    env.p_ready_prob = 1.0
    while not beats:
        await RisingEdge(dut.aclk)
    env.p_ready_prob = 0.0
    for _ in range(4):
        await RisingEdge(dut.aclk)
    assert beats == [(1, 0, 0)], beats

    env.checking = False
    dut.link_rst_n.value = 0
    await RisingEdge(dut.link_clk)
    dut.link_rst_n.value = 1
    dut.dl_state.value = DL_INACTIVE
    while not int(dut.h_restart.value):
        await RisingEdge(dut.aclk)
    while int(dut.h_restart.value):
        await RisingEdge(dut.aclk)
    env.p_ready_prob = 1.0
    for _ in range(100):
        await RisingEdge(dut.link_clk)
    while int(dut.l_restart.value) or int(dut.h_restart.value):
        await RisingEdge(dut.link_clk)
    rest = beats[1:]
    assert len(rest) == 15 and rest[-1][1], f"the cut write has 16 beats, delivered 1 + {len(rest)}"
    assert all(abort and not sop for sop, _, abort in rest), f"beat after the cut not aborted: {rest}"

    env.expect = {k: [] for k in env.expect}
    env.waiting = []
    env.retire_times = []
    env.queued_posted = 0
    env.taken_posted = 0
    env.retired = 0
    await env.bring_up()
    env.checking = True
    for _ in range(4):
        env.send(env.mwr(dws=env.rng.randint(1, 128)))
    await env.drain()
    assert env.got["posted"] == 4


@cocotb.test()
async def test_discard_until_link_restart(dut):
    """Posted writes taken before a short containment are still discarded after its release: the
    discard lasts until the data link has gone down, come up again and the queue has let go of
    every TLP taken before, and ends before flow control lets new TLPs in."""
    env = InboundEnv(dut, make_rng("ib_discard"), mps=256)
    await env.start()
    for _ in range(20):
        await RisingEdge(dut.aclk)
    assert not int(dut.h_discard.value), "discard without a containment"

    env.p_hold = True
    for _ in range(4):
        env.send(env.mwr(dws=16, addr64=False))
    while env.link_queue:
        await RisingEdge(dut.link_clk)
    for _ in range(100):
        await RisingEdge(dut.link_clk)

    # a containment released after three host cycles, with the link going down behind it
    dut.h_contain.value = 1
    dut.contain.value = 1
    for _ in range(3):
        await RisingEdge(dut.aclk)
    dut.h_contain.value = 0
    for _ in range(3):
        await RisingEdge(dut.link_clk)
    dut.contain.value = 0
    dut.dl_state.value = DL_INACTIVE
    for _ in range(200):
        await RisingEdge(dut.aclk)
        assert int(dut.h_discard.value), "discard ended while the link was down"
    dut.dl_state.value = DL_INIT
    for _ in range(200):
        await RisingEdge(dut.aclk)
        assert int(dut.h_discard.value), "discard ended while writes taken before were still queued"

    env.p_hold = False
    await env.drain_posted()
    for _ in range(20):
        await RisingEdge(dut.aclk)
    assert not int(dut.h_discard.value), "discard still on with the queue empty and the link up"
    await env.bring_up()
    assert not int(dut.h_discard.value)
    for _ in range(4):
        env.send(env.mwr(dws=16, addr64=False))
    await env.drain()
    assert env.got["posted"] == 8


@cocotb.test()
async def test_discard_second_containment_while_down(dut):
    """A second containment that reaches the link side while the data link is still down from the
    first is covered by the restart that follows both. The discard ends once the link is up again
    and the queue is empty, and later writes are delivered."""
    env = InboundEnv(dut, make_rng("ib_discard_twice"), mps=256)
    await env.start()
    for _ in range(4):
        env.send(env.mwr(dws=16, addr64=False))
    await env.drain()
    delivered = env.got["posted"]

    # each containment reaches the link side before the host lets go of it
    for second in (False, True):
        dut.h_contain.value = 1
        dut.contain.value = 1
        for _ in range(3):
            await RisingEdge(dut.link_clk)
        dut.contain.value = 0
        dut.dl_state.value = DL_INACTIVE
        for _ in range(2):
            await RisingEdge(dut.aclk)
        dut.h_contain.value = 0
        for _ in range(100):
            await RisingEdge(dut.aclk)
            assert int(dut.h_discard.value), "discard ended while the link was down"

    await env.bring_up()
    for _ in range(200):
        await RisingEdge(dut.aclk)
        if not int(dut.h_discard.value):
            break
    assert not int(dut.h_discard.value), "discard still on with the link up and the queue empty"
    for _ in range(4):
        env.send(env.mwr(dws=16, addr64=False))
    await env.drain()
    assert env.got["posted"] == delivered + 4
