import logging
import struct
import zlib
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType

import ref_model as rm
from ref_model import OKAY, Burst

ONES = (1 << (8 * rm.HOST_BYTES)) - 1
TIMEOUT_SLACK_NS = 100.0


def now_ns():
    return get_sim_time("ns")


def _int(handle):
    return int(handle.value)


def _fast(handle):
    """Reader of a signal of at most 32 bits. The simulator's own integer read is used because the
    monitors sample several signals every cycle."""
    raw = getattr(handle, "_handle", None)
    if raw is not None and len(handle) <= 32 and hasattr(raw, "get_signal_val_long"):
        return raw.get_signal_val_long
    return lambda: int(handle.value)


def _signal(dut, *names):
    for name in names:
        handle = getattr(dut, name, None)
        if handle is not None:
            return handle
    raise AttributeError(f"none of {names} found on {dut._name}")


# monitors

@dataclass
class AxiEvent:
    channel: str
    time: float
    cycle: int
    ident: int = 0
    address: int = 0
    length: int = 0
    size: int = 0
    burst: int = 1
    lock: int = 0
    data: int = 0
    strobe: int = 0
    resp: int = 0
    last: bool = False


class AxiSlaveMonitor:
    """Passive monitor of every handshake on s_axi, with the time of each."""

    def __init__(self, dut, clock, prefix="s_axi_"):
        self.dut = dut
        self.clock = clock
        self.events = []
        self.cycle = 0
        self.enabled = True

        def sig(name, direction):
            return _signal(dut, f"{prefix}{name}_{direction}", f"{prefix}{name}")

        self.ar = {n: sig(f"ar{n}", "i") for n in ("id", "addr", "len", "size", "burst", "lock")}
        self.aw = {n: sig(f"aw{n}", "i") for n in ("id", "addr", "len", "size", "burst", "lock")}
        self.arvalid, self.arready = sig("arvalid", "i"), sig("arready", "o")
        self.awvalid, self.awready = sig("awvalid", "i"), sig("awready", "o")
        self.wvalid, self.wready = sig("wvalid", "i"), sig("wready", "o")
        self.wdata, self.wstrb, self.wlast = sig("wdata", "i"), sig("wstrb", "i"), sig("wlast", "i")
        self.rvalid, self.rready = sig("rvalid", "o"), sig("rready", "i")
        self.rid, self.rdata, self.rresp, self.rlast = (sig("rid", "o"), sig("rdata", "o"), sig("rresp", "o"),
                                                        sig("rlast", "o"))
        self.bvalid, self.bready = sig("bvalid", "o"), sig("bready", "i")
        self.bid, self.bresp = sig("bid", "o"), sig("bresp", "o")
        self.b_presented = False
        self.apb = {n: getattr(dut, f"apb_{n}", None) for n in
                    ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pready_o", "prdata_o",
                     "pslverr_o")}
        self.apb_present = all(handle is not None for handle in self.apb.values())
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def _address(self, handles, channel, time):
        return AxiEvent(channel, time, self.cycle, ident=_int(handles["id"]), address=_int(handles["addr"]),
                        length=_int(handles["len"]), size=_int(handles["size"]), burst=_int(handles["burst"]),
                        lock=_int(handles["lock"]))

    async def _run(self):
        edge = RisingEdge(self.clock)
        rvalid, bvalid, awvalid, wvalid, arvalid = (_fast(h) for h in (self.rvalid, self.bvalid, self.awvalid,
                                                                       self.wvalid, self.arvalid))
        rready, bready, awready, wready, arready = (_fast(h) for h in (self.rready, self.bready, self.awready,
                                                                       self.wready, self.arready))
        psel = _fast(self.apb["psel_i"]) if self.apb_present else (lambda: 0)
        while True:
            await edge
            self.cycle += 1
            if not self.enabled:
                continue
            time = None
            if rvalid() and rready():
                time = now_ns()
                self.events.append(AxiEvent("r", time, self.cycle, ident=_int(self.rid), data=_int(self.rdata),
                                            resp=_int(self.rresp), last=bool(_int(self.rlast))))
            if bvalid():
                time = time or now_ns()
                if not self.b_presented:
                    self.b_presented = True
                    self.events.append(AxiEvent("bvalid", time, self.cycle, ident=_int(self.bid)))
                if bready():
                    self.b_presented = False
                    self.events.append(AxiEvent("b", time, self.cycle, ident=_int(self.bid),
                                                resp=_int(self.bresp)))
            if awvalid() and awready():
                time = time or now_ns()
                self.events.append(self._address(self.aw, "aw", time))
            if wvalid() and wready():
                time = time or now_ns()
                self.events.append(AxiEvent("w", time, self.cycle, data=_int(self.wdata),
                                            strobe=_int(self.wstrb), last=bool(_int(self.wlast))))
            if arvalid() and arready():
                time = time or now_ns()
                self.events.append(self._address(self.ar, "ar", time))
            if psel() and _int(self.apb["penable_i"]) and _int(self.apb["pready_o"]):
                time = time or now_ns()
                write = bool(_int(self.apb["pwrite_i"]))
                self.events.append(AxiEvent("apb", time, self.cycle, address=_int(self.apb["paddr_i"]),
                                            data=_int(self.apb["pwdata_i"] if write else self.apb["prdata_o"]),
                                            strobe=_int(self.apb["pstrb_i"]), resp=_int(self.apb["pslverr_o"]),
                                            last=write))

    def first(self, channel, after=0.0):
        for event in self.events:
            if event.channel == channel and event.time >= after:
                return event
        return None


@dataclass
class LinkTlp:
    port: int
    direction: str
    tlp: Tlp
    seq: int
    t_first: float
    t_last: float


def lcrc_ok(raw):
    return struct.pack("<I", zlib.crc32(raw[0:2] + raw[4:-4]) & 0xffffffff) == raw[-4:]


