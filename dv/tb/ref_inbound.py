import logging
from collections import Counter, defaultdict
from dataclasses import dataclass, field

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

import ref_model as rm
from phy import MSG_ASSERT_INTA, MSG_DEASSERT_INTA, OnxTlp

BEAT_BYTES = 32
BURST_BYTES = 256
BEAT_SIZE = 5
READ_IDS = 64
MAX_READ_BURSTS = 64
MAX_WRITE_BURSTS = 32
ADDRESS_LIMIT = 1 << 48
AXPROT = 0b010
RCB = 64
HDR_MOD = 256
DATA_MOD = 4096
POSTED_HEADER_CREDITS = 32
POSTED_DATA_CREDITS = 256
ADVERTISED = {"P": (32, 256), "NP": (32, 0), "CPL": (0, 0)}
MSI_SIZE = 2
# a request received before a trigger may still have bursts and completions begun while the trigger
# reaches the inbound path and the link, and none once the link has restarted, which takes far longer
CUT_SLACK_NS = 200
ONES = (1 << (8 * BEAT_BYTES)) - 1


def now_ns():
    return get_sim_time("ns")


def axcache(attr):
    return 0b0000 if int(attr) & TlpAttr.NS else 0b0011


def read_ids(port, num_ports):
    share = READ_IDS // num_ports
    return range(port * share, (port + 1) * share)


def tlp_kind(tlp):
    try:
        return tlp.fmt_type
    except ValueError:
        return None


def byte_enable(tlp, index):
    if index == 0:
        return tlp.first_be
    if index == tlp.length - 1:
        return tlp.last_be
    return 0xf


def enabled_bytes(tlp):
    """Address to payload byte (None for a read) of every byte a memory request enables."""
    result = {}
    for index in range(tlp.length):
        be = byte_enable(tlp, index)
        for lane in range(4):
            if be >> lane & 1:
                offset = 4 * index + lane
                value = tlp.data[offset] if tlp.has_data() and offset < len(tlp.data) else None
                result[tlp.address + offset] = value
    return result


def dword_words(tlp):
    start = tlp.address & ~(BEAT_BYTES - 1)
    end = tlp.address + 4 * tlp.length
    return list(range(start, end, BEAT_BYTES))


def posted_credits(tlp):
    """(header, data) posted credits a TLP consumes."""
    data = (tlp.length + 3) // 4 if tlp.has_data() else 0
    return 1, data


def decode_message(tlp):
    """A message as OnxTlp, or None. The link monitor keeps the raw bytes of TLPs it cannot decode."""
    kind = tlp_kind(tlp)
    if kind is not None and not kind.name.startswith("MSG"):
        return None
    raw = bytes(tlp.data)
    if len(raw) < 16:
        return None
    try:
        message = OnxTlp.unpack(raw)
    except Exception:
        return None
    return message if message.is_message() else None


# settings in effect over time

class Settings:
    """Configuration the inbound path depends on, recorded with the time it took effect."""

    def __init__(self):
        self.history = []

    def record(self, time, **values):
        merged = dict(self.history[-1][1]) if self.history else {}
        merged.update(values)
        self.history.append((time, merged))

    def snapshot(self, model, time=None):
        values = {"msi": model.apb.msi_range, "root_bus": model.apb.root_bus}
        for port, cfg in enumerate(model.cfg):
            values[f"mps{port}"] = cfg.mps_bytes
            values[f"bme{port}"] = cfg.bus_master_enable
            values[f"strict{port}"] = bool(model.apb.port_field(port, 0x000, 3, 1))
            values[f"idoc{port}"] = cfg.ido_completion
        self.record(now_ns() if time is None else time, **values)

    def at(self, time):
        current = self.history[0][1] if self.history else {}
        for stamp, values in self.history:
            if stamp > time:
                break
            current = values
        return current

    def get(self, time, name, port=None):
        return self.at(time).get(name if port is None else f"{name}{port}")


# passive monitor of m_axi, msi and irq_intx_o

@dataclass
class Handshake:
    channel: str
    time: float
    cycle: int
    first_cycle: int
    fields: dict
    offered: float = None

    def __getattr__(self, name):
        try:
            return self.__dict__["fields"][name]
        except KeyError:
            raise AttributeError(name) from None


def _reader(handle):
    raw = getattr(handle, "_handle", None)
    # the simulator's integer read is signed, so only narrower signals take it
    if raw is not None and len(handle) < 32 and hasattr(raw, "get_signal_val_long"):
        return raw.get_signal_val_long
    return lambda: int(handle.value)


class _Channel:
    def __init__(self, dut, name, prefix, fields, dut_drives):
        suffix_out, suffix_in = ("_o", "_i") if dut_drives else ("_i", "_o")
        self.name = name
        self.dut_drives = dut_drives
        self.valid = _reader(getattr(dut, f"{prefix}valid{suffix_out}"))
        self.ready = _reader(getattr(dut, f"{prefix}ready{suffix_in}"))
        self.fields = [(field_name, _reader(getattr(dut, f"{prefix}{field_name}{suffix_out}")))
                       for field_name in fields]
        self.held = None
        self.first = None
        self.offered = None