class LinkMonitor:
    """Passive monitor of the packet interfaces. Keeps the first copy of every TLP the block sends and
    every TLP it accepts (good LCRC, not nullified, next in sequence), decoded with cocotbext-pcie."""

    def __init__(self, dut, clock, num_ports):
        self.dut = dut
        self.clock = clock
        self.num_ports = num_ports
        self.tx = []
        self.rx = []
        self.state = {}
        for port in range(num_ports):
            for direction in ("tx", "rx"):
                self.state[port, direction] = {"buffer": None, "t_first": 0.0, "next_seq": 0}
        self.up = 0
        self.callbacks = []
        self._task = None
        self.log = logging.getLogger("cocotb.sb.link")
        if dut is not None:
            self._bind(dut)

    def _bind(self, dut):
        self.tx_valid = _signal(dut, "phy_tx_valid_o")
        self.tx_ready = _signal(dut, "phy_tx_ready_i")
        self.tx_data = _signal(dut, "phy_tx_data_o")
        self.tx_sop = _signal(dut, "phy_tx_sop_o")
        self.tx_eop = _signal(dut, "phy_tx_eop_o")
        self.tx_dllp = _signal(dut, "phy_tx_dllp_o")
        self.tx_last = _signal(dut, "phy_tx_last_dws_o")
        self.tx_nullify = getattr(dut, "phy_tx_nullify_o", None)
        self.rx_valid = _signal(dut, "phy_rx_valid_i")
        self.rx_data = _signal(dut, "phy_rx_data_i")
        self.rx_sop = _signal(dut, "phy_rx_sop_i")
        self.rx_eop = _signal(dut, "phy_rx_eop_i")
        self.rx_dllp = _signal(dut, "phy_rx_dllp_i")
        self.rx_last = _signal(dut, "phy_rx_last_dws_i")
        self.rx_error = _signal(dut, "phy_rx_error_i")
        self.link_up = _signal(dut, "phy_link_up_i")

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    @staticmethod
    def _lane(value, port, width):
        return (value >> (port * width)) & ((1 << width) - 1)

    def _beat(self, port, direction, data, sop, eop, last, error, time):
        state = self.state[port, direction]
        raw = data.to_bytes(16, "little")
        if sop:
            state["buffer"] = bytearray()
            state["t_first"] = time
        if state["buffer"] is None:
            return
        if not eop:
            state["buffer"].extend(raw)
            return
        state["buffer"].extend(raw[:4 * max(1, min(4, last))])
        packet = bytes(state["buffer"])
        state["buffer"] = None
        seq = (packet[0] & 0xf) << 8 | packet[1]
        if error or len(packet) < 20:
            return
        if direction == "rx" and not lcrc_ok(packet):
            return
        if seq != state["next_seq"]:
            return
        state["next_seq"] = (seq + 1) % 4096
        try:
            tlp = Tlp.unpack(packet[4:-4])
        except Exception:
            tlp = None
        if tlp is None:
            tlp = Tlp()
            tlp.fmt = packet[4] >> 5
            tlp.type = packet[4] & 0x1f
            tlp.data = bytearray(packet[4:-4])
        entry = LinkTlp(port, direction, tlp, seq, state["t_first"], time)
        (self.tx if direction == "tx" else self.rx).append(entry)
        for callback in self.callbacks:
            callback(entry)

    async def _run(self):
        edge = RisingEdge(self.clock)
        ports = range(self.num_ports)
        tx_valid, tx_ready, rx_valid, link_up = (_fast(h) for h in (self.tx_valid, self.tx_ready, self.rx_valid,
                                                                    self.link_up))
        cycle = 0
        while True:
            await edge
            cycle += 1
            if cycle % 8 == 0:
                up = link_up()
                if up != self.up:
                    for port in ports:
                        if not (up >> port) & 1:
                            for direction in ("tx", "rx"):
                                self.state[port, direction].update(buffer=None, next_seq=0)
                    self.up = up
            tx = tx_valid()
            if tx:
                tx &= tx_ready()
            rx = rx_valid()
            if not (tx or rx):
                continue
            time = now_ns()
            if tx:
                data, sop, eop, dllp, last = (_int(self.tx_data), _int(self.tx_sop), _int(self.tx_eop),
                                              _int(self.tx_dllp), _int(self.tx_last))
                nullify = _int(self.tx_nullify) if self.tx_nullify is not None else 0
                for port in ports:
                    if (tx >> port) & 1 and not (dllp >> port) & 1:
                        self._beat(port, "tx", self._lane(data, port, 128), (sop >> port) & 1, (eop >> port) & 1,
                                   self._lane(last, port, 3), (nullify >> port) & 1, time)
            if rx:
                data, sop, eop, dllp, last, error = (_int(self.rx_data), _int(self.rx_sop), _int(self.rx_eop),
                                                     _int(self.rx_dllp), _int(self.rx_last), _int(self.rx_error))
                for port in ports:
                    if (rx >> port) & 1 and not (dllp >> port) & 1:
                        self._beat(port, "rx", self._lane(data, port, 128), (sop >> port) & 1, (eop >> port) & 1,
                                   self._lane(last, port, 3), (error >> port) & 1, time)


class RecordedAxi:
    """Event list in the form AxiSlaveMonitor keeps, for replaying recorded or hand-made traffic."""

    def __init__(self):
        self.events = []

    def start(self):
        pass

    def stop(self):
        pass


class RecordedLink:
    def __init__(self):
        self.tx = []
        self.rx = []

    def start(self):
        pass

    def stop(self):
        pass


# scoreboard

def tlp_kind(tlp):
    try:
        return tlp.fmt_type
    except ValueError:
        return None


def be_mask(tlp):
    """Enabled byte positions of a memory or configuration request's payload."""
    enables = []
    for index in range(tlp.length):
        if index == 0:
            be = tlp.first_be
        elif index == tlp.length - 1:
            be = tlp.last_be
        else:
            be = 0xf
        enables.extend((be >> byte) & 1 for byte in range(4))
    return enables