class MasterMonitor:
    """Every handshake on m_axi and msi with its host cycle, the first cycle each transfer was offered,
    irq_intx_o changes, and the AXI source rules (VALID held until READY, payload stable, idle in reset)."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = dut.aclk_i
        self.reset = _reader(dut.aresetn_i)
        self.intx = _reader(dut.irq_intx_o)
        self.channels = [
            _Channel(dut, "aw", "m_axi_aw", ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"), True),
            _Channel(dut, "w", "m_axi_w", ("data", "strb", "last"), True),
            _Channel(dut, "b", "m_axi_b", ("id", "resp"), False),
            _Channel(dut, "ar", "m_axi_ar", ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"), True),
            _Channel(dut, "r", "m_axi_r", ("id", "data", "resp", "last"), False),
            _Channel(dut, "msi_aw", "msi_aw", ("id", "addr", "len", "size", "burst", "user"), True),
            _Channel(dut, "msi_w", "msi_w", ("data", "strb", "last"), True),
            _Channel(dut, "msi_b", "msi_b", ("id", "resp"), False),
        ]
        self.events = defaultdict(list)
        self.intx_changes = []
        self.protocol_errors = []
        self.cycle = 0
        self.log = logging.getLogger("cocotb.inbound")
        self._task = None

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def _protocol(self, message):
        if len(self.protocol_errors) < 100:
            self.protocol_errors.append(f"{now_ns():.1f} ns: {message}")

    async def _run(self):
        edge = RisingEdge(self.clock)
        last_intx = None
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            intx = self.intx()
            if intx != last_intx:
                self.intx_changes.append((now_ns(), cycle, intx))
                last_intx = intx
            in_reset = not self.reset()
            for channel in self.channels:
                valid = channel.valid()
                if in_reset:
                    if valid and channel.dut_drives:
                        self._protocol(f"{channel.name} VALID high during host reset")
                    channel.held = None
                    channel.first = None
                    continue
                if not valid:
                    if channel.held is not None and channel.dut_drives:
                        self._protocol(f"{channel.name} VALID dropped without a handshake: {channel.held}")
                    channel.held = None
                    channel.first = None
                    continue
                payload = {name: read() for name, read in channel.fields}
                if channel.held is not None and channel.dut_drives and payload != channel.held:
                    changed = [name for name in payload if payload[name] != channel.held[name]]
                    self._protocol(f"{channel.name} payload changed while waiting for READY: {changed}")
                if channel.first is None:
                    channel.first = cycle
                    channel.offered = now_ns()
                if channel.ready():
                    if channel.name in ("w", "r"):
                        payload["data"] = payload["data"].to_bytes(BEAT_BYTES, "little")
                    self.events[channel.name].append(Handshake(channel.name, now_ns(), cycle, channel.first, payload,
                                                               channel.offered))
                    channel.held = None
                    channel.first = None
                else:
                    channel.held = payload

    def outstanding(self):
        """(write bursts without B, read bursts without RLAST, MSI writes without B)."""
        writes = len(self.events["aw"]) - len(self.events["b"])
        reads = len(self.events["ar"]) - sum(1 for beat in self.events["r"] if beat.last)
        msi = len(self.events["msi_aw"]) - len(self.events["msi_b"])
        return writes, reads, msi

    def count(self):
        return sum(len(items) for items in self.events.values())


# reconstructed bursts

@dataclass
class WriteBurst:
    aw: Handshake
    beats: list = field(default_factory=list)
    b: Handshake = None
    used: bool = False

    @property
    def words(self):
        return [self.aw.addr + BEAT_BYTES * index for index in range(self.aw.len + 1)]


@dataclass
class ReadBurst:
    ar: Handshake
    beats: list = field(default_factory=list)
    used: bool = False

    @property
    def words(self):
        return [self.ar.addr + BEAT_BYTES * index for index in range(self.ar.len + 1)]

    @property
    def done(self):
        return self.beats[-1] if self.beats and self.beats[-1].last else None

    @property
    def failed(self):
        return any(beat.resp != rm.OKAY for beat in self.beats)


@dataclass
class Posted:
    """A posted TLP that goes to the host, with the handshake that retires it."""
    entry: object
    requester_id: PcieId
    kind: str
    retire: Handshake = None
    issued: float = None
    epoch: int = 0
    lost: bool = False


@dataclass
class ReadCheck:
    entry: object
    tlp: object
    kind: str
    bursts: list = field(default_factory=list)
    completions: list = field(default_factory=list)


class InboundChecker:
    """Reference model of inbound DMA, checked against what was seen. TLPs accepted by each port (the
    link monitor) are replayed in order, and the m_axi and msi handshakes, the completions the block
    sent, irq_intx_o and the flow control updates must match what each TLP must produce."""

    def __init__(self, params, settings, link, monitor, cuts=None):
        self.params = params
        self.num_ports = params.num_ports
        self.settings = settings
        self.link = link
        self.monitor = monitor
        self.cuts = sorted(cuts or [])
        self.errors = []
        self.stats = Counter()
        self.posted = {}
        self.reads = {}

    def _error(self, message):
        self.errors.append(message)

    def epoch(self, time):
        return sum(1 for cut in self.cuts if cut <= time)

    def cut_after(self, time):
        """Latest start of a burst or completion of a request received at time and then cut by a trigger,
        or None when no trigger follows it."""
        following = next((cut for cut in self.cuts if time < cut), None)
        return None if following is None else following + CUT_SLACK_NS

    # action per TLP

    def action(self, tlp, port, time):
        kind = tlp_kind(tlp)
        settings = self.settings.at(time)
        if kind in rm.CPL_TYPES:
            return "completion"
        if kind is None or kind.name.startswith("MSG"):
            return "message"
        bus_master = settings.get(f"bme{port}", True)
        if kind in rm.MEM_WRITE_TYPES:
            if not bus_master or tlp.address >= ADDRESS_LIMIT or tlp.ep:
                return "drop"
            base, limit, enable = settings.get("msi", (0, 0, False))
            if enable and base <= tlp.address <= limit and tlp.length == 1:
                return "msi"
            if enable and rm.touches_range(tlp, base, limit):
                return "drop"
            return "write"
        if kind in rm.MEM_READ_TYPES:
            if not bus_master or tlp.address >= ADDRESS_LIMIT:
                return "ur"
            if tlp.length == 1 and tlp.first_be == 0:
                return "flush"
            return "read"
        if tlp.is_posted():
            return "drop"
        return "ur"

    # reconstruction

    def _write_bursts(self):
        events = self.monitor.events
        bursts = [WriteBurst(aw) for aw in events["aw"]]
        beats = iter(events["w"])
        for burst in bursts:
            for _ in range(burst.aw.len + 1):
                beat = next(beats, None)
                if beat is None:
                    break
                burst.beats.append(beat)
        leftover = list(beats)
        if leftover:
            self._error(f"{len(leftover)} W beats on m_axi with no AW")
        by_id = defaultdict(list)
        for burst in bursts:
            by_id[burst.aw.id].append(burst)
        for b in events["b"]:
            pending = [burst for burst in by_id.get(b.id, []) if burst.b is None]
            if not pending:
                self._error(f"B id {b.id} at {b.time:.1f} ns with no write outstanding")
                continue
            pending[0].b = b
        for burst in bursts:
            aw = burst.aw
            for index, beat in enumerate(burst.beats):
                if beat.last != (index == aw.len):
                    self._error(f"WLAST {beat.last} on beat {index} of the {aw.len + 1}-beat burst at "
                                f"{aw.addr:#x}")
            if aw.id >= self.num_ports:
                self._error(f"AW id {aw.id} at {aw.addr:#x} is no port's posted write ID")
        return bursts

    def _read_bursts(self):
        events = self.monitor.events
        bursts = [ReadBurst(ar) for ar in events["ar"]]
        by_id = defaultdict(list)
        for burst in bursts:
            by_id[burst.ar.id].append(burst)
        for beat in events["r"]:
            pending = [burst for burst in by_id.get(beat.id, []) if burst.done is None]
            if not pending:
                self._error(f"R beat id {beat.id} at {beat.time:.1f} ns with no read outstanding")
                continue
            burst = pending[0]
            burst.beats.append(beat)
            if beat.last != (len(burst.beats) == burst.ar.len + 1):
                self._error(f"RLAST {beat.last} on beat {len(burst.beats)} of the burst at {burst.ar.addr:#x}")
        for ident, items in by_id.items():
            for earlier, later in zip(items, items[1:]):
                done = earlier.done
                if done is None or later.ar.first_cycle < done.cycle:
                    self._error(f"ARID {ident} reused at cycle {later.ar.first_cycle} for {later.ar.addr:#x} "
                                f"before the last R beat of the burst at {earlier.ar.addr:#x}")
        return bursts

    def _burst_shape(self, handshake, what):
        problems = []
        if handshake.size != BEAT_SIZE:
            problems.append(f"size {handshake.size}")
        if handshake.burst != rm.INCR:
            problems.append(f"burst type {handshake.burst}")
        if handshake.lock:
            problems.append("lock set")
        if handshake.addr % BEAT_BYTES:
            problems.append("address not 32-byte aligned")
        if handshake.addr % BURST_BYTES + (handshake.len + 1) * BEAT_BYTES > BURST_BYTES:
            problems.append(f"{handshake.len + 1} beats cross a 256-byte boundary")
        if handshake.prot != AXPROT:
            problems.append(f"prot {handshake.prot:#05b}")
        if problems:
            self._error(f"{what} at {handshake.addr:#x}: " + ", ".join(problems))

    def _limits(self, write_bursts, read_bursts):
        changes = []
        for burst in write_bursts:
            changes.append((burst.aw.cycle, 1, "w"))
            if burst.b is not None:
                changes.append((burst.b.cycle, -1, "w"))
        for burst in read_bursts:
            changes.append((burst.ar.cycle, 1, "r"))
            if burst.done is not None:
                changes.append((burst.done.cycle, -1, "r"))
        changes.sort(key=lambda item: (item[0], item[1]))
        open_count = {"w": 0, "r": 0}
        peak = {"w": 0, "r": 0}
        for _, delta, kind in changes:
            open_count[kind] += delta
            peak[kind] = max(peak[kind], open_count[kind])
        if peak["w"] > MAX_WRITE_BURSTS:
            self._error(f"{peak['w']} write bursts outstanding on m_axi, at most {MAX_WRITE_BURSTS} allowed")
        if peak["r"] > MAX_READ_BURSTS:
            self._error(f"{peak['r']} read bursts outstanding on m_axi, at most {MAX_READ_BURSTS} allowed")
        self.stats["peak_write_bursts"] = peak["w"]
        self.stats["peak_read_bursts"] = peak["r"]

    def _out_of_order(self, read_bursts):
        firsts = [(burst.ar.cycle, burst.beats[0].cycle, burst.ar.id) for burst in read_bursts if burst.beats]
        count = 0
        for index, (ar_cycle, r_cycle, ident) in enumerate(firsts):
            for other_ar, other_r, other_id in firsts[index + 1:index + 64]:
                if other_id != ident and other_r < r_cycle:
                    count += 1
                    break
        self.stats["reads_returned_out_of_order"] = count

    # the check

    def check(self):
        self.errors = []
        self.stats = Counter()
        self.intx_messages = []
        for message in self.monitor.protocol_errors:
            self._error(f"AXI protocol: {message}")
        write_bursts = self._write_bursts()
        read_bursts = self._read_bursts()
        self.write_bursts = write_bursts
        self.read_bursts = read_bursts
        self._limits(write_bursts, read_bursts)
        self._out_of_order(read_bursts)
        msi_writes = self._msi_writes()
        completions = defaultdict(list)
        for entry in self.link.tx:
            if tlp_kind(entry.tlp) in rm.CPL_TYPES:
                completions[entry.port].append([entry, False])
        for port in range(self.num_ports):
            self._check_port(port, [b for b in write_bursts if b.aw.id == port],
                             [b for b in read_bursts if b.ar.id in read_ids(port, self.num_ports)],
                             [m for m in msi_writes if m[0].id == port], completions[port])
        # interrupt wires of all ports are ORed, so messages are replayed in arrival order across ports
        wires = {}
        for _, port, entry, message in sorted(self.intx_messages, key=lambda item: item[:2]):
            self._check_intx(port, entry, message, wires, self.posted[port])
        for burst in write_bursts:
            if not burst.used and burst.aw.id < self.num_ports:
                self._error(f"port {burst.aw.id}: AW at {burst.aw.addr:#x} ({burst.aw.len + 1} beats, "
                            f"{burst.aw.time:.1f} ns) matches no received write")
        for burst in read_bursts:
            if not burst.used:
                self._error(f"AR id {burst.ar.id} at {burst.ar.addr:#x} ({burst.ar.time:.1f} ns) matches no "
                            f"received read")
        for port, items in completions.items():
            for entry, used in items:
                if not used:
                    self._error(f"port {port} sent a completion nobody asked for at {entry.t_first:.1f} ns: "
                                f"{entry.tlp!r}")
        for aw, w, b in msi_writes:
            if not getattr(aw, "used", False):
                self._error(f"MSI write to {aw.addr:#x} at {aw.time:.1f} ns matches no received MSI")
        return self.errors

    def _msi_writes(self):
        events = self.monitor.events
        beats = events["msi_w"]
        writes = []
        by_id = defaultdict(list)
        for index, aw in enumerate(events["msi_aw"]):
            w = beats[index] if index < len(beats) else None
            writes.append((aw, w, None))
            by_id[aw.id].append(index)
        for b in events["msi_b"]:
            pending = [index for index in by_id.get(b.id, []) if writes[index][2] is None]
            if not pending:
                self._error(f"MSI B id {b.id} at {b.time:.1f} ns with no write outstanding")
                continue
            aw, w, _ = writes[pending[0]]
            writes[pending[0]] = (aw, w, b)
        return writes

    def _check_port(self, port, write_bursts, read_bursts, msi_writes, completions):
        received = [entry for entry in self.link.rx if entry.port == port]
        posted = []
        reads = []
        write_queue = list(write_bursts)
        write_index = 0
        msi_index = 0
        self.posted[port] = posted
        self.reads[port] = reads
        for entry in received:
            tlp = entry.tlp
            action = self.action(tlp, port, entry.t_last)
            epoch = self.epoch(entry.t_last)
            cut = self.cut_after(entry.t_last)
            self.stats[f"tlp_{action}"] += 1
            if action == "write":
                record = Posted(entry, tlp.requester_id, "write", epoch=epoch)
                write_index = self._match_write(port, entry, record, write_queue, write_index, cut)
                posted.append(record)
            elif action == "msi":
                record = Posted(entry, tlp.requester_id, "msi", epoch=epoch)
                if msi_index < len(msi_writes):
                    self._check_msi(port, entry, record, msi_writes[msi_index], posted)
                    msi_index += 1
                elif cut is None:
                    self._error(f"port {port} MSI write {tlp.address:#x} received at {entry.t_last:.1f} ns was "
                                f"never forwarded on the MSI port")
                else:
                    record.lost = True
                posted.append(record)
            elif action in ("read", "flush", "ur"):
                check = ReadCheck(entry, tlp, action)
                reads.append(check)
                if action == "read":
                    self._match_read(port, check, read_bursts, posted, cut)
                self._check_completions(port, check, completions, posted, cut)
            elif action == "message":
                message = decode_message(tlp)
                if message is not None and MSG_ASSERT_INTA <= message.msg_code < MSG_DEASSERT_INTA + 4:
                    self.intx_messages.append((entry.t_last, port, entry, message))
            elif action == "drop":
                self.stats["dropped"] += 1

    # writes

    def _match_write(self, port, entry, record, queue, index, cut):
        tlp = entry.tlp
        wanted = enabled_bytes(tlp)
        words = sorted({address & ~(BEAT_BYTES - 1) for address in wanted})
        remaining = list(words)
        matched = []
        cache = axcache(tlp.attr)
        while remaining:
            burst = queue[index] if index < len(queue) else None
            fits = burst is not None and burst.aw.addr in remaining and burst.aw.time >= entry.t_first \
                and all(word in remaining for word in burst.words) and (cut is None or burst.aw.offered < cut)
            if not fits:
                if cut is not None:
                    record.lost = True
                    break
                where = f"AW at {burst.aw.addr:#x} ({burst.aw.len + 1} beats)" if burst else "no further AW"
                self._error(f"port {port} MWr {tlp.address:#x} ({len(wanted)} bytes) received at "
                            f"{entry.t_last:.1f} ns: expected a burst at one of "
                            f"{[hex(word) for word in remaining[:4]]} on AWID {port}, found {where}")
                record.lost = True
                break
            index += 1
            burst.used = True
            matched.append(burst)
            for word in burst.words:
                remaining.remove(word)
            self._burst_shape(burst.aw, f"port {port} write burst")
            if burst.aw.cache != cache:
                self._error(f"port {port} write burst at {burst.aw.addr:#x}: AWCACHE {burst.aw.cache:#06b}, "
                            f"expected {cache:#06b} for attributes {int(tlp.attr)}")
            self._check_beats(port, tlp, burst, wanted, cut)
        if matched and not record.lost:
            bs = [burst.b for burst in matched]
            record.retire = None if any(b is None for b in bs) else max(bs, key=lambda b: b.cycle)
            record.issued = matched[0].aw.time
            if record.retire is None and cut is None:
                self._error(f"port {port} MWr {tlp.address:#x} received at {entry.t_last:.1f} ns never got "
                            f"every B response")
        self.stats["write_tlps_checked"] += 1
        return index

    def _check_beats(self, port, tlp, burst, wanted, cut):
        padding = False
        for index, word in enumerate(burst.words):
            if index >= len(burst.beats):
                self._error(f"port {port} write burst at {burst.aw.addr:#x} has {len(burst.beats)} W beats, "
                            f"{burst.aw.len + 1} expected")
                return
            beat = burst.beats[index]
            strobe = 0
            for lane in range(BEAT_BYTES):
                if word + lane in wanted:
                    strobe |= 1 << lane
            if cut is not None and beat.strb == 0:
                padding = True
                continue
            if padding:
                self._error(f"port {port} write burst at {burst.aw.addr:#x}: strobes after a padding beat")
                return
            if beat.strb != strobe:
                self._error(f"port {port} MWr {tlp.address:#x}: beat at {word:#x} WSTRB {beat.strb:#010x}, "
                            f"expected {strobe:#010x}")
                return
            for lane in range(BEAT_BYTES):
                if strobe >> lane & 1 and beat.data[lane] != wanted[word + lane]:
                    self._error(f"port {port} MWr {tlp.address:#x}: byte {word + lane:#x} written "
                                f"{beat.data[lane]:#04x}, expected {wanted[word + lane]:#04x}")
                    return
        if padding:
            self.stats["padded_bursts"] += 1

    # ordering

    def _pending(self, posted, before, epoch):
        """Posted TLPs received before a time in one epoch."""
        return [record for record in posted if record.entry.t_last < before and record.epoch == epoch
                and not record.lost]

    def _ordered_after(self, port, what, cycle, time, earlier, requester_id=None, ido=False):
        """what was issued at host cycle (or link time) and must follow the retirement of every earlier
        posted TLP, except, with IDO, those of another requester."""
        waiting = []
        for record in earlier:
            retire = record.retire
            if cycle is not None:
                passed = retire is None or retire.cycle >= cycle
            else:
                passed = retire is None or retire.time >= time
            if passed:
                waiting.append(record)
        if not waiting:
            return True
        if ido and all(record.requester_id != requester_id for record in waiting):
            self.stats["ido_passes"] += 1
            return True
        record = waiting[0]
        when = "never" if record.retire is None else f"at {record.retire.time:.1f} ns"
        self._error(f"port {port} {what} before the retirement of the {record.kind} {record.entry.tlp.address:#x} "
                    f"received at {record.entry.t_last:.1f} ns (B {when})")
        return False

    # reads

    def _match_read(self, port, check, read_bursts, posted, cut=None):
        entry = check.entry
        tlp = check.tlp
        remaining = dword_words(tlp)
        while remaining:
            word = remaining[0]
            burst = next((b for b in read_bursts if not b.used and b.ar.addr == word and b.ar.time >= entry.t_last
                          and (cut is None or b.ar.offered < cut) and all(w in remaining for w in b.words)), None)
            if burst is None:
                # a read received before a containment is discarded, whole or after some of its bursts
                if cut is not None:
                    self.stats["reads_cut"] += 1
                    return
                self._error(f"port {port} MRd {tlp.address:#x} tag {tlp.tag:#x} received at {entry.t_last:.1f} ns:"
                            f" no AR at {word:#x} with a read ID of the port")
                return
            burst.used = True
            check.bursts.append(burst)
            for w in burst.words:
                remaining.remove(w)
            self._burst_shape(burst.ar, f"port {port} read burst")
            if burst.ar.cache != axcache(tlp.attr):
                self._error(f"port {port} read burst at {burst.ar.addr:#x}: ARCACHE {burst.ar.cache:#06b}, "
                            f"expected {axcache(tlp.attr):#06b}")
            ido = bool(int(tlp.attr) & TlpAttr.IDO)
            earlier = self._pending(posted, entry.t_last, self.epoch(entry.t_last))
            self._ordered_after(port, f"AR {burst.ar.addr:#x} of MRd tag {tlp.tag:#x}", burst.ar.first_cycle, None,
                                earlier, tlp.requester_id, ido)
        self.stats["read_tlps_checked"] += 1

    def _check_completions(self, port, check, completions, posted, cut):
        entry = check.entry
        tlp = check.tlp
        mps = self.settings.get(entry.t_last, "mps", port) or 128
        root_bus = self.settings.get(entry.t_last, "root_bus") or 0
        completer = PcieId(root_bus, port, 0)
        chosen = []
        for item in completions:
            cpl_entry, used = item
            cpl = cpl_entry.tlp
            if used or cpl_entry.t_first <= entry.t_last or (cut is not None and cpl_entry.t_first >= cut):
                continue
            if cpl.tag != tlp.tag or cpl.requester_id != tlp.requester_id:
                continue
            chosen.append(cpl_entry)
            item[1] = True
            if check.kind != "read" or cpl.status != CplStatus.SC:
                break
            carried = len(cpl.data) - (cpl.lower_address & 3)
            if cpl.byte_count <= carried:
                break
        check.completions = chosen
        what = f"port {port} {check.kind} {tlp.fmt_type.name} {tlp.address:#x} tag {tlp.tag:#x} received at " \
               f"{entry.t_last:.1f} ns"
        if not chosen:
            if cut is None:
                self._error(f"{what}: no completion")
            return
        for cpl_entry in chosen:
            cpl = cpl_entry.tlp
            problems = []
            if cpl.completer_id != completer:
                problems.append(f"completer {cpl.completer_id} (expected {completer})")
            if cpl.tc != tlp.tc:
                problems.append(f"TC {int(cpl.tc)} (expected {int(tlp.tc)})")
            attr = rm.completion_attr(tlp.attr, self.settings.at(entry.t_last).get(f"idoc{port}", False))
            if int(cpl.attr) != attr:
                problems.append(f"attributes {int(cpl.attr)} (expected {attr})")
            if cpl.ep or cpl.bcm or cpl.td:
                problems.append("EP, BCM or TD set")
            if problems:
                self._error(f"{what}: completion at {cpl_entry.t_first:.1f} ns: " + ", ".join(problems))
        if check.kind == "ur":
            cpl = chosen[0].tlp
            if cpl.status != CplStatus.UR or tlp_kind(cpl) != TlpType.CPL:
                self._error(f"{what}: {tlp_kind(cpl).name} status {cpl.status.name}, expected Cpl with UR")
            self.stats["ur_completions"] += 1
            return
        if check.kind == "flush":
            cpl_entry = chosen[0]
            cpl = cpl_entry.tlp
            if cpl.status != CplStatus.SC or tlp_kind(cpl) != TlpType.CPL_DATA or cpl.length != 1 \
                    or cpl.byte_count != 1 or cpl.lower_address != tlp.address & 0x7c:
                self._error(f"{what}: zero-length read answered by {cpl!r}, expected CplD of one dword, byte "
                            f"count 1, lower address {tlp.address & 0x7c:#x}")
            earlier = self._pending(posted, entry.t_last, self.epoch(entry.t_last))
            self._ordered_after(port, f"zero-length read completion at {cpl_entry.t_first:.1f} ns", None,
                                cpl_entry.t_first, earlier)
            self.stats["flush_completions"] += 1
            return
        self._check_read_data(port, check, chosen, mps, what, cut)

    def _check_read_data(self, port, check, chosen, mps, what, cut=None):
        tlp = check.tlp
        start = tlp.address + tlp.get_first_be_offset()
        total = tlp.get_be_byte_count()
        data = {}
        failed_from = None
        for burst in check.bursts:
            for index, beat in enumerate(burst.beats):
                word = burst.ar.addr + BEAT_BYTES * index
                if beat.resp != rm.OKAY:
                    failed_from = word if failed_from is None else min(failed_from, word)
                for lane in range(BEAT_BYTES):
                    data[word + lane] = beat.data[lane]
            if burst.failed:
                failed_from = burst.ar.addr if failed_from is None else min(failed_from, burst.ar.addr)
        address = start
        remaining = total
        for index, cpl_entry in enumerate(chosen):
            cpl = cpl_entry.tlp
            label = f"{what}: completion {index} at {cpl_entry.t_first:.1f} ns"
            if cpl.status == CplStatus.CA:
                if failed_from is None:
                    self._error(f"{label}: CA status, but every burst returned OKAY")
                elif cpl.byte_count != remaining:
                    self._error(f"{label}: CA byte count {cpl.byte_count}, expected the remaining {remaining}")
                if index != len(chosen) - 1:
                    self._error(f"{label}: completions after the CA completion")
                self.stats["ca_completions"] += 1
                return
            if cpl.status != CplStatus.SC or tlp_kind(cpl) != TlpType.CPL_DATA:
                self._error(f"{label}: {tlp_kind(cpl).name} status {cpl.status.name}, expected CplD")
                return
            size = 4 * cpl.length
            first = address & ~3
            carried = min(remaining, size - (address & 3))
            end = address + carried
            problems = []
            if size > mps:
                problems.append(f"{size} bytes above MPS {mps}")
            if cpl.byte_count != remaining:
                problems.append(f"byte count {cpl.byte_count} (expected {remaining})")
            if cpl.lower_address != address & 0x7f:
                problems.append(f"lower address {cpl.lower_address:#x} (expected {address & 0x7f:#x})")
            if len(cpl.data) != size:
                problems.append(f"{len(cpl.data)} data bytes for length {cpl.length}")
            last = end >= start + total
            if last and first + size != (start + total + 3) & ~3:
                problems.append(f"last completion ends at {first + size:#x}, the request at {start + total:#x}")
            if not last and (first + size) % RCB:
                problems.append(f"ends at {first + size:#x}, not on a 64-byte boundary")
            if failed_from is not None and end > failed_from:
                problems.append(f"carries data of the failed burst at {failed_from:#x}")
            if problems:
                self._error(f"{label}: " + ", ".join(problems))
                return
            if not last and size < mps and (first + size) % mps:
                self.stats["rcb_splits"] += 1
            for offset in range(carried):
                got = cpl.data[(address & 3) + offset]
                want = data.get(address + offset)
                if want is None or got != want:
                    shown = "no R beat" if want is None else f"{want:#04x} on m_axi"
                    self._error(f"{label}: byte {address + offset:#x} is {got:#04x}, {shown}")
                    return
            address = end
            remaining -= carried
            self.stats["completions_checked"] += 1
        if remaining and cut is not None:
            # completions begun before the trigger are sent whole, and the rest of the read is discarded
            self.stats["reads_cut_after_completions"] += 1
        elif remaining:
            if failed_from is not None:
                self._error(f"{what}: a burst failed but no CA completion followed")
            else:
                self._error(f"{what}: {remaining} bytes never completed")

    # msi and interrupts

    def _check_msi(self, port, entry, record, write, posted):
        tlp = entry.tlp
        aw, w, b = write
        aw.fields["used"] = True
        user = port << 16 | int(tlp.requester_id)
        problems = []
        if aw.addr != tlp.address:
            problems.append(f"address {aw.addr:#x}")
        if (aw.len, aw.size, aw.burst) != (0, MSI_SIZE, rm.INCR):
            problems.append(f"len {aw.len} size {aw.size} burst {aw.burst}")
        if aw.user != user:
            problems.append(f"AWUSER {aw.user:#x} (expected {user:#x})")
        if w is None:
            problems.append("no W beat")
        else:
            if w.strb != tlp.first_be:
                problems.append(f"WSTRB {w.strb:#x} (expected {tlp.first_be:#x})")
            value = int.from_bytes(bytes(tlp.data[:4]), "little")
            mask = sum(0xff << (8 * lane) for lane in range(4) if tlp.first_be >> lane & 1)
            if (w.data ^ value) & mask:
                problems.append(f"data {w.data:#010x} (expected {value:#010x})")
            if not w.last:
                problems.append("WLAST low")
        if problems:
            self._error(f"port {port} MSI {tlp.address:#x} received at {entry.t_last:.1f} ns: " + ", ".join(problems))
        record.retire = b
        record.issued = aw.time
        earlier = self._pending(posted, entry.t_last, self.epoch(entry.t_last))
        self._ordered_after(port, f"MSI write {tlp.address:#x}", aw.first_cycle, None, earlier)
        self.stats["msi_checked"] += 1

    def _check_intx(self, port, entry, message, wires, posted):
        code = message.msg_code
        pin = (code - MSG_ASSERT_INTA) % 4
        asserted = code < MSG_DEASSERT_INTA
        before = self._intx_output(wires)
        wires[(port, pin)] = asserted
        after = self._intx_output(wires)
        bit = (pin + port) % 4
        if (before >> bit & 1) == (after >> bit & 1):
            return
        want = after >> bit & 1
        change = next(((time, cycle, value) for time, cycle, value in self.monitor.intx_changes
                       if time > entry.t_last and (value >> bit & 1) == want), None)
        what = f"port {port} {'Assert' if asserted else 'Deassert'}_INT{'ABCD'[pin]} received at {entry.t_last:.1f} ns"
        if change is None:
            self._error(f"{what}: irq_intx_o[{bit}] never became {want}")
            return
        earlier = self._pending(posted, entry.t_last, self.epoch(entry.t_last))
        self._ordered_after(port, f"{what} took effect at {change[0]:.1f} ns and", change[1], None, earlier)
        self.stats["intx_checked"] += 1

    def _intx_output(self, wires):
        value = 0
        for (port, pin), level in wires.items():
            if level:
                value |= 1 << ((pin + port) % 4)
        return value

    # strict write mode

    def early_writes(self, port, since=0.0, until=float("inf")):
        """AWs of the port offered between since and until before the B of an earlier write of the port.
        With STRICT_WRITE set there must be none."""
        bursts = [burst for burst in self.write_bursts if burst.aw.id == port]
        early = []
        for index, burst in enumerate(bursts):
            if not since <= burst.aw.time <= until:
                continue
            for earlier in bursts[:index]:
                if earlier.b is None or earlier.b.cycle >= burst.aw.first_cycle:
                    early.append((burst.aw.addr, burst.aw.first_cycle, earlier.aw.addr))
                    break
        return early

    # mmio read data against posted writes

    def check_mmio_order(self, requests):
        """Read data of an MMIO read on s_axi never before the B of a posted write that its port received
        before the completion, unless the completion has RO, or IDO and another requester. An error beat
        given after a trigger that came while the read was outstanding is the containment's response,
        which carries no completion data and waits for nothing."""
        checked = 0
        for request in requests:
            expected = request.expected
            if request.channel != "ar" or expected is None or expected.kind != "mem_read" or not request.beats:
                continue
            port = expected.target.port
            posted = self.posted.get(port, [])
            pairs = []
            for entry in request.entries:
                for cpl, time in zip(entry.completions, entry.cpl_times):
                    pairs.append((cpl, time))
            if not pairs:
                continue
            first_beat = request.beats[0]
            last_beat = request.beats[-1]
            for index, (cpl, time) in enumerate(pairs):
                beat = first_beat if index == 0 else last_beat
                if self._contained_answer(request, beat):
                    self.stats["mmio_contained_answers"] += 1
                    continue
                waiting = [record for record in posted if not record.lost and record.entry.t_last < time
                           and (record.retire is None or record.retire.time >= beat.time)]
                if not waiting:
                    continue
                if int(cpl.attr) & TlpAttr.RO:
                    self.stats["mmio_relaxed_passes"] += 1
                    continue
                if int(cpl.attr) & TlpAttr.IDO and all(r.requester_id != cpl.completer_id for r in waiting):
                    self.stats["mmio_ido_passes"] += 1
                    continue
                record = waiting[0]
                when = "never" if record.retire is None else f"{record.retire.time:.1f} ns"
                self._error(f"port {port} MMIO read {request.burst.address:#x}: R beat at {beat.time:.1f} ns "
                            f"before the B ({when}) of the posted write {record.entry.tlp.address:#x} received "
                            f"at {record.entry.t_last:.1f} ns, ahead of the completion at {time:.1f} ns")
                break
            checked += 1
        self.stats["mmio_reads_checked"] = checked
        return checked

    def _contained_answer(self, request, beat):
        if not any(request.accepted < cut <= beat.time for cut in self.cuts):
            return False
        if beat.resp == rm.SLVERR:
            return True
        return request.err_okay and beat.resp == rm.OKAY and beat.data == ONES

    # flow control

    def check_credits(self, port, phy, since=0.0, expect_all_returned=True):
        """Posted credits the block returned to the endpoint: header credits never ahead of the TLPs that
        reached m_axi, never more than advertised available, and at the end exactly what was consumed."""
        init = {}
        updates = []
        for time, direction, dllp in phy.dllp_log:
            if direction != "tx" or time < since:
                continue
            name = dllp.type.name
            if name.startswith("INIT_FC1_") and name[9:] not in init:
                init[name[9:]] = (dllp.hdr_fc, dllp.data_fc)
            elif name == "UPDATE_FC_P" and "P" in init:
                updates.append((time, dllp.hdr_fc, dllp.data_fc))
        for cls, values in init.items():
            if values != ADVERTISED[cls]:
                self._error(f"port {port} advertised {cls} credits {values[0]}/{values[1]}, expected "
                            f"{ADVERTISED[cls][0]}/{ADVERTISED[cls][1]}")
        if "P" not in init:
            self._error(f"port {port}: no InitFC1 for posted credits seen")
            return None
        consumed = []
        for record in phy.rx_log:
            tlp = record.tlp
            if record.t_first is None or record.t_first < since:
                continue
            if tlp.is_message() or tlp_kind(tlp) in rm.MEM_WRITE_TYPES:
                consumed.append((record.t_first, *posted_credits(tlp)))
        # a header is freed no earlier than the first AW (or MSI AW) of its TLP. Data may move from the
        # receive queue into the master's write path before any handshake, so only its total is checked.
        freed = []
        for record in self.posted.get(port, []):
            header, data = posted_credits(record.entry.tlp)
            if record.issued is not None:
                freed.append((record.issued, header, data))
        for entry in self.link.rx:
            if entry.port != port or entry.t_last < since:
                continue
            kind = tlp_kind(entry.tlp)
            action = self.action(entry.tlp, port, entry.t_last)
            if action == "message" or (action == "drop" and kind in rm.MEM_WRITE_TYPES):
                data = (entry.tlp.length + 3) // 4 if kind in rm.MEM_WRITE_TYPES else 0
                freed.append((entry.t_last, 1, data))
        returned = [0, 0]
        last = list(init["P"])
        peak = [0, 0]
        for time, header, data in updates:
            for index, (value, modulus) in enumerate(((header, HDR_MOD), (data, DATA_MOD))):
                step = (value - last[index]) % modulus
                if step > modulus // 2:
                    self._error(f"port {port} UpdateFC P at {time:.1f} ns moves the limit back")
                    step = 0
                returned[index] += step
                last[index] = value
            used = [sum(c[1] for c in consumed if c[0] <= time), sum(c[2] for c in consumed if c[0] <= time)]
            free = [sum(f[1] for f in freed if f[0] <= time), sum(f[2] for f in freed if f[0] <= time)]
            for index, name in enumerate(("header", "data")):
                available = ADVERTISED["P"][index] + returned[index] - used[index]
                peak[index] = max(peak[index], available)
                if available > ADVERTISED["P"][index]:
                    self._error(f"port {port} UpdateFC P at {time:.1f} ns leaves {available} {name} credits "
                                f"available, more than the {ADVERTISED['P'][index]} advertised")
                if index == 0 and returned[index] > free[index]:
                    self._error(f"port {port} UpdateFC P at {time:.1f} ns returned {returned[index]} {name} credits, "
                                f"only {free[index]} were freed by then")
        total = [sum(c[1] for c in consumed), sum(c[2] for c in consumed)]
        if expect_all_returned and returned != total:
            self._error(f"port {port} returned {returned[0]} header and {returned[1]} data posted credits, the "
                        f"endpoint consumed {total[0]} and {total[1]}")
        self.stats[f"credits_returned{port}"] = tuple(returned)
        self.stats[f"credits_consumed{port}"] = tuple(total)
        return returned, total