def tlp_differences(expected, got, compare_tag=True):
    differences = []
    for name in ("fmt", "type", "tc", "td", "ep", "th", "ln", "at", "length", "first_be", "last_be", "address",
                 "ph"):
        if getattr(expected, name) != getattr(got, name):
            differences.append(f"{name} {getattr(got, name)!r} (expected {getattr(expected, name)!r})")
    if int(expected.attr) != int(got.attr):
        differences.append(f"attr {int(got.attr)} (expected {int(expected.attr)})")
    if expected.requester_id != got.requester_id:
        differences.append(f"requester_id {got.requester_id} (expected {expected.requester_id})")
    if expected.fmt_type in rm.CFG_READ_TYPES + rm.CFG_WRITE_TYPES and expected.completer_id != got.completer_id:
        differences.append(f"completer_id {got.completer_id} (expected {expected.completer_id})")
    if compare_tag and expected.tag != got.tag:
        differences.append(f"tag {got.tag:#x} (expected {expected.tag:#x})")
    if expected.has_data():
        if len(expected.data) != len(got.data):
            differences.append(f"payload {len(got.data)} bytes (expected {len(expected.data)})")
        else:
            for index, enabled in enumerate(be_mask(expected)):
                if enabled and expected.data[index] != got.data[index]:
                    differences.append(f"payload byte {index} {got.data[index]:#04x} "
                                       f"(expected {expected.data[index]:#04x})")
                    break
    return differences


@dataclass
class Request:
    kind: str
    channel: str
    ident: int
    accepted: float
    burst: Burst
    expected: rm.Expected = None
    beats: list = field(default_factory=list)
    w_beats: list = field(default_factory=list)
    w_done: float = None
    b_valid: float = None
    b_time: float = None
    answered: bool = False
    entries: list = field(default_factory=list)
    unsent: int = 0
    target_class: object = None
    depends: list = field(default_factory=list)
    answered_at: float = None
    cpl_timeout_ns: float = 0.0
    err_okay: bool = False


@dataclass
class NpEntry:
    request: Request
    template: Tlp
    index: int
    accepted: float
    state: str = "pending"
    tag: int = None
    sent: float = None
    completions: list = field(default_factory=list)
    cpl_times: list = field(default_factory=list)
    final: bool = False
    crs: int = 0
    outcome: tuple = None
    tag_bits: int = None


class Scoreboard:
    """Checks the outbound path against the reference model: responses on s_axi, TLPs on phy_tx, the
    ordering rules and the tag rules. Events are collected while the test runs and replayed in time
    order through the model by check()."""

    def __init__(self, model, axi=None, link=None, env=None):
        self.model = model
        self.env = env
        self.params = model.params
        self.axi = axi or RecordedAxi()
        self.link = link or RecordedLink()
        self.notes = []
        self.errors = []
        self.log = logging.getLogger("cocotb.sb")
        self.strays = []
        self.requests = []
        self.host_period_ns = 1e3 / 533.0
        self.tag_order = False
        self.over_limit = {}

    @classmethod
    def attach(cls, dut, model, env=None, aclk=None, link_clk=None):
        """Scoreboard with passive monitors on the ports of dut, started at once."""
        board = cls(model, AxiSlaveMonitor(dut, aclk or dut.aclk_i),
                    LinkMonitor(dut, link_clk or dut.link_clk_i, model.params.num_ports), env)
        # a board on a live block sees every request from reset, so the slot order is checked too
        board.tag_order = True
        board.start()
        return board

    def start(self):
        self.axi.start()
        self.link.start()

    def stop(self):
        self.axi.stop()
        self.link.stop()

    # stimulus that changes the model

    async def apb_write(self, address, data):
        return await self.env.apb.write(address, data)

    async def apb_read(self, address):
        value = await self.env.apb.read(address)
        if isinstance(value, (bytes, bytearray)):
            return int.from_bytes(value, "little")
        return int(getattr(value, "data", value))

    def note(self, kind, *args):
        """Events the model cannot see on the ports: ('contain', port, reason), ('reset', domain),
        ('link_down', port)."""
        self.notes.append((kind, now_ns()) + args)

    def over_clearance_limit(self, port, seqs, since):
        """Completions received on port with these sequence numbers, after since (ns), that the test found
        over the completion clearance limit. The block drops them, so they finish no request."""
        for seq in seqs:
            self.over_limit[port, seq] = since

    # replay

    def _error(self, message):
        self.errors.append(f"{message}")

    def _events(self):
        order = {"apb": 0, "r": 1, "b": 2, "bvalid": 3, "aw": 4, "w": 5, "ar": 6}
        events = []
        for event in self.axi.events:
            events.append((event.time, 1, order[event.channel], "axi", event))
        for entry in self.link.tx:
            events.append((entry.t_first, 2, 0, "tx", entry))
        for entry in self.link.rx:
            events.append((entry.t_last, 2, 1, "rx", entry))
        for note in self.notes:
            events.append((note[1], 0, 0, "note", note))
        events.sort(key=lambda item: item[:3])
        return events

    def check(self, allow_pending=False, allow_strays=False):
        """Replays every event through the model. Returns the list of errors (empty when clean)."""
        self.model.reset()
        self.errors = []
        self.strays = []
        self.requests = []
        self.reads = {}
        self.writes = {}
        self.aw_waiting = deque()
        self.w_queue = deque()
        self.posted = {port: deque() for port in range(self.params.num_ports)}
        self.writes_by_port = {port: [] for port in range(self.params.num_ports)}
        self.np = {port: [] for port in range(self.params.num_ports)}
        self.trackers = {port: rm.TagTracker(self.params, ordered=self.tag_order) for port in range(self.params.num_ports)}
        self.contained_at = {}
        self.msi_history = [(0.0, self.model.apb.msi_range)]
        self.ido_history = [(0.0, self._ido_completion())]
        self.open_read = None
        for _, _, _, source, event in self._events():
            if source == "axi":
                getattr(self, f"_on_{event.channel}")(event)
            elif source == "tx":
                self._on_tx(event)
            elif source == "rx":
                self._on_rx(event)
            else:
                self._on_note(event)
        if not allow_pending:
            self._final_checks()
        if self.strays and not allow_strays:
            for entry in self.strays:
                self._error(f"completion matched no outstanding request on port {entry.port}: {entry.tlp!r}")
        for port, tracker in self.trackers.items():
            for message in tracker.errors:
                self._error(f"port {port} tags: {message}")
        mem = getattr(self.env, "mem", None) if self.env is not None else None
        if mem is not None and getattr(mem, "log_entries", None):
            checker = InboundChecker(self.model, self.link, mem.log_entries, self.msi_history,
                                     self.ido_history, getattr(self, "intervals", None))
            for message in checker.check():
                self._error(f"inbound: {message}")
        return self.errors

    def assert_clean(self, **kwargs):
        errors = self.check(**kwargs)
        if errors:
            shown = "\n  ".join(errors[:40])
            raise AssertionError(f"{len(errors)} scoreboard errors:\n  {shown}")

    # notes

    def _on_apb(self, event):
        address = event.address
        if event.last:
            slverr = self.model.apb.write(address, event.data, event.strobe)
            if 0x020 <= address <= 0x030:
                self.msi_history.append((event.time, self.model.apb.msi_range))
            offset = (address - rm.APB_PORT_BASE) % rm.APB_PORT_STRIDE
            if not slverr and address >= rm.APB_PORT_BASE and offset == 0x00c and event.data & 1:
                self.contained_at[(address - rm.APB_PORT_BASE) // rm.APB_PORT_STRIDE] = event.time
            if bool(event.resp) != slverr:
                self._error(f"APB write {address:#06x} pslverr {event.resp}, expected {int(slverr)}")
            return
        expected, known, slverr = self.model.apb.read(address)
        if bool(event.resp) != slverr:
            self._error(f"APB read {address:#06x} pslverr {event.resp}, expected {int(slverr)}")
        elif not slverr and (event.data ^ expected) & known:
            self._error(f"APB {address:#06x} ({self.model.apb.name(address)}) read {event.data:#010x}, "
                        f"expected {expected:#010x} under mask {known:#010x}")

    def _on_note(self, note):
        kind, time = note[0], note[1]
        if kind == "contain":
            port, reason = note[2], note[3]
            self.model.apb.contain(port, reason)
            self.contained_at[port] = time
        elif kind == "link_down":
            self._link_down(note[2])
        elif kind == "reset":
            domain = note[2]
            if domain == "host":
                self.model.reset()
                for port in range(self.params.num_ports):
                    self.model.apb.contain(port, "host_reset")
                    self.contained_at[port] = time

    def _link_down(self, port):
        # posted TLPs still queued when the data link goes down are discarded, so later traffic is
        # matched against the writes after them
        queue = self.posted[port]
        while queue:
            request, _ = queue.popleft()
            request.unsent -= 1

    # address channels

    def _target_class(self, target, burst, read=True):
        """Which responder owes the answer: a port, the root-bus configuration space or the error
        responder. None where the specification does not say (contained ports, all-ones answers)."""
        if target.kind == "unmapped":
            return ("error",)
        if burst.burst != rm.INCR:
            return ("error",)
        if target.kind.startswith("ecam") and (burst.length or (read and burst.size > 2)):
            return ("error",)
        if target.kind.startswith("ecam") and not read:
            return None
        if target.kind == "ecam_root":
            return ("root",)
        if target.kind in ("window", "ecam_type0", "ecam_type1") and self.model.port_usable(target.port):
            return ("port", target.port)
        return None

    def _owed_check(self, channel, event, klass):
        """A request whose ID is owed by another target may be accepted but not forwarded before then.

        The earlier requests are recorded here and checked against the request's first TLP in check()."""
        owed = self.reads if channel == "ar" else self.writes
        self._depends = []
        if klass is None:
            return
        for request in owed.get(event.ident, []):
            if request.answered or request.target_class is None:
                continue
            if request.target_class != klass:
                self._depends.append(request)

    def _on_ar(self, event):
        burst = Burst(event.address, event.length, event.size, event.burst, event.lock, event.ident)
        expected = self.model.read_request(burst)
        request = Request("read", "ar", event.ident, event.time, burst, expected)
        request.target_class = self._target_class(expected.target, burst)
        self._owed_check("ar", event, request.target_class)
        request.depends = self._depends
        owed = sum(r.burst.beats - len(r.beats) for rs in self.reads.values() for r in rs if not r.answered)
        if owed + burst.beats > rm.MAX_OWED_BEATS:
            self._error(f"AR at {event.time:.1f} ns accepted with {owed} R beats already owed")
        self.reads.setdefault(event.ident, []).append(request)
        self.requests.append(request)
        self._setup_request(request)

    def _on_aw(self, event):
        burst = Burst(event.address, event.length, event.size, event.burst, event.lock, event.ident)
        request = Request("write", "aw", event.ident, event.time, burst)
        request.target_class = self._target_class(self.model.decode(event.address), burst, read=False)
        self._owed_check("aw", event, request.target_class)
        request.depends = self._depends
        owed = sum(r.burst.beats - len(r.w_beats) for r in self.aw_waiting)
        if owed + burst.beats > rm.MAX_OWED_BEATS:
            self._error(f"AW at {event.time:.1f} ns accepted with {owed} W beats already owed")
        self.writes.setdefault(event.ident, []).append(request)
        self.requests.append(request)
        self.aw_waiting.append(request)
        self._match_w()

    def _on_w(self, event):
        self.w_queue.append(event)
        self._match_w()

    def _match_w(self):
        """W beats belong to accepted AWs in order. A beat may be accepted before its AW."""
        while self.w_queue and self.aw_waiting:
            event = self.w_queue.popleft()
            request = self.aw_waiting[0]
            request.w_beats.append((event.data, event.strobe))
            complete = len(request.w_beats) == request.burst.beats
            if event.last != complete:
                self._error(f"WLAST {int(event.last)} on beat {len(request.w_beats)} of {request.burst.beats}")
            if complete:
                self.aw_waiting.popleft()
                request.w_done = max(event.time, request.accepted)
                request.expected = self.model.write_request(request.burst, request.w_beats)
                if request.expected.target.kind == "ecam_root":
                    self.ido_history.append((request.w_done, self._ido_completion()))
                self._setup_request(request)

    def _ido_completion(self):
        return tuple(cfg.ido_completion for cfg in self.model.cfg)

    def _setup_request(self, request):
        expected = request.expected
        port = expected.target.port
        if port is not None and port < self.params.num_ports:
            request.cpl_timeout_ns = self.model.cpl_timeout_ns(port)
            request.err_okay = self.model.apb.err_okay(port)
        if expected.posted:
            request.unsent = len(expected.tlps)
            for tlp in expected.tlps:
                self.posted[port].append((request, tlp))
            self.writes_by_port[port].append(request)
        elif expected.tlps:
            for index, tlp in enumerate(expected.tlps):
                entry = NpEntry(request, tlp, index, request.accepted)
                request.entries.append(entry)
                self.np[port].append(entry)
            if request.channel == "aw":
                self.writes_by_port[port].append(request)

    def _on_bvalid(self, event):
        for request in self.writes.get(event.ident, []):
            if request.b_valid is None:
                request.b_valid = event.time
                return

    # link

    def _on_tx(self, entry):
        tlp = entry.tlp
        kind = tlp_kind(tlp)
        port = entry.port
        if kind in rm.MEM_WRITE_TYPES:
            self._tx_posted(entry)
        elif kind in rm.MEM_READ_TYPES + rm.CFG_READ_TYPES + rm.CFG_WRITE_TYPES:
            self._tx_nonposted(entry)
        elif kind in rm.CPL_TYPES or (kind is None) or tlp.fmt_type.name.startswith("MSG"):
            return
        else:
            self._error(f"port {port} sent an unexpected {kind} at {entry.t_first:.1f} ns")

    def _tx_posted(self, entry):
        port = entry.port
        queue = self.posted[port]
        if not queue:
            self._error(f"port {port} sent an MWr nobody asked for at {entry.t_first:.1f} ns: {entry.tlp!r}")
            return
        request, expected = queue.popleft()
        differences = tlp_differences(expected, entry.tlp)
        if differences:
            self._error(f"port {port} MWr at {entry.t_first:.1f} ns for AW at {request.accepted:.1f} ns: "
                        + ", ".join(differences))
        if request.b_valid is None or request.b_valid > entry.t_first:
            self._error(f"port {port} MWr at {entry.t_first:.1f} ns left before its B was given")
        request.unsent -= 1

    def _tx_nonposted(self, entry):
        port = entry.port
        tlp = entry.tlp
        candidates = [e for e in self.np[port] if e.state in ("pending", "crs_wait")
                      and not tlp_differences(e.template, tlp, compare_tag=False)]
        if not candidates:
            self._error(f"port {port} sent a {tlp.fmt_type.name} nobody asked for at {entry.t_first:.1f} ns: "
                        f"{tlp!r}")
            return
        chosen = candidates[0]
        if chosen.state == "pending":
            for other in self.np[port]:
                if other is chosen:
                    break
                # a read and a configuration write are unordered
                if other.state != "pending" or other.request.channel != chosen.request.channel:
                    continue
                ready = other.request.w_done if other.request.channel == "aw" else other.accepted
                if ready is not None and ready < chosen.accepted and other.request.expected is not None:
                    self._error(f"port {port} {tlp.fmt_type.name} accepted at {chosen.accepted:.1f} ns passed "
                                f"an earlier non-posted request accepted at {other.accepted:.1f} ns")
                    break
        for write in self.writes_by_port[port]:
            if write.expected.posted and write.unsent and write.b_time is not None \
                    and write.b_time < chosen.accepted:
                self._error(f"port {port} {tlp.fmt_type.name} accepted at {chosen.accepted:.1f} ns left before "
                            f"the write whose B was at {write.b_time:.1f} ns")
        cfg = self.model.cfg[port]
        contained = port in self.contained_at and self.contained_at[port] < entry.t_first
        # the rest of a burst keeps its first request's width, and a width change waits for every
        # earlier response on s_axi, which frees the slots
        burst = [e.tag_bits for e in chosen.request.entries if e is not chosen and e.tag_bits is not None]
        busy = any(e.sent is not None and not e.request.answered and e.request is not chosen.request
                   for e in self.np[port])
        retry_of = chosen.tag if chosen.state == "crs_wait" and not contained else None
        chosen.tag_bits = self.trackers[port].issue(tlp.tag, cfg.ten_bit_tags, chosen, time=entry.t_first,
                                                    contained_since=contained, tag_bits=cfg.tag_bits,
                                                    burst_bits=burst[0] if burst else None, busy=busy,
                                                    retry_of=retry_of)
        chosen.state = "sent"
        chosen.tag = tlp.tag
        chosen.sent = entry.t_first
        for earlier in chosen.request.depends:
            if not earlier.answered:
                self._error(f"{chosen.request.channel.upper()} id {chosen.request.ident:#x} forwarded at "
                            f"{entry.t_first:.1f} ns while its id is owed by {earlier.target_class}")
        chosen.completions = []
        chosen.cpl_times = []

    def _on_rx(self, entry):
        tlp = entry.tlp
        if tlp_kind(tlp) not in rm.CPL_TYPES:
            return
        port = entry.port
        if tlp.requester_id != self.model.requester_id(port):
            self.strays.append(entry)
            return
        since = self.over_limit.get((port, entry.seq))
        if since is not None and entry.t_first >= since:
            self.strays.append(entry)
            return
        tracker = self.trackers[port]
        np_entry = tracker.outstanding.get(tlp.tag)
        if np_entry is None or np_entry.request.answered:
            self.strays.append(entry)
            return
        np_entry.completions.append(tlp)
        np_entry.cpl_times.append(entry.t_last)
        request = np_entry.request
        if tlp.status == CplStatus.CRS and request.expected.kind in ("config_read", "config_write"):
            np_entry.crs += 1
            tracker.finish(tlp.tag)
            done, resp, data = self.model.crs_outcome(request.expected, np_entry.crs)
            if done:
                np_entry.final = True
                np_entry.state = "done"
                np_entry.outcome = ("crs", resp, data)
            else:
                np_entry.state = "crs_wait"
            return
        final = tlp.status != CplStatus.SC or tlp_kind(tlp) == TlpType.CPL
        if not final:
            carried = len(tlp.data) - (tlp.lower_address & 3)
            final = tlp.byte_count <= carried
        if final:
            tracker.finish(tlp.tag)
            np_entry.final = True
            np_entry.state = "done"

    # responses

    def _on_r(self, event):
        if self.open_read is not None and self.open_read.ident != event.ident:
            self._error(f"R beat id {event.ident:#x} at {event.time:.1f} ns inside the burst of id "
                        f"{self.open_read.ident:#x}")
        pending = [r for r in self.reads.get(event.ident, []) if not r.answered]
        if not pending:
            self._error(f"R beat id {event.ident:#x} at {event.time:.1f} ns with no read outstanding")
            return
        request = pending[0]
        request.beats.append(event)
        last = len(request.beats) == request.burst.beats
        if event.last != last:
            self._error(f"RLAST {int(event.last)} on beat {len(request.beats)} of {request.burst.beats} "
                        f"(id {event.ident:#x})")
        self.open_read = None if event.last or last else request
        if last:
            request.answered = True
            request.answered_at = event.time
            self._check_read(request)

    def _on_b(self, event):
        pending = [w for w in self.writes.get(event.ident, []) if w.b_time is None]
        if not pending:
            self._error(f"B id {event.ident:#x} at {event.time:.1f} ns with no write outstanding")
            return
        request = pending[0]
        request.b_time = event.time
        request.answered = True
        request.answered_at = event.time
        if request.expected is None:
            self._error(f"B id {event.ident:#x} at {event.time:.1f} ns before the last W beat")
            return
        expected_resps = self._write_resps(request, event.time)
        if event.resp not in expected_resps:
            self._error(f"B id {event.ident:#x} for {request.expected.kind} at {request.burst.address:#x}: "
                        f"resp {event.resp}, expected {sorted(expected_resps)}")

    def _error_resp(self, request):
        return OKAY if request.err_okay else rm.SLVERR

    def _late(self, entry, time):
        return entry.sent is not None and time >= entry.sent + entry.request.cpl_timeout_ns - TIMEOUT_SLACK_NS

    def _contained_before(self, request, time):
        port = request.expected.target.port
        return port in self.contained_at and request.accepted <= time and self.contained_at[port] <= time

    def _write_resps(self, request, time):
        expected = request.expected
        if expected.kind != "config_write":
            return {expected.resp}
        entry = request.entries[0]
        allowed = set()
        if self._contained_before(request, time):
            allowed.add(self._error_resp(request))
        if entry.outcome is not None:
            allowed.add(entry.outcome[1])
        elif entry.final:
            allowed.add(self.model.config_write_resp(expected, entry.completions[-1]))
            if self._late(entry, entry.cpl_times[-1]):
                allowed.add(self._error_resp(request))
        elif self._late(entry, time):
            allowed.add(self._error_resp(request))
        if not allowed:
            self._error(f"config write B at {time:.1f} ns with no completion and before the timeout")
        for item in request.entries:
            if item.state == "sent":
                self._timed_out(expected.target.port, item)
        return allowed

    def _timed_out(self, port, entry):
        # earliest moment the block may have declared the timeout, so the quarantine check is lenient
        declared = entry.sent + entry.request.cpl_timeout_ns - TIMEOUT_SLACK_NS
        self.trackers[port].timeout(entry.tag, declared, entry.request.cpl_timeout_ns)
        entry.state = "timed_out"

    def _observed(self, request):
        return [(beat.resp, beat.data) for beat in request.beats]

    def _beats_match(self, observed, expected_beats):
        for index, ((resp, data), (want_resp, want_data, known)) in enumerate(zip(observed, expected_beats)):
            if resp != want_resp or (data ^ want_data) & known:
                return index
        return None

    def _check_read(self, request):
        expected = request.expected
        observed = self._observed(request)
        time = request.beats[-1].time
        if expected.kind in ("mem_read", "config_read"):
            candidates = self._read_candidates(request, time)
        else:
            ones_known = expected.beat_known
            candidates = [([(expected.resp, data, known)
                            for data, known in zip(expected.beat_data, ones_known)], False)]
        for candidate, prefix_ok in candidates:
            mismatch = self._beats_match(observed, candidate)
            if mismatch is None:
                break
            if prefix_ok and self._prefix_form(request, observed, candidate, mismatch):
                break
        else:
            candidate = candidates[0][0]
            index = self._beats_match(observed, candidate)
            resp, data = observed[index]
            want_resp, want_data, known = candidate[index]
            self._error(f"R id {request.ident:#x} {expected.kind} at {request.burst.address:#x} beat {index}: "
                        f"resp {resp} data {data & known:#x}, expected resp {want_resp} data "
                        f"{want_data & known:#x}")
        port = expected.target.port
        for entry in request.entries:
            if entry.state == "sent":
                self._timed_out(port, entry)

    def _prefix_form(self, request, observed, candidate, first_error):
        """Timeout or containment: beats before first_error as the model says, every later beat an
        error with all-ones data."""
        error = self._error_resp(request)
        for index in range(first_error, len(observed)):
            resp, data = observed[index]
            known = candidate[index][2]
            if resp != error or (data ^ ONES) & known:
                return False
        return True

    def _read_candidates(self, request, time):
        """Expected beats for each way the completion and timeout races could have gone."""
        expected = request.expected
        entries = request.entries
        time_first_beat = request.beats[0].time
        contained = self._contained_before(request, time)
        options = []

        def completions(drop_late):
            result = []
            missing = False
            for entry in entries:
                if not entry.final or (drop_late and self._late(entry, entry.cpl_times[-1])):
                    result.append(None)
                    missing = True
                else:
                    result.append(entry.completions)
            return result, missing

        timed = any(self._late(e, time) for e in entries if e.sent is not None)
        for drop_late in (False, True):
            cpls, missing = completions(drop_late)
            entry = entries[0]
            if expected.kind == "config_read" and entry.outcome is not None and cpls[0] is not None:
                _, resp, data = entry.outcome
                beats = [(resp, data << (8 * (expected.config_read_lanes[0] & ~3)), expected.beat_known[0])]
            else:
                beats = self.model.read_response(expected, cpls)
            options.append((beats, (missing and timed) or contained))
            if missing and not (timed or contained) and not drop_late:
                unsent = [e for e in entries if e.sent is None]
                what = "never sent" if unsent else "not completed"
                self._error(f"R id {request.ident:#x} at {time:.1f} ns for a read whose TLP was {what} "
                            f"before any timeout or containment")
        return options

    # end of test

    def _final_checks(self):
        if self.w_queue:
            self._error(f"{len(self.w_queue)} W beats were accepted without an AW")
        for request in self.requests:
            if request.channel == "ar" and not request.answered:
                self._error(f"AR id {request.ident:#x} at {request.burst.address:#x} accepted at "
                            f"{request.accepted:.1f} ns was never answered ({len(request.beats)} beats)")
            if request.channel == "aw" and request.b_time is None:
                self._error(f"AW id {request.ident:#x} at {request.burst.address:#x} accepted at "
                            f"{request.accepted:.1f} ns has no B")
        for port, queue in self.posted.items():
            for request, tlp in queue:
                if request.expected.kind == "mem_write" and not self._contained_before(request, 1e30):
                    self._error(f"port {port} never sent MWr {tlp.address:#x} of the write accepted at "
                                f"{request.accepted:.1f} ns")
        for port, entries in self.np.items():
            for entry in entries:
                if entry.state in ("pending", "crs_wait") and not self._contained_before(entry.request, 1e30):
                    self._error(f"port {port} never sent {entry.template.fmt_type.name} "
                                f"{entry.template.address:#x} accepted at {entry.accepted:.1f} ns")

    # measurements

    def mmio_read_latency(self, port=0):
        """Cycles of the host clock for the first single-TLP read: AR to MRd first beat plus completion
        last beat to R."""
        for request in self.requests:
            if request.channel != "ar" or request.expected is None or request.expected.kind != "mem_read":
                continue
            if request.expected.target.port != port or len(request.entries) != 1:
                continue
            entry = request.entries[0]
            if entry.sent is None or not entry.cpl_times or not request.beats:
                continue
            outbound = entry.sent - request.accepted
            inbound = request.beats[0].time - entry.cpl_times[-1]
            return (outbound + inbound) / self.host_period_ns, outbound, inbound
        return None


# inbound

def request_bytes(tlp):
    """Addresses of the bytes a memory request enables."""
    addresses = []
    for index in range(tlp.length):
        if index == 0:
            be = tlp.first_be
        elif index == tlp.length - 1:
            be = tlp.last_be
        else:
            be = 0xf
        for byte in range(4):
            if be >> byte & 1:
                addresses.append(tlp.address + 4 * index + byte)
    return addresses


class InboundChecker:
    """Checks endpoint-initiated memory traffic: the m_axi bursts each received TLP must become (from
    env.mem's log), the completions returned for reads, and the read-after-write rule."""

    def __init__(self, model, link, mem_log, msi_history=None, ido_history=None, contained=None):
        self.model = model
        self.params = model.params
        self.link = link
        self.mem_log = mem_log
        self.msi_history = msi_history
        self.ido_history = ido_history
        # containment spans of each port as [start, end] in ns, end None while still contained
        self.contained = contained or {}
        self.errors = []

    def containment_after(self, port, time):
        """The first containment span of the port that ends after time, or None."""
        for start, end in self.contained.get(port, []):
            if end is None or end >= time:
                return start, end
        return None

    def _discarded(self, port, entry, expected, writes, write_index):
        """A posted write caught by containment before its first burst was issued may be discarded, so
        it has no burst on m_axi. The memory log takes an AW only once the burst before it has its W
        beats, so its times cannot tell whether the burst was issued before the trigger, and a test
        that needs that watches the handshakes itself."""
        if self.containment_after(port, entry.t_last) is None:
            return False
        burst = writes[write_index] if write_index < len(writes) else None
        return burst is None or burst["aw"].addr != expected[0][0]

    def ido_completion_at(self, port, time):
        """IDO Completion Enable of the port when a request arrived."""
        if not self.ido_history:
            return self.model.cfg[port].ido_completion
        current = self.ido_history[0][1]
        for when, value in self.ido_history:
            if when > time:
                break
            current = value
        return current[port]

    def msi_range_at(self, time):
        """The MSI range programmed when a TLP arrived."""
        if not self.msi_history:
            return self.model.apb.msi_range
        current = self.msi_history[0][1]
        for when, value in self.msi_history:
            if when > time:
                break
            current = value
        return current

    def _error(self, message):
        self.errors.append(message)

    def read_ids(self, port):
        share = 64 // self.params.num_ports
        return range(port * share, (port + 1) * share)

    def check(self):
        aws = [e for e in self.mem_log if e.channel == "AW"]
        ws = [e for e in self.mem_log if e.channel == "W"]
        bs = [e for e in self.mem_log if e.channel == "B"]
        ars = [e for e in self.mem_log if e.channel == "AR"]
        rs = [e for e in self.mem_log if e.channel == "R"]
        writes = self._write_bursts(aws, ws, bs)
        reads = self._read_bursts(ars, rs)
        for port in range(self.params.num_ports):
            self._check_port(port, [b for b in writes if b["id"] == port], reads)
        return self.errors

    @staticmethod
    def _write_bursts(aws, ws, bs):
        bursts = []
        index = 0
        b_by_id = {}
        for b in bs:
            b_by_id.setdefault(b.id, []).append(b)
        for aw in aws:
            beats = ws[index:index + aw.len + 1]
            index += aw.len + 1
            b_list = b_by_id.get(aw.id, [])
            b = b_list.pop(0) if b_list else None
            bursts.append({"id": aw.id, "aw": aw, "beats": beats, "b": b, "used": False})
        return bursts

    @staticmethod
    def _read_bursts(ars, rs):
        bursts = []
        r_by_id = {}
        for r in rs:
            r_by_id.setdefault(r.id, []).append(r)
        for ar in ars:
            queue = r_by_id.get(ar.id, [])
            beats = []
            while queue and len(beats) < ar.len + 1:
                beats.append(queue.pop(0))
            bursts.append({"id": ar.id, "ar": ar, "beats": beats, "used": False})
        return bursts

    def _check_port(self, port, writes, reads):
        cfg = self.model.cfg[port]
        received = [entry for entry in self.link.rx if entry.port == port]
        sent = [entry for entry in self.link.tx if entry.port == port]
        completer = rm.PcieId(self.model.apb.root_bus, port, 0)
        write_index = 0
        issued_writes = []
        for entry in received:
            tlp = entry.tlp
            kind = tlp_kind(tlp)
            if kind is None or kind in rm.CPL_TYPES or kind.name.startswith("MSG"):
                continue
            action = rm.inbound_action(tlp, self.msi_range_at(entry.t_first), cfg.bus_master_enable)
            if action == "axi_write":
                addresses = request_bytes(tlp)
                start = min(addresses)
                expected = rm.inbound_bursts(start, max(addresses) + 1 - start)
                wanted = {address: tlp.data[address - tlp.address] for address in addresses}
                if self._discarded(port, entry, expected, writes, write_index):
                    continue
                got = {}
                for burst_address, beats in expected:
                    if write_index >= len(writes):
                        self._error(f"port {port} MWr {tlp.address:#x} received at {entry.t_last:.1f} ns: "
                                    f"no AW with id {port} for the burst at {burst_address:#x}")
                        break
                    burst = writes[write_index]
                    write_index += 1
                    aw = burst["aw"]
                    if (aw.addr, aw.len + 1, aw.size) != (burst_address, beats, 5):
                        self._error(f"port {port} MWr {tlp.address:#x}: AW addr {aw.addr:#x} len {aw.len} size "
                                    f"{aw.size}, expected {burst_address:#x} {beats - 1} 5")
                    cache = rm.inbound_cache(tlp.attr)
                    if aw.fields.get("cache", cache) != cache or aw.fields.get("prot", rm.INBOUND_PROT) != \
                            rm.INBOUND_PROT:
                        self._error(f"port {port} MWr {tlp.address:#x}: AWCACHE {aw.fields.get('cache')} AWPROT "
                                    f"{aw.fields.get('prot')}, expected {cache} {rm.INBOUND_PROT}")
                    for beat in burst["beats"]:
                        word = beat.addr & ~31
                        for lane in range(32):
                            if beat.strb >> lane & 1:
                                got[word + lane] = beat.data[lane]
                    issued_writes.append((entry, burst))
                if got != wanted:
                    missing = sorted(set(wanted) ^ set(got))[:4]
                    wrong = [a for a in wanted if a in got and got[a] != wanted[a]][:4]
                    self._error(f"port {port} MWr {tlp.address:#x}: m_axi bytes differ (strobes "
                                f"{[hex(a) for a in missing]}, data {[hex(a) for a in wrong]})")
            elif action == "axi_read":
                self._check_read(port, entry, reads, issued_writes, sent, completer)
            elif action == "ur":
                cpls = [c.tlp for c in sent if tlp_kind(c.tlp) in rm.CPL_TYPES and c.tlp.tag == tlp.tag
                        and c.tlp.requester_id == tlp.requester_id and c.t_first > entry.t_last]
                if not cpls or cpls[0].status != CplStatus.UR:
                    self._error(f"port {port} unsupported {kind.name} at {entry.t_last:.1f} ns got no UR completion")

    def _check_read(self, port, entry, reads, issued_writes, sent, completer):
        tlp = entry.tlp
        addresses = request_bytes(tlp)
        start = min(addresses)
        length = max(addresses) + 1 - start
        data = {}
        for burst_address, beats in rm.inbound_bursts(start, length):
            match = None
            for burst in reads:
                ar = burst["ar"]
                if not burst["used"] and ar.addr == burst_address and ar.len + 1 == beats \
                        and ar.time >= entry.t_last and ar.id in self.read_ids(port):
                    match = burst
                    break
            if match is None:
                self._error(f"port {port} MRd {tlp.address:#x} tag {tlp.tag:#x}: no AR for {burst_address:#x}")
                return
            match["used"] = True
            ar = match["ar"]
            ido = bool(int(tlp.attr) & rm.TlpAttr.IDO)
            for write_entry, write in issued_writes:
                if write_entry.t_last < entry.t_last and (write["b"] is None or write["b"].time >= ar.time):
                    if not (ido and write_entry.tlp.requester_id != tlp.requester_id):
                        self._error(f"port {port} MRd {tlp.address:#x}: AR at {ar.time:.1f} ns before the B of "
                                    f"an earlier posted write")
                        break
            for index, beat in enumerate(match["beats"]):
                for lane in range(32):
                    data[burst_address + 32 * index + lane] = beat.data[lane]
        cpls = [c for c in sent if tlp_kind(c.tlp) in rm.CPL_TYPES and c.tlp.tag == tlp.tag
                and c.tlp.requester_id == tlp.requester_id and c.t_first > entry.t_last]
        total = 0
        chosen = []
        for cpl in cpls:
            chosen.append(cpl.tlp)
            total += len(cpl.tlp.data) - (cpl.tlp.lower_address & 3)
            if cpl.tlp.byte_count <= len(cpl.tlp.data) - (cpl.tlp.lower_address & 3):
                break
        attr = rm.completion_attr(tlp.attr, self.ido_completion_at(port, entry.t_last))
        for cpl in chosen:
            if cpl.completer_id != completer or cpl.tc != tlp.tc or int(cpl.attr) != attr:
                self._error(f"port {port} completion for tag {tlp.tag:#x}: completer {cpl.completer_id} tc {cpl.tc} "
                            f"attr {int(cpl.attr)}")
        mps = self.model.cfg[port].mps_bytes
        for message in rm.completion_split_ok(start, length, chosen, mps):
            self._error(f"port {port} completions for MRd {tlp.address:#x} tag {tlp.tag:#x}: {message}")
        address = start
        for cpl in chosen:
            skip = cpl.lower_address & 3
            for offset in range(min(cpl.byte_count, len(cpl.data) - skip)):
                if data.get(address + offset) != cpl.data[skip + offset]:
                    self._error(f"port {port} completion data for {address + offset:#x} differs from m_axi")
                    return
            address += min(cpl.byte_count, len(cpl.data) - skip)
