import logging
import random
import struct
from collections import deque

from cocotbext.pcie.core.dllp import Dllp, DllpType, crc16
from cocotbext.pcie.core.tlp import Tlp, TlpFmt, TlpType, TlpTc, TlpAttr, TlpAt
from cocotbext.pcie.core.utils import PcieId


class PhyError(AssertionError):
    pass


# link_state_e
DETECT, POLLING, CONFIGURATION, L0, RECOVERY, L0S, L1, L2, DISABLED, HOT_RESET = range(10)

SEQ_MOD = 4096
HDR_MOD = 256
DATA_MOD = 4096

# gen4 x4 after 128b/130b, bytes per 2 ns link cycle
GEN_RATE_BPS = {1: 2.5e9 * 8 / 10, 2: 5e9 * 8 / 10, 3: 8e9 * 128 / 130, 4: 16e9 * 128 / 130}
LINK_CLK_NS = 2.0


def wire_bytes_per_cycle(speed=4, width=4):
    return GEN_RATE_BPS[speed] * width / 8 * LINK_CLK_NS * 1e-9


# lcrc

LCRC_POLY = 0x04C11DB7


def _reverse8(value):
    return int(f"{value:08b}"[::-1], 2)


def lcrc_bitwise(data):
    """LCRC as PCI Express defines it: bit 0 of each byte enters first, seed all ones, the
    result is inverted and byte k of the field carries remainder bits 31-8k down to 24-8k with
    the highest one in bit 0."""
    crc = 0xFFFFFFFF
    for byte in data:
        for bit in range(8):
            feedback = ((crc >> 31) ^ (byte >> bit)) & 1
            crc = (crc << 1) & 0xFFFFFFFF
            if feedback:
                crc ^= LCRC_POLY
    crc ^= 0xFFFFFFFF
    return bytes(_reverse8((crc >> (24 - 8 * k)) & 0xFF) for k in range(4))


def _lcrc_table():
    # byte-wise table of the same register, kept in reflected form
    reflected_poly = int(f"{LCRC_POLY:032b}"[::-1], 2)
    table = []
    for value in range(256):
        crc = value
        for _ in range(8):
            crc = (crc >> 1) ^ reflected_poly if crc & 1 else crc >> 1
        table.append(crc)
    return table


_LCRC_TABLE = _lcrc_table()


def lcrc(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = (crc >> 8) ^ _LCRC_TABLE[(crc ^ byte) & 0xFF]
    return struct.pack("<I", crc ^ 0xFFFFFFFF)


def dllp_crc(dllp_bytes):
    return struct.pack("<H", (~crc16(dllp_bytes)) & 0xFFFF)


def dllp_crc_ok(raw6):
    return crc16(raw6) == 0x556F


# tlp with message support

MSG_TYPES = {
    TlpType.MSG_TO_RC, TlpType.MSG_ADDR, TlpType.MSG_ID, TlpType.MSG_BCAST, TlpType.MSG_LOCAL,
    TlpType.MSG_GATHER, TlpType.MSG_DATA_TO_RC, TlpType.MSG_DATA_ADDR, TlpType.MSG_DATA_ID,
    TlpType.MSG_DATA_BCAST, TlpType.MSG_DATA_LOCAL, TlpType.MSG_DATA_GATHER,
}

ROUTE_TO_RC, ROUTE_ADDR, ROUTE_ID, ROUTE_BCAST, ROUTE_LOCAL, ROUTE_GATHER = range(6)

MSG_ASSERT_INTA = 0x20
MSG_DEASSERT_INTA = 0x24
MSG_PM_AS_NAK = 0x14
MSG_PM_PME = 0x18
MSG_PME_TURN_OFF = 0x19
MSG_PME_TO_ACK = 0x1B
MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33
MSG_LTR = 0x10
MSG_VENDOR_0 = 0x7E
MSG_VENDOR_1 = 0x7F
MSG_UNLOCK = 0x00

DEFAULT_ROUTE = {
    MSG_PM_AS_NAK: ROUTE_LOCAL, MSG_PM_PME: ROUTE_TO_RC, MSG_PME_TURN_OFF: ROUTE_BCAST,
    MSG_PME_TO_ACK: ROUTE_GATHER, MSG_ERR_COR: ROUTE_TO_RC, MSG_ERR_NONFATAL: ROUTE_TO_RC,
    MSG_ERR_FATAL: ROUTE_TO_RC, MSG_LTR: ROUTE_LOCAL, MSG_VENDOR_0: ROUTE_TO_RC,
    MSG_VENDOR_1: ROUTE_TO_RC, MSG_UNLOCK: ROUTE_BCAST,
}
for _code in range(MSG_ASSERT_INTA, MSG_DEASSERT_INTA + 4):
    DEFAULT_ROUTE[_code] = ROUTE_LOCAL


def _is_message(fmt, type_):
    return fmt in (TlpFmt.FOUR_DW, TlpFmt.FOUR_DW_DATA) and (type_ & 0x18) == 0x10


class OnxTlp(Tlp):
    """cocotbext-pcie Tlp that also packs and unpacks message requests."""

    def __init__(self, tlp=None):
        super().__init__(tlp)
        self.msg_code = getattr(tlp, "msg_code", 0)
        self.msg_dw2 = getattr(tlp, "msg_dw2", 0)
        self.msg_dw3 = getattr(tlp, "msg_dw3", 0)

    def is_message(self):
        return _is_message(self.fmt, self.type)

    @property
    def routing(self):
        return self.type & 0x7

    @classmethod
    def create_message(cls, code, requester_id, routing=None, dw2=0, dw3=0, data=None):
        tlp = cls()
        if routing is None:
            routing = DEFAULT_ROUTE.get(code, ROUTE_LOCAL)
        tlp.fmt = TlpFmt.FOUR_DW_DATA if data else TlpFmt.FOUR_DW
        tlp.type = 0x10 | routing
        tlp.requester_id = requester_id
        tlp.msg_code = code
        tlp.msg_dw2 = dw2
        tlp.msg_dw3 = dw3
        if data:
            tlp.set_data(data)
        return tlp

    def _pack_dw0(self):
        dw = self.length & 0x3FF
        dw |= (self.at & 0x3) << 10
        dw |= (self.attr & 0x3) << 12
        dw |= bool(self.ep) << 14
        dw |= bool(self.td) << 15
        dw |= bool(self.th) << 16
        dw |= bool(self.ln) << 17
        dw |= (self.attr & 0x4) << 16
        dw |= (self.tag & 0x100) << 11
        dw |= (self.tc & 0x7) << 20
        dw |= (self.tag & 0x200) << 14
        dw |= (self.type & 0x1F) << 24
        dw |= (self.fmt & 0x7) << 29
        return dw

    def pack_header(self):
        if not self.is_message():
            return super().pack_header()
        pkt = bytearray(struct.pack(">L", self._pack_dw0()))
        dw = (int(self.requester_id) << 16) | ((self.tag & 0xFF) << 8) | (self.msg_code & 0xFF)
        pkt.extend(struct.pack(">LLL", dw, self.msg_dw2 & 0xFFFFFFFF, self.msg_dw3 & 0xFFFFFFFF))
        return pkt

    def check(self):
        if self.is_message():
            if self.has_data():
                return self.length * 4 == len(self.data)
            return self.length == 0
        return super().check()

    @classmethod
    def unpack_header(cls, pkt):
        dw0, = struct.unpack_from(">L", pkt, 0)
        fmt = (dw0 >> 29) & 0x7
        type_ = (dw0 >> 24) & 0x1F
        if not _is_message(fmt, type_):
            return cls(super().unpack_header(pkt))
        tlp = cls()
        tlp.fmt = fmt
        tlp.type = type_
        tlp.length = dw0 & 0x3FF
        tlp.at = TlpAt((dw0 >> 10) & 0x3)
        tlp.ep = bool(dw0 & 1 << 14)
        tlp.td = bool(dw0 & 1 << 15)
        tlp.th = bool(dw0 & 1 << 16)
        tlp.ln = bool(dw0 & 1 << 17)
        tlp.attr = TlpAttr(((dw0 >> 12) & 0x3) | ((dw0 >> 16) & 0x4))
        tlp.tc = TlpTc((dw0 >> 20) & 0x7)
        tlp.tag = ((dw0 >> 11) & 0x100) | ((dw0 >> 14) & 0x200)
        if fmt == TlpFmt.FOUR_DW_DATA and tlp.length == 0:
            tlp.length = 1024
        dw1, tlp.msg_dw2, tlp.msg_dw3 = struct.unpack_from(">LLL", pkt, 4)
        tlp.requester_id = PcieId.from_int(dw1 >> 16)
        tlp.tag |= (dw1 >> 8) & 0xFF
        tlp.msg_code = dw1 & 0xFF
        return tlp

    @classmethod
    def unpack(cls, pkt):
        tlp = cls.unpack_header(pkt)
        tlp.data = bytearray(pkt[tlp.get_header_size():])
        return tlp

    def __repr__(self):
        if self.is_message():
            return (f"{type(self).__name__}(msg code={self.msg_code:#04x}, routing={self.routing}, "
                    f"requester_id={self.requester_id!r}, dw2={self.msg_dw2:#x}, dw3={self.msg_dw3:#x}, "
                    f"data={bytes(self.data)!r})")
        return super().__repr__()


def tlp_class(tlp):
    """Flow control class of a decoded TLP: 'P', 'NP' or 'CPL'."""
    if tlp.is_message():
        return "P"
    return tlp.get_fc_type().name


def tlp_data_credits(tlp):
    return (tlp.get_payload_size_dw() + 3) // 4 if tlp.has_data() else 0


def tlp_wire_bytes(size_dw):
    # framing 4, sequence 2, lcrc 4
    return 10 + 4 * size_dw


# packets and framing

class Packet:
    """A TLP (sequence dword, TLP bytes, LCRC) or a DLLP (4 bytes and CRC) as raw wire bytes."""

    __slots__ = ("kind", "raw", "nullified", "framing_error", "seq", "tlp", "dllp", "replay", "t_first",
                 "t_last")

    def __init__(self, kind, raw, nullified=False, framing_error=False):
        self.kind = kind
        self.raw = bytes(raw)
        self.nullified = nullified
        self.framing_error = framing_error
        self.seq = None
        self.tlp = None
        self.dllp = None
        self.replay = False
        self.t_first = None
        self.t_last = None

    def copy(self):
        other = Packet(self.kind, self.raw, self.nullified, self.framing_error)
        for name in ("seq", "tlp", "dllp", "replay", "t_first", "t_last"):
            setattr(other, name, getattr(self, name))
        return other

    @property
    def wire_bytes(self):
        if self.kind == "dllp":
            return 8
        return len(self.raw) + 4 - 2

    def __repr__(self):
        if self.kind == "dllp":
            return f"Packet(dllp {self.dllp!r})"
        return f"Packet(tlp seq={self.seq} {len(self.raw)} bytes)"


def invert(data):
    return bytes(byte ^ 0xFF for byte in data)


def make_tlp_packet(seq, tlp_bytes, bad_lcrc=False, nullified=False):
    head = bytes([(seq >> 8) & 0x0F, seq & 0xFF])
    crc = bytearray(lcrc(head + bytes(tlp_bytes)))
    if nullified:
        crc = bytearray(invert(crc))
    if bad_lcrc:
        crc[0] ^= 0x01
    packet = Packet("tlp", head + b"\x00\x00" + bytes(tlp_bytes) + bytes(crc), nullified)
    packet.seq = seq
    return packet


def make_dllp_packet(dllp, bad_crc=False):
    raw = bytearray(dllp.pack_crc())
    if bad_crc:
        raw[5] ^= 0x80
    packet = Packet("dllp", raw)
    packet.dllp = dllp
    return packet


def packet_tlp_bytes(packet):
    return packet.raw[4:-4]


def packet_lcrc_ok(packet):
    raw = packet.raw
    return lcrc(raw[0:2] + raw[4:-4]) == raw[-4:]


def packet_nullified_ok(packet):
    raw = packet.raw
    return invert(lcrc(raw[0:2] + raw[4:-4])) == raw[-4:]


def nullify(packet):
    """The packet ended with EDB. Its LCRC field is inverted, so a good packet carries exactly the
    inverted LCRC and a corrupted one does not."""
    other = packet.copy()
    other.raw = packet.raw[:-4] + invert(packet.raw[-4:])
    other.nullified = True
    return other


def corrupt(packet):
    """Flip one bit of the LCRC or DLLP CRC, so the receiver must reject it."""
    raw = bytearray(packet.raw)
    raw[-1] ^= 0x40
    other = packet.copy()
    other.raw = bytes(raw)
    return other


class Beat:
    """One beat of the packet interface. error is the framing-error flag and nullify the EDB end of a
    TLP (phy_rx_error_i and phy_rx_nullify_i, or phy_tx_nullify_o)."""

    __slots__ = ("data", "sop", "eop", "dllp", "last_dws", "error", "nullify")

    def __init__(self, data=0, sop=0, eop=0, dllp=0, last_dws=0, error=0, nullify=0):
        self.data = data
        self.sop = sop
        self.eop = eop
        self.dllp = dllp
        self.last_dws = last_dws
        self.error = error
        self.nullify = nullify

    def __repr__(self):
        return (f"Beat({self.data:032x} sop={self.sop} eop={self.eop} dllp={self.dllp} "
                f"last_dws={self.last_dws} error={self.error} nullify={self.nullify})")


def frame(packet):
    if packet.kind == "dllp":
        return [Beat(int.from_bytes(packet.raw + bytes(10), "little"), 1, 1, 1, 2, int(packet.framing_error))]
    raw = packet.raw
    dws = len(raw) // 4
    beats = []
    for start in range(0, len(raw), 16):
        chunk = raw[start:start + 16]
        beats.append(Beat(int.from_bytes(chunk.ljust(16, b"\x00"), "little")))
    beats[0].sop = 1
    beats[-1].eop = 1
    beats[-1].last_dws = dws - 4 * (len(beats) - 1)
    beats[-1].nullify = int(packet.nullified)
    beats[-1].error = int(packet.framing_error)
    return beats


class Deframer:
    """Rebuilds packets from beats and checks the framing rules of the packet interface."""

    def __init__(self, name):
        self.name = name
        self.buffer = None
        self.t_first = None

    def reset(self):
        self.buffer = None

    @property
    def in_packet(self):
        return self.buffer is not None

    def push(self, beat, now):
        data = beat.data.to_bytes(16, "little")
        if beat.dllp:
            if not (beat.sop and beat.eop):
                raise PhyError(f"{self.name}: DLLP beat without sop and eop: {beat!r}")
            if beat.last_dws != 2:
                raise PhyError(f"{self.name}: DLLP beat with last_dws {beat.last_dws}")
            if self.buffer is not None:
                raise PhyError(f"{self.name}: DLLP beat inside a TLP")
            if any(data[6:]):
                raise PhyError(f"{self.name}: DLLP beat with non-zero bytes 6 to 15: {beat!r}")
            packet = Packet("dllp", data[:6], framing_error=bool(beat.error))
            packet.t_first = packet.t_last = now
            return packet
        if beat.sop:
            if self.buffer is not None:
                raise PhyError(f"{self.name}: sop inside a TLP")
            self.buffer = bytearray()
            self.t_first = now
        elif self.buffer is None:
            raise PhyError(f"{self.name}: beat outside a packet: {beat!r}")
        if beat.eop:
            if not 1 <= beat.last_dws <= 4:
                raise PhyError(f"{self.name}: last_dws {beat.last_dws} on eop")
            self.buffer.extend(data[:4 * beat.last_dws])
            raw = bytes(self.buffer)
            self.buffer = None
            if len(raw) < 4 * 5:
                raise PhyError(f"{self.name}: TLP of {len(raw) // 4} dwords is too short")
            if raw[0] & 0xF0 or raw[2] or raw[3]:
                raise PhyError(f"{self.name}: sequence dword {raw[:4].hex()} has non-zero reserved bits")
            packet = Packet("tlp", raw, bool(beat.nullify), bool(beat.error))
            packet.seq = ((raw[0] & 0x0F) << 8) | raw[1]
            packet.t_first = self.t_first
            packet.t_last = now
            return packet
        self.buffer.extend(data)
        return None


def expected_tlp_dwords(tlp_bytes):
    """Header plus payload dwords from the length field, or None when unknown."""
    dw0, = struct.unpack_from(">L", tlp_bytes, 0)
    fmt = (dw0 >> 29) & 0x7
    length = dw0 & 0x3FF
    header = 4 if fmt & 1 else 3
    if fmt & 0x4:
        return None
    if fmt & 0x2:
        return header + (length or 1024)
    return header


# injection

INJECT_KINDS = ("drop", "corrupt", "dup", "delay", "nullify", "framing")


class Injector:
    """Faults on one direction of the link. Each kind has a probability, and one-shot faults are
    scheduled against a packet filter ('tlp', 'dllp', 'ack', 'nak', 'updatefc', 'initfc', 'pm'
    or a callable)."""

    def __init__(self, rng):
        self.rng = rng
        self.probability = dict.fromkeys(INJECT_KINDS, 0.0)
        self.delay_cycles = (1, 64)
        self.filter = None
        self.one_shots = []
        self.counts = dict.fromkeys(INJECT_KINDS, 0)

    def set(self, **probabilities):
        for kind, value in probabilities.items():
            if kind not in self.probability:
                raise ValueError(f"unknown fault {kind}")
            self.probability[kind] = value

    def clear(self):
        self.probability = dict.fromkeys(INJECT_KINDS, 0.0)
        self.one_shots = []

    def schedule(self, kind, match="tlp", count=1, skip=0, delay=None):
        if kind not in INJECT_KINDS:
            raise ValueError(f"unknown fault {kind}")
        self.one_shots.append({"kind": kind, "match": match, "count": count, "skip": skip, "delay": delay})

    @staticmethod
    def matches(packet, match):
        if callable(match):
            return match(packet)
        if match == "any":
            return True
        if match == "tlp":
            return packet.kind == "tlp"
        if packet.kind != "dllp":
            return False
        if match == "dllp":
            return True
        dllp_type = packet.raw[0]
        if match == "ack":
            return dllp_type == DllpType.ACK
        if match == "nak":
            return dllp_type == DllpType.NAK
        if match == "updatefc":
            return dllp_type & 0xC0 == 0x80
        if match == "initfc":
            return dllp_type & 0xC0 in (0x40, 0xC0) and dllp_type & 0x30 != 0x30
        if match == "pm":
            return dllp_type & 0xF8 == 0x20
        raise ValueError(f"unknown packet filter {match}")

    def apply(self, packet):
        """Returns a list of (packet, extra delay) to deliver."""
        faults = set()
        delay = 0
        for shot in list(self.one_shots):
            if self.matches(packet, shot["match"]):
                if shot["skip"]:
                    shot["skip"] -= 1
                    continue
                faults.add(shot["kind"])
                if shot["kind"] == "delay":
                    delay = shot["delay"] or self.delay_cycles[1]
                shot["count"] -= 1
                if shot["count"] <= 0:
                    self.one_shots.remove(shot)
        if self.filter is None or self.matches(packet, self.filter):
            for kind, probability in self.probability.items():
                if probability and self.rng.random() < probability:
                    faults.add(kind)
                    if kind == "delay":
                        delay = self.rng.randint(*self.delay_cycles)
        for kind in faults:
            self.counts[kind] += 1
        if "drop" in faults:
            return []
        if "corrupt" in faults:
            packet = corrupt(packet)
        if "nullify" in faults and packet.kind == "tlp" and not packet.nullified:
            packet = nullify(packet)
        if "framing" in faults:
            packet = packet.copy()
            packet.framing_error = True
        out = [(packet, delay)]
        if "dup" in faults:
            out.append((packet, delay))
        return out


# data link layer

class FcCredit:
    """One credit type (header or data) of one class, both transmit and receive counters."""

    def __init__(self, modulus, advertise):
        self.modulus = modulus
        self.advertise = advertise
        self.reset()

    def reset(self):
        self.tx_infinite = True
        self.tx_limit = 0
        self.tx_initial = 0
        self.tx_consumed = 0
        self.rx_allocated = self.advertise % self.modulus
        self.rx_received = 0
        self.rx_freed = 0

    def tx_init(self, value):
        self.tx_infinite = value == 0
        self.tx_limit = value
        self.tx_initial = value

    def tx_ok(self, amount):
        if self.tx_infinite:
            return True
        return (self.tx_limit - (self.tx_consumed + amount)) % self.modulus <= self.modulus // 2

    def tx_consume(self, amount):
        self.tx_consumed = (self.tx_consumed + amount) % self.modulus

    @property
    def rx_infinite(self):
        return self.advertise == 0

    def rx_consume(self, amount):
        """Returns False when the partner overdraws the advertised credits."""
        if self.rx_infinite:
            return True
        self.rx_received = (self.rx_received + amount) % self.modulus
        return (self.rx_allocated - self.rx_received) % self.modulus <= self.modulus // 2

    def rx_release(self, amount):
        if not self.rx_infinite:
            self.rx_allocated = (self.rx_allocated + amount) % self.modulus
            self.rx_freed += amount


FC_CLASSES = ("P", "NP", "CPL")
INIT_FC1 = {"P": DllpType.INIT_FC1_P, "NP": DllpType.INIT_FC1_NP, "CPL": DllpType.INIT_FC1_CPL}
INIT_FC2 = {"P": DllpType.INIT_FC2_P, "NP": DllpType.INIT_FC2_NP, "CPL": DllpType.INIT_FC2_CPL}
UPDATE_FC = {"P": DllpType.UPDATE_FC_P, "NP": DllpType.UPDATE_FC_NP, "CPL": DllpType.UPDATE_FC_CPL}
FC_TYPE_CLASS = {}
for _cls in FC_CLASSES:
    FC_TYPE_CLASS[INIT_FC1[_cls]] = (_cls, 1)
    FC_TYPE_CLASS[INIT_FC2[_cls]] = (_cls, 2)
    FC_TYPE_CLASS[UPDATE_FC[_cls]] = (_cls, 0)

PM_DLLPS = {DllpType.PM_ENTER_L1, DllpType.PM_ENTER_L23, DllpType.PM_ACT_ST_REQ_L1, DllpType.PM_REQ_ACK}


class DataLinkLayer:
    """Cycle-based PCI Express data link layer of one side of a link.

    The owner calls tick() once a link cycle, next_packet() whenever its transmitter is free and
    receive() for every packet off the wire. The transaction layer above submits decoded TLPs
    with submit() and gets received ones through on_tlp(tlp, packet); it returns their credits
    with release(tlp). Protocol faults by the partner go to on_error(message)."""

    def __init__(self, name, credits=(32, 256, 32, 0, 0, 0), ack_latency=64, replay_timeout=600,
                 update_fc_latency=32, update_fc_period=4000, init_fc_interval=24,
                 replay_tlps=2048, log=None):
        self.name = name
        self.log = log or logging.getLogger(f"cocotb.dll.{name}")
        self.ack_latency = ack_latency
        self.replay_timeout = replay_timeout
        self.update_fc_latency = update_fc_latency
        self.update_fc_period = update_fc_period
        self.init_fc_interval = init_fc_interval
        self.replay_tlps = replay_tlps
        self.fc = {}
        for index, cls in enumerate(FC_CLASSES):
            self.fc[cls] = (FcCredit(HDR_MOD, credits[2 * index]), FcCredit(DATA_MOD, credits[2 * index + 1]))
        self.on_tlp = None
        self.on_error = None
        self.on_pm_dllp = None
        self.on_replay_rollover = None
        self.on_tx_tlp = None
        self.tx_queue = deque()
        # set by a test to hold owed Acks back
        self.ack_withheld = False
        self.stats = dict.fromkeys(
            ("bad_tlp", "bad_dllp", "duplicate", "out_of_sequence", "nak_sent", "ack_sent", "naks",
             "replays", "replay_timeouts", "rollovers", "nullified", "tlps_sent", "tlps_received"), 0)
        self.reset()

    # state

    def reset(self, flush=True):
        self.state = "inactive"
        self.now = 0
        self.next_tx_seq = 0
        self.acked_seq = SEQ_MOD - 1
        self.replay_buffer = deque()
        self.replay_index = None
        self.replay_timer = None
        self.replay_num = 0
        self.next_rx_seq = 0
        self.nak_scheduled = False
        self.nak_owed = False
        self.ack_owed = False
        self.ack_now = False
        self.ack_timer = None
        for header, data in self.fc.values():
            header.reset()
            data.reset()
        self.fi1 = set()
        self.init_phase = 1
        self.init_next = 0
        self.init_wait = 0
        self.update_due = {cls: None for cls in FC_CLASSES}
        self.update_last = {cls: 0 for cls in FC_CLASSES}
        self.pm_dllp = None
        self.pm_repeat = 64
        self.pm_wait = 0
        self.pm_once = deque()
        self.block_tlps = False
        if flush:
            self.tx_queue.clear()

    def start(self):
        """Link up: begin flow control initialization."""
        self.reset(flush=False)
        self.state = "init"

    def stop(self):
        self.reset()

    @property
    def active(self):
        return self.state == "active"

    @property
    def unacked(self):
        return len(self.replay_buffer)

    def idle(self):
        """Nothing to send and nothing owed."""
        return (not self.tx_queue and not self.replay_buffer and not self.ack_owed
                and not self.nak_owed and self.replay_index is None)

    def _error(self, message):
        self.log.error("%s: %s", self.name, message)
        if self.on_error:
            self.on_error(message)

    # transaction layer interface

    def submit(self, tlp):
        self.tx_queue.append(tlp)

    def release(self, tlp):
        cls = tlp_class(tlp)
        header, data = self.fc[cls]
        header.rx_release(1)
        data.rx_release(tlp_data_credits(tlp))
        if not (header.rx_infinite and data.rx_infinite) and self.update_due[cls] is None:
            self.update_due[cls] = self.now + self.update_fc_latency

    def send_pm_dllp(self, dllp_type, repeat=True):
        """Send a PM DLLP once, or repeat it until stop_pm_dllp()."""
        if repeat:
            self.pm_dllp = dllp_type
            self.pm_wait = 0
        else:
            self.pm_once.append(dllp_type)

    def stop_pm_dllp(self):
        self.pm_dllp = None

    # timers

    def tick(self):
        self.now += 1
        if self.state == "inactive":
            return
        if self.replay_timer is not None and self.replay_index is None:
            self.replay_timer += 1
            if self.replay_timer >= self.replay_timeout:
                self.stats["replay_timeouts"] += 1
                self._start_replay("timeout")
        if self.ack_timer is not None:
            self.ack_timer += 1
        if self.init_wait:
            self.init_wait -= 1
        if self.pm_wait:
            self.pm_wait -= 1

    # transmit

    def _start_replay(self, reason):
        if not self.replay_buffer:
            self.replay_timer = None
            return
        self.replay_num += 1
        self.stats["replays"] += 1
        if self.replay_num >= 4:
            self.stats["rollovers"] += 1
            self.replay_num = 0
            if self.on_replay_rollover:
                self.on_replay_rollover()
        self.log.debug("%s: replay (%s) from seq %d, %d TLPs", self.name, reason,
                       self.replay_buffer[0][0], len(self.replay_buffer))
        self.replay_index = 0
        self.replay_timer = 0

    def _dllp(self, dllp_type, **fields):
        dllp = Dllp()
        dllp.type = dllp_type
        for key, value in fields.items():
            setattr(dllp, key, value)
        return make_dllp_packet(dllp)

    def _fc_dllp(self, dllp_type, cls):
        header, data = self.fc[cls]
        return self._dllp(dllp_type, hdr_fc=header.rx_allocated % HDR_MOD, data_fc=data.rx_allocated % DATA_MOD)

    def _pick_tlp(self):
        # posted requests may pass blocked others; nothing passes an older blocked posted request
        for index, tlp in enumerate(self.tx_queue):
            cls = tlp_class(tlp)
            header, data = self.fc[cls]
            if header.tx_ok(1) and data.tx_ok(tlp_data_credits(tlp)):
                del self.tx_queue[index]
                header.tx_consume(1)
                data.tx_consume(tlp_data_credits(tlp))
                return tlp
            if cls == "P":
                return None
        return None

    def next_packet(self):
        if self.state == "inactive":
            return None

        if self.nak_owed:
            self.nak_owed = False
            self.stats["nak_sent"] += 1
            return self._dllp(DllpType.NAK, seq=(self.next_rx_seq - 1) % SEQ_MOD)
        if self.ack_owed and not self.ack_withheld and (self.ack_now or self.ack_timer >= self.ack_latency):
            self.ack_owed = False
            self.ack_now = False
            self.ack_timer = None
            self.stats["ack_sent"] += 1
            return self._dllp(DllpType.ACK, seq=(self.next_rx_seq - 1) % SEQ_MOD)

        if self.state == "init":
            if self.init_wait:
                return None
            cls = FC_CLASSES[self.init_next]
            self.init_next = (self.init_next + 1) % 3
            if self.init_next == 0:
                self.init_wait = self.init_fc_interval
            dllp_type = INIT_FC1[cls] if self.init_phase == 1 else INIT_FC2[cls]
            return self._fc_dllp(dllp_type, cls)

        for cls in FC_CLASSES:
            due = self.update_due[cls]
            if due is not None and self.now >= due:
                self.update_due[cls] = None
                self.update_last[cls] = self.now
                return self._fc_dllp(UPDATE_FC[cls], cls)

        if self.pm_once:
            return self._dllp(self.pm_once.popleft())
        if self.pm_dllp is not None and not self.pm_wait:
            self.pm_wait = self.pm_repeat
            return self._dllp(self.pm_dllp)

        if self.replay_index is not None:
            seq, tlp_bytes, tag = self.replay_buffer[self.replay_index]
            self.replay_index += 1
            if self.replay_index >= len(self.replay_buffer):
                self.replay_index = None
                self.replay_timer = 0
            packet = make_tlp_packet(seq, tlp_bytes)
            packet.tlp = tag
            packet.replay = True
            return packet

        if not self.block_tlps and len(self.replay_buffer) < self.replay_tlps:
            tlp = self._pick_tlp()
            if tlp is not None:
                seq = self.next_tx_seq
                self.next_tx_seq = (seq + 1) % SEQ_MOD
                tlp_bytes = bytes(tlp.pack())
                self.replay_buffer.append((seq, tlp_bytes, tlp))
                if self.replay_timer is None:
                    self.replay_timer = 0
                packet = make_tlp_packet(seq, tlp_bytes)
                packet.tlp = tlp
                self.stats["tlps_sent"] += 1
                if self.on_tx_tlp:
                    self.on_tx_tlp(tlp, packet)
                    self.replay_buffer[-1] = (seq, tlp_bytes, packet.tlp)
                return packet

        for cls in FC_CLASSES:
            header, data = self.fc[cls]
            if header.rx_infinite and data.rx_infinite:
                continue
            if self.now - self.update_last[cls] >= self.update_fc_period:
                self.update_last[cls] = self.now
                return self._fc_dllp(UPDATE_FC[cls], cls)
        return None

    # receive

    def receive(self, packet):
        if self.state == "inactive":
            return
        if packet.kind == "dllp":
            self._receive_dllp(packet)
        else:
            self._receive_tlp(packet)

    def _schedule_nak(self):
        if not self.nak_scheduled:
            self.nak_scheduled = True
            self.nak_owed = True
            self.ack_owed = False
            self.ack_timer = None

    def _receive_tlp(self, packet):
        if packet.framing_error:
            self.stats["bad_tlp"] += 1
            self._schedule_nak()
            return
        if packet.nullified:
            if packet_nullified_ok(packet):
                self.stats["nullified"] += 1
                return
            # ended with EDB but the LCRC is not the inverted one: a bad TLP
            self.stats["bad_tlp"] += 1
            self._schedule_nak()
            return
        if not packet_lcrc_ok(packet):
            self.stats["bad_tlp"] += 1
            self._schedule_nak()
            return
        seq = ((packet.raw[0] & 0x0F) << 8) | packet.raw[1]
        if seq != self.next_rx_seq:
            if (self.next_rx_seq - 1 - seq) % SEQ_MOD < 2048:
                self.stats["duplicate"] += 1
                self.ack_owed = True
                self.ack_now = True
            else:
                self.stats["out_of_sequence"] += 1
                self._schedule_nak()
            return
        if self.state == "init":
            if self.init_phase == 1:
                self._error(f"TLP seq {seq} received before flow control initialization")
                return
            self._go_active()
        tlp_bytes = packet_tlp_bytes(packet)
        try:
            tlp = OnxTlp.unpack(tlp_bytes)
        except Exception as exc:
            self._error(f"undecodable TLP seq {seq} ({exc}): {tlp_bytes.hex()}")
            tlp = None
        self.next_rx_seq = (seq + 1) % SEQ_MOD
        self.nak_scheduled = False
        self.ack_owed = True
        if self.ack_timer is None:
            self.ack_timer = 0
        self.stats["tlps_received"] += 1
        if tlp is None:
            return
        cls = tlp_class(tlp)
        header, data = self.fc[cls]
        header_ok = header.rx_consume(1)
        data_ok = data.rx_consume(tlp_data_credits(tlp))
        if not (header_ok and data_ok):
            self._error(f"credit overdraw in class {cls} by TLP seq {seq}: {tlp!r}")
        tlp.seq = seq
        if self.on_tlp:
            self.on_tlp(tlp, packet)

    def _receive_dllp(self, packet):
        if not dllp_crc_ok(packet.raw):
            self.stats["bad_dllp"] += 1
            return
        try:
            dllp = Dllp.unpack(packet.raw[:4])
        except Exception:
            self._error(f"undecodable DLLP {packet.raw.hex()}")
            return
        packet.dllp = dllp
        if dllp.type in (DllpType.ACK, DllpType.NAK):
            self._ack_nak(dllp)
        elif dllp.type in FC_TYPE_CLASS:
            self._fc_dllp_received(dllp)
        elif dllp.type in PM_DLLPS:
            if self.on_pm_dllp:
                self.on_pm_dllp(dllp)
        elif dllp.type == DllpType.NOP:
            pass
        else:
            self._error(f"unexpected DLLP {dllp!r}")

    def _ack_nak(self, dllp):
        if self.state != "active":
            return
        outstanding = (self.next_tx_seq - 1 - self.acked_seq) % SEQ_MOD
        progress = (dllp.seq - self.acked_seq) % SEQ_MOD
        if progress > outstanding:
            self._error(f"{dllp.type.name} for seq {dllp.seq} outside the outstanding range "
                        f"({(self.acked_seq + 1) % SEQ_MOD} to {(self.next_tx_seq - 1) % SEQ_MOD})")
            return
        for _ in range(progress):
            self.replay_buffer.popleft()
            if self.replay_index is not None:
                self.replay_index = max(0, self.replay_index - 1)
        self.acked_seq = dllp.seq
        if progress:
            self.replay_num = 0
            self.replay_timer = 0 if self.replay_buffer else None
        if self.replay_index is not None and self.replay_index >= len(self.replay_buffer):
            self.replay_index = None
        if dllp.type == DllpType.NAK:
            self.stats["naks"] += 1
            self._start_replay("nak")

    def _go_active(self):
        # One UpdateFC per class right away: a partner that took our InitFC2 while still in
        # FC_INIT1 needs another InitFC2 or UpdateFC to finish its own initialization.
        self.state = "active"
        for cls in FC_CLASSES:
            self.update_due[cls] = self.now

    def _fc_dllp_received(self, dllp):
        cls, phase = FC_TYPE_CLASS[dllp.type]
        header, data = self.fc[cls]
        if self.state == "init":
            if phase in (1, 2) and self.init_phase == 1:
                header.tx_init(dllp.hdr_fc)
                data.tx_init(dllp.data_fc)
                self.fi1.add(cls)
                if len(self.fi1) == 3:
                    self.init_phase = 2
                    self.init_next = 0
                    self.init_wait = 0
            elif self.init_phase == 2 and phase in (0, 2):
                self._go_active()
            return
        if self.state == "active" and phase == 0:
            if header.tx_infinite and dllp.hdr_fc != 0 or data.tx_infinite and dllp.data_fc != 0:
                self._error(f"UpdateFC {cls} with a value for an infinite credit type: {dllp!r}")
                return
            if not header.tx_infinite:
                header.tx_limit = dllp.hdr_fc
            if not data.tx_infinite:
                data.tx_limit = dllp.data_fc


# physical layer model behind one root port

class TlpRecord:
    __slots__ = ("tlp", "seq", "t_first", "t_last", "raw", "port")

    def __init__(self, tlp, seq, t_first, t_last, raw, port):
        self.tlp = tlp
        self.seq = seq
        self.t_first = t_first
        self.t_last = t_last
        self.raw = raw
        self.port = port

    def __repr__(self):
        return f"TlpRecord(port={self.port} seq={self.seq} t={self.t_first}..{self.t_last} {self.tlp!r})"


PHY_OUTPUTS = {
    "phy_tx_valid_o": 1, "phy_tx_data_o": 128, "phy_tx_sop_o": 1, "phy_tx_eop_o": 1, "phy_tx_dllp_o": 1,
    "phy_tx_last_dws_o": 3, "phy_link_disable_o": 1, "phy_retrain_o": 1, "phy_pm_req_o": 2,
    "clkreq_n_oe_o": 1, "perst_n_o": 1,
}
# sampled when the block has them
PHY_OPTIONAL_OUTPUTS = {"phy_tx_nullify_o": 1}
PHY_BEAT_OUTPUTS = {"phy_tx_data_o", "phy_tx_sop_o", "phy_tx_eop_o", "phy_tx_dllp_o", "phy_tx_last_dws_o",
                    "phy_tx_nullify_o"}
PHY_INPUTS = {
    "phy_tx_ready_i": 1, "phy_rx_valid_i": 1, "phy_rx_data_i": 128, "phy_rx_sop_i": 1, "phy_rx_eop_i": 1,
    "phy_rx_dllp_i": 1, "phy_rx_last_dws_i": 3, "phy_rx_error_i": 1, "phy_rx_nullify_i": 1, "phy_link_up_i": 1,
    "phy_link_state_i": 4, "phy_link_speed_i": 3, "phy_link_width_i": 3, "phy_retrain_ack_i": 1,
    "phy_pm_ack_i": 1, "clkreq_n_i": 1, "wake_n_i": 1,
}
PHY_INPUT_RESET = {"clkreq_n_i": 1, "wake_n_i": 1}
# driven when the block has them; a block without phy_rx_nullify_i takes the EDB end of a TLP on
# phy_rx_error_i, as the earlier receive interface did
PHY_OPTIONAL_INPUTS = {"phy_rx_nullify_i"}
DISABLE_WAIT_CYCLES = 64
PM_PINS = ("pm_req", "pm_ack", "clkreq_oe", "clkreq_line", "perst_n", "state")


def _value(handle):
    value = handle.value
    try:
        return value.to_unsigned()
    except AttributeError:
        return int(value)
    except ValueError:
        text = str(value).lower().replace("x", "0").replace("z", "0").replace("u", "0")
        text = text.replace("w", "0").replace("l", "0").replace("h", "1").replace("-", "0")
        return int(text, 2)


def _reader(handle):
    """Reader of a signal's value as _value gives it. The bit string straight from the simulator
    skips building a LogicArray, and anything but 0 and 1 takes the slow path."""
    raw = getattr(handle, "_handle", None)
    if raw is None or not hasattr(raw, "get_signal_val_binstr"):
        return lambda: _value(handle)
    binstr = raw.get_signal_val_binstr

    def read():
        try:
            return int(binstr(), 2)
        except ValueError:
            return _value(handle)
    return read


class PhyBus:
    """Samples the packed per-port packet interface once a link cycle and drives the inputs of
    every port, so each vector is written exactly once a cycle."""

    def __init__(self, dut, num_ports, clock):
        self.dut = dut
        self.num_ports = num_ports
        self.clock = clock
        self.output_widths = dict(PHY_OUTPUTS)
        for name, width in PHY_OPTIONAL_OUTPUTS.items():
            if hasattr(dut, name):
                self.output_widths[name] = width
        self.outputs = {name: getattr(dut, name) for name in self.output_widths}
        self.input_names = [name for name in PHY_INPUTS if name not in PHY_OPTIONAL_INPUTS or hasattr(dut, name)]
        self.inputs = {name: getattr(dut, name) for name in self.input_names}
        self.merge_nullify = "phy_rx_nullify_i" not in self.inputs
        self.phys = [None] * num_ports
        self.drive = {name: [PHY_INPUT_RESET.get(name, 0)] * num_ports for name in PHY_INPUTS}
        self.driven = {}
        # fields of each input as last packed, so an unchanged vector is not packed again
        self._packed_fields = {}
        self.cycle = 0
        self._task = None

    def attach(self, phy):
        self.phys[phy.port] = phy

    def initial(self):
        for name in self.input_names:
            value = self._pack(name)
            self.inputs[name].value = value
            self.driven[name] = value
            self._packed_fields[name] = self._fields_key(name)

    def _fields_key(self, name):
        if name == "phy_rx_error_i" and self.merge_nullify:
            return (list(self.drive[name]), list(self.drive["phy_rx_nullify_i"]))
        return list(self.drive[name])

    def _pack(self, name):
        width = PHY_INPUTS[name]
        fields = self.drive[name]
        if name == "phy_rx_error_i" and self.merge_nullify:
            fields = [error | nullify for error, nullify in zip(fields, self.drive["phy_rx_nullify_i"])]
        value = 0
        for port, field in enumerate(fields):
            value |= (field & ((1 << width) - 1)) << (port * width)
        return value

    def start(self):
        import cocotb
        if self._task is None:
            self.initial()
            self._task = cocotb.start_soon(self._run())

    def _drive_inputs(self):
        drive = self.drive
        packed = self._packed_fields
        merged = "phy_rx_error_i" if self.merge_nullify else None
        for name in self.input_names:
            if name == merged:
                key = (drive[name], drive["phy_rx_nullify_i"])
                if packed.get(name) == key:
                    continue
                packed[name] = (list(key[0]), list(key[1]))
            else:
                fields = drive[name]
                if packed.get(name) == fields:
                    continue
                packed[name] = fields.copy()
            value = self._pack(name)
            if self.driven.get(name) != value:
                self.inputs[name].value = value
                self.driven[name] = value

    async def _run(self):
        from cocotb.triggers import RisingEdge
        from cocotb.simtime import get_sim_time
        edge = RisingEdge(self.clock)
        read_valid = _reader(self.outputs["phy_tx_valid_o"])
        # the other outputs the model needs every cycle, and the beat outputs it needs only with valid
        side = [(name, _reader(handle)) for name, handle in self.outputs.items()
                if name not in PHY_BEAT_OUTPUTS and name != "phy_tx_valid_o"]
        beats = [(name, _reader(handle)) for name, handle in self.outputs.items() if name in PHY_BEAT_OUTPUTS]
        lanes = {name: [(port * width, (1 << width) - 1) for port in range(self.num_ports)]
                 for name, width in self.output_widths.items()}
        valid_lanes = lanes["phy_tx_valid_o"]
        side_lanes = [(name, lanes[name]) for name, _ in side]
        side_reads = [read for _, read in side]
        beat_lanes = [(name, lanes[name]) for name, _ in beats]
        idle_beat = {name: 0 for name, _ in beats}
        side_last = None
        side_fields = None
        # the outputs of a port without a beat, built again only when a side output changes. The models
        # read a cycle's outputs and keep none of them, so one dictionary serves every such cycle.
        idle_fields = None
        while True:
            await edge
            self.cycle += 1
            now = get_sim_time("ns")
            valid = read_valid()
            side_values = [read() for read in side_reads]
            if side_values != side_last:
                side_last = side_values
                side_fields = []
                idle_fields = []
                for port in range(self.num_ports):
                    fields = {}
                    for (name, port_lanes), value in zip(side_lanes, side_values):
                        shift, mask = port_lanes[port]
                        fields[name] = (value >> shift) & mask
                    side_fields.append(fields)
                    idle = {"phy_tx_valid_o": 0}
                    idle.update(fields)
                    idle.update(idle_beat)
                    idle_fields.append(idle)
            beat_values = [read() for _, read in beats] if valid else None
            for phy in self.phys:
                if phy is None:
                    continue
                port = phy.port
                shift, mask = valid_lanes[port]
                port_valid = (valid >> shift) & mask
                if not port_valid:
                    # beat outputs count only with valid
                    phy.cycle(idle_fields[port], now)
                    continue
                fields = {"phy_tx_valid_o": port_valid}
                fields.update(side_fields[port])
                for (name, port_lanes), value in zip(beat_lanes, beat_values):
                    shift, mask = port_lanes[port]
                    fields[name] = (value >> shift) & mask
                phy.cycle(fields, now)
            self._drive_inputs()


class EndpointPort:
    """Stands in for cocotbext-pcie's port: the device hands plain TLPs to the model's data link
    layer and gets plain TLPs back."""

    def __init__(self, phy):
        self.phy = phy
        self.log = None
        self.parent = None
        self.rx_handler = None

    async def send(self, tlp):
        self.phy.ep_submit(tlp)

    def connect(self, other):
        raise RuntimeError("the endpoint port is wired to the packet interface model")


def make_endpoint_device(phy, functions):
    from cocotbext.pcie.core import Device, Endpoint

    class EndpointDevice(Device):
        # Device.__init__ builds and starts a SimPort of its own, which would try to send
        # flow control DLLPs to nobody, so the constructor is not called.
        def __init__(self, port, eps):
            self._bus_num = 0
            self.log = logging.getLogger(f"cocotb.pcie.ep{phy.port}")
            self.default_function = Endpoint
            self.functions = []
            self.upstream_port = None
            self.set_port(port)
            for function in eps:
                self.append_function(function)

    return EndpointDevice(EndpointPort(phy), functions)


class PhyModel:
    def __init__(self, bus, port, functions=None, seed=1, credits=(64, 1024, 64, 64, 0, 0),
                 train_cycles=200, retrain_cycles=64, l1_exit_cycles=64, l0s_exit_cycles=16,
                 ack_latency=64, replay_timeout=800, auto_pme_to_ack=True, auto_d3_l1=True, strict=True):
        self.bus = bus
        self.port = port
        self.rng = random.Random(seed * 7919 + port)
        self.log = logging.getLogger(f"cocotb.phy{port}")
        self.strict = strict
        self.train_cycles = train_cycles
        self.retrain_cycles = retrain_cycles
        self.l1_exit_cycles = l1_exit_cycles
        self.l0s_exit_cycles = l0s_exit_cycles
        self.auto_pme_to_ack = auto_pme_to_ack
        self.auto_d3_l1 = auto_d3_l1
        self._d3_requested = False

        self.dll = DataLinkLayer(f"ep{port}", credits=credits, ack_latency=ack_latency,
                                 replay_timeout=replay_timeout, log=self.log)
        self.dll.on_tlp = self._ep_receive
        self.dll.on_error = self._fail
        self.dll.on_pm_dllp = self._ep_pm_dllp
        self.dll.on_replay_rollover = self._ep_rollover
        self.dll.on_tx_tlp = self._ep_sent

        self.tx_inject = Injector(self.rng)
        self.rx_inject = Injector(self.rng)
        self.deframer = Deframer(f"phy{port} tx")

        self.tx_log = []
        self.tx_nullified = []
        self.rx_log = []
        self.dllp_log = []
        self.messages = []
        self.on_tx_tlp = []
        self.on_rx_tlp = []
        self.on_message = []
        self.errors = []
        self.ten_bit_tags = False
        self.tx_stall_probability = 0.0
        self.ep_l1ss = False

        self.speed = 4
        self.width = 4
        self.rate = wire_bytes_per_cycle(4, 4)
        self.throttle = 1.0

        self.state = DETECT
        self.link_up = False
        self.train_count = 0
        self.forced_down = 0
        self.recovery_count = 0
        self.retrain_seen = False
        self.retrain_ack = 0
        self.pm_ack = 0
        self.pm_target = None
        self.pm_count = 0
        self.pm_req_last = 0
        self.ep_pm = "idle"
        self.ep_pm_dllp = None
        self.ep_pm_naks = 0
        self.l1_entries = 0
        self.ep_clkreq_n = 0
        self.l1ss_released = False
        self.rc_clkreq_oe = 0
        self.wake_n = 1
        self.perst_last = 0
        self.l0s_exit = 0

        # link power management seen from the endpoint side
        self.on_tx_packet = []
        # each offered transmit beat as (sampled outputs, taken)
        self.on_tx_beat = []
        self.pm_log = []
        self.l1_stays = []
        self.l0s_requests = []
        self.auto_l23 = False
        self.credits_settled = False
        self.ep_exit_request = False
        self.l1_line_high = False
        self.ack_delivered_seq = SEQ_MOD - 1
        self.rc_acked_seq = SEQ_MOD - 1
        self.last_tx_cycle = 0
        self._pm_pins = (0, 0, 0, 0, 0, DETECT)
        # pin times of the coming L1 substate stays (an L1ssTiming of the reference model), None to skip
        self.l1ss_timing = None

        self.disable_wait = 0
        # link cycles the LTSSM takes to act on phy_link_disable_o, and the count of the current request
        self.disable_delay = 0
        self.disable_held = 0
        self._side_driven = None
        self.tx_bucket = 0.0
        self.tx_beat_cost = 0.0
        self.tx_expected_dws = 0
        self.down_cycles = 0
        self.tx_ready = 0
        self.rx_bucket = 0.0
        self.rx_beats = deque()
        self.rx_driving = False
        self.rx_packet = None
        self.rx_pending = deque()
        self.tx_pending = deque()
        self.wire_next_seq = 0
        self.wire_copies = {}
        self.now = 0.0
        self.cycles = 0

        self.device = None
        self.ep = None
        self._rc_requests = {}
        self._rx_queue = None
        self._rx_task = None
        if functions is not None:
            self.attach_device(functions)
        bus.attach(self)

    # endpoint device

    def attach_device(self, functions):
        import cocotb
        from cocotb.queue import Queue
        if not isinstance(functions, (list, tuple)):
            functions = [functions]
        self.device = make_endpoint_device(self, functions)
        self.ep = functions[0]
        self._rx_queue = Queue()
        self._rx_task = cocotb.start_soon(self._device_rx())

    async def _device_rx(self):
        while True:
            tlp = await self._rx_queue.get()
            await self.device.upstream_recv(tlp)

    def ep_submit(self, tlp):
        if not isinstance(tlp, OnxTlp):
            tlp = OnxTlp(tlp)
        if tlp.fmt_type == TlpType.CPL and tlp.byte_count == 0:
            # cocotbext-pcie leaves Byte Count at zero (4096 on the wire) in completions without
            # data, so it is set here as PCI Express requires: 4 for configuration and I/O
            # requests, the remaining bytes for a memory read
            request = self._rc_requests.get(tlp.tag)
            if request is not None and request.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64):
                tlp.byte_count = max(request.get_be_byte_count(), 1)
            else:
                tlp.byte_count = 4
        self.dll.submit(tlp)

    def _ep_sent(self, tlp, packet):
        record = TlpRecord(tlp, packet.seq, None, None, packet.raw, self.port)
        packet.tlp = record
        self.rx_log.append(record)

    def _ep_receive(self, tlp, packet):
        tlp.release_fc_cb = lambda tlp=tlp: self.dll.release(tlp)
        if tlp.is_message():
            self.messages.append((self.now, tlp))
            for callback in self.on_message:
                callback(tlp)
            tlp.release_fc()
            if tlp.msg_code == MSG_PM_AS_NAK:
                self._ep_pm_nak()
            elif tlp.msg_code == MSG_PME_TURN_OFF and self.auto_pme_to_ack:
                self.send_message(MSG_PME_TO_ACK)
                if self.auto_l23:
                    self.ep_request_l1("l23")
            return
        if tlp.is_completion() and tlp.tag > 255:
            self._fail(f"completion with tag {tlp.tag} to the endpoint, which uses 8-bit tags: {tlp!r}")
            tlp.release_fc()
            return
        if tlp.is_nonposted():
            self._rc_requests[tlp.tag] = tlp
        if self._rx_queue is None:
            tlp.release_fc()
            return
        self._rx_queue.put_nowait(tlp)

    def _fail(self, message):
        text = f"phy{self.port}: {message}"
        self.errors.append((self.now, text))
        self.log.error("%s", text)
        if self.strict:
            raise PhyError(text)

    # traffic helpers

    def requester_id(self):
        if self.ep is not None:
            return self.ep.pcie_id
        return PcieId(0, 0, 0)

    def send_message(self, code, routing=None, dw2=0, dw3=0, data=None, requester_id=None):
        tlp = OnxTlp.create_message(code, requester_id or self.requester_id(), routing, dw2, dw3, data)
        self.ep_submit(tlp)
        return tlp

    def send_intx(self, pin, assert_=True):
        return self.send_message((MSG_ASSERT_INTA if assert_ else MSG_DEASSERT_INTA) + pin)

    def send_ltr(self, snoop, no_snoop):
        # dword 3 holds the no-snoop latency in bytes 12 and 13 and the snoop latency in 14 and 15
        return self.send_message(MSG_LTR, dw3=((no_snoop & 0xFFFF) << 16) | (snoop & 0xFFFF))

    def send_tlp(self, tlp):
        self.ep_submit(tlp)
        return tlp

    def send_nullified_tlp(self, tlp, bad_lcrc=False):
        """The endpoint sends tlp ended with EDB and the inverted LCRC, after the packet it is sending.
        It carries the sequence number of the next new TLP and is neither numbered nor kept for replay,
        so the root port must drop it silently. With bad_lcrc one bit of the inverted LCRC is flipped,
        which makes it a bad TLP instead. A framing error is injected with inject("rx", "framing")."""
        tlp_bytes = bytes(tlp.pack()) if hasattr(tlp, "pack") else bytes(tlp)
        packet = make_tlp_packet(self.dll.next_tx_seq, tlp_bytes, bad_lcrc=bad_lcrc, nullified=True)
        self.rx_pending.append((self.cycles, packet))
        return packet

    async def ep_dma_write(self, addr, data, **kwargs):
        await self.ep.mem_write(addr, data, **kwargs)

    async def ep_dma_read(self, addr, length, **kwargs):
        return await self.ep.mem_read(addr, length, **kwargs)

    # link control by tests

    def set_link_rate(self, speed=4, width=4, throttle=1.0):
        self.speed = speed
        self.width = width
        self.throttle = throttle
        self.rate = wire_bytes_per_cycle(speed, width) * throttle

    def injector(self, direction):
        """'tx' faults what the root port sends, 'rx' what the endpoint sends."""
        return {"tx": self.tx_inject, "rx": self.rx_inject}[direction]

    def inject(self, direction, kind, match="tlp", count=1, skip=0, delay=None):
        self.injector(direction).schedule(kind, match, count, skip, delay)

    def drop_next(self, direction, match="ack", count=1):
        self.inject(direction, "drop", match, count)

    def surprise_down(self, cycles=200):
        self.forced_down = cycles

    def ep_request_l1(self, kind="aspm"):
        types = {"aspm": DllpType.PM_ACT_ST_REQ_L1, "l1": DllpType.PM_ENTER_L1, "l23": DllpType.PM_ENTER_L23}
        self.ep_pm_dllp = types[kind]
        self.ep_pm = "draining"

    def ep_withhold_acks(self, withheld=True):
        """The endpoint holds back every Ack it owes until released, then acknowledges all it received."""
        self.dll.ack_withheld = withheld

    def ep_cancel_l1(self):
        """The endpoint gives up a power state request that got no answer."""
        if self.ep_pm in ("draining", "requesting"):
            self.dll.stop_pm_dllp()
            self.ep_pm = "idle"
            self.dll.block_tlps = False

    def ep_clkreq_wake(self):
        """The endpoint asks for the link back to L0 without a TLP to send."""
        self.ep_exit_request = True

    def ep_receiver_error(self):
        """The endpoint's receiver reports an error, so its data link layer schedules a Nak for its last
        good TLP."""
        self.dll._schedule_nak()

    def credits_unreturned(self):
        """Credits of each finite class that the endpoint used and the root port has not advertised
        again, as {class: (headers, data)}."""
        owed = {}
        for cls, (header, data) in self.dll.fc.items():
            counts = []
            for credit, modulus in ((header, HDR_MOD), (data, DATA_MOD)):
                if credit.tx_infinite:
                    counts.append(0)
                else:
                    counts.append((credit.tx_initial - (credit.tx_limit - credit.tx_consumed)) % modulus)
            owed[cls] = tuple(counts)
        return owed

    def pm_events(self, name, after=0.0):
        return [(time, value) for time, event, value in self.pm_log if event == name and time >= after]

    def ep_wake(self, asserted=True):
        self.wake_n = 0 if asserted else 1

    def capacity(self, start, end, tlp_wire_bytes):
        return (end - start) * (self.rate / LINK_CLK_NS) / tlp_wire_bytes

    def tlp_count(self, start, end, direction="tx", match=None):
        log = self.tx_log if direction == "tx" else self.rx_log
        return sum(1 for record in log if record.t_last is not None and start <= record.t_last <= end
                   and (match is None or match(record)))

    # power management on the endpoint side

    def _ep_pm_dllp(self, dllp):
        if dllp.type == DllpType.PM_REQ_ACK:
            if self.ep_pm == "requesting":
                self.dll.stop_pm_dllp()
                self.ep_pm = "acked"
        else:
            self._fail(f"root port sent {dllp.type.name}, which only an upstream port sends")

    def _ep_pm_nak(self):
        self.ep_pm_naks += 1
        if self.ep_pm in ("draining", "requesting"):
            self.dll.stop_pm_dllp()
            self.ep_pm = "idle"
            self.dll.block_tlps = False

    def _ep_rollover(self):
        if self.state == L0:
            self.state = RECOVERY
            self.recovery_count = self.retrain_cycles

    # per cycle

    def cycle(self, sig, now):
        self.now = now
        self.cycles += 1
        self.down_cycles = 0 if self.link_up else self.down_cycles + 1
        self.retrain_ack = 0
        self.rc_clkreq_oe = sig["clkreq_n_oe_o"]

        self._sample_tx(sig)
        self._link_state(sig)
        self._power(sig)
        if self.link_up:
            self.dll.tick()
        self._deliver_tx()
        self._drive_rx()
        self._drive_tx_ready()
        self._drive_side()
        self._log_pm_pins(sig)

    def _log_pm_pins(self, sig):
        line = int(bool(self.ep_clkreq_n) and not sig["clkreq_n_oe_o"])
        values = (sig["phy_pm_req_o"], self.pm_ack, sig["clkreq_n_oe_o"], line, sig["perst_n_o"], self.state)
        if values == self._pm_pins:
            return
        for name, old, new in zip(PM_PINS, self._pm_pins, values):
            if old != new:
                self.pm_log.append((self.now, name, new))
        previous = self._pm_pins
        self._pm_pins = values
        if values[0] == 1 and previous[0] != 1:
            self.l0s_requests.append((self.now, self.cycles - self.last_tx_cycle))
        if values[0] >= 2 and previous[0] < 2 and self.link_up and self.ep_pm == "idle" and self.state == L0:
            self._fail(f"phy_pm_req_o {values[0]} raised with no power state request from the endpoint")
        stay = self.l1_stays[-1] if self.l1_stays else None
        if stay is not None and stay["exit"] in (None, self.now):
            if line and not previous[3]:
                stay["line_high"].append(self.now)
            elif previous[3] and not line:
                stay["line_low"].append(self.now)
                stay["woken_by"].append("root port" if sig["clkreq_n_oe_o"] else "endpoint")
            if values[0] != previous[0] and stay["exit_request"] is None and values[0] == 0:
                stay["exit_request"] = self.now
                stay["cause"] = stay["cause"] or "root port"
            if values[2] != previous[2]:
                stay["oe"].append((self.now, values[2]))
            self._check_l1ss_timing(stay, values, previous)

    def _check_l1ss_timing(self, stay, values, previous):
        """The substate times on the pins: the stay in L1.2 before the root port asserts CLKREQ#, how fast
        it follows an endpoint's CLKREQ#, and the wait from CLKREQ# to the exit request."""
        timing = self.l1ss_timing
        if timing is None or not stay["line_high"] or stay["exit"] not in (None, self.now):
            return
        # the line and the outputs are sampled on the link clock
        slack = 2 * LINK_CLK_NS
        rise = stay["line_high"][0]
        driven = [time for time, value in stay["oe"] if value]
        # an exit cause before the port sampled the line high keeps the link out of L1.2
        if timing.substate == 2 and driven and driven[0] <= rise + timing.sampled_ns + slack:
            return
        if values[2] and not previous[2] and timing.substate == 2:
            held = self.now - rise
            if stay["line_low"] and stay["woken_by"][-1] == "endpoint":
                # the stay binds only the port's own exit causes, so an endpoint is followed at any time
                fall = stay["line_low"][-1]
                if self.now > fall + timing.follow_ns + slack:
                    self._fail(f"root port asserted CLKREQ# {self.now - fall:.0f} ns after the endpoint did, "
                               f"{held:.0f} ns after the line rose for L1.2")
            elif held < timing.stay_ns - slack:
                self._fail(f"CLKREQ# asserted by the root port {held:.0f} ns after the line rose for L1.2, "
                           f"the stay is {timing.stay_ns:.0f} ns")
        if previous[0] >= 2 and values[0] == 0 and stay["line_low"]:
            waited = self.now - stay["line_low"][-1]
            if waited < timing.exit_ns - slack:
                self._fail(f"L1.{timing.substate} exit requested {waited:.0f} ns after CLKREQ#, before "
                           f"{timing.exit_ns:.0f} ns")
            elif waited > timing.exit_ns + timing.exit_slack_ns + slack:
                self._fail(f"L1.{timing.substate} exit requested {waited:.0f} ns after CLKREQ#, later than "
                           f"{timing.exit_ns + timing.exit_slack_ns:.0f} ns")

    def _sample_tx(self, sig):
        if not sig["phy_tx_valid_o"]:
            return
        self.last_tx_cycle = self.cycles
        if self.state in (L1, L2) and self.pm_ack and sig["phy_pm_req_o"] >= 2 and not self.deframer.in_packet:
            self._fail(f"transmit valid while the link is in {'L1' if self.state == L1 else 'L2'}")
        elif sig["phy_pm_req_o"] >= 2 and not sig["phy_tx_dllp_o"] and self.link_up:
            self._fail(f"TLP beat offered while phy_pm_req_o is {sig['phy_pm_req_o']}")
        for callback in self.on_tx_beat:
            callback(sig, bool(self.tx_ready))
        if not self.tx_ready:
            return
        nullify = sig.get("phy_tx_nullify_o", 0) if sig["phy_tx_eop_o"] and not sig["phy_tx_dllp_o"] else 0
        beat = Beat(sig["phy_tx_data_o"], sig["phy_tx_sop_o"], sig["phy_tx_eop_o"], sig["phy_tx_dllp_o"],
                    sig["phy_tx_last_dws_o"], nullify=nullify)
        # the root port sees link_up fall a cycle late, so allow a short grace
        if beat.sop and not self.link_up and self.down_cycles > 4:
            self._fail(f"packet started while the link is down: {beat!r}")
        if beat.sop and not beat.dllp:
            dws = expected_tlp_dwords(beat.data.to_bytes(16, "little")[4:8])
            if dws is None:
                self._fail(f"TLP with a prefix or reserved format: {beat!r}")
                dws = 3
            beats = (dws + 2 + 3) // 4
            self.tx_beat_cost = tlp_wire_bytes(dws) / beats
            self.tx_expected_dws = dws
        cost = 8.0 if beat.dllp else self.tx_beat_cost
        self.tx_bucket -= cost
        packet = self.deframer.push(beat, now=self.now)
        if packet is not None:
            self._tx_packet(packet)

    def _tx_packet(self, packet):
        if packet.kind == "dllp":
            if not dllp_crc_ok(packet.raw):
                self._fail(f"DLLP with a bad CRC from the root port: {packet.raw.hex()}")
                return
            try:
                packet.dllp = Dllp.unpack(packet.raw[:4])
            except Exception:
                self._fail(f"undecodable DLLP from the root port: {packet.raw.hex()}")
                return
            self.dllp_log.append((self.now, "tx", packet.dllp))
            if packet.dllp.type == DllpType.ACK:
                self.rc_acked_seq = packet.dllp.seq
            elif packet.dllp.type == DllpType.PM_REQ_ACK:
                self._check_nothing_owed("PM_Request_Ack")
        elif packet.nullified:
            if not packet_nullified_ok(packet):
                self._fail(f"nullified TLP seq {packet.seq} from the root port whose LCRC is not the inverted "
                           f"LCRC: {packet.raw.hex()}")
                return
            dws = len(packet.raw) // 4 - 2
            if dws != self.tx_expected_dws:
                self._fail(f"nullified TLP seq {packet.seq} has {dws} dwords, its header gives "
                           f"{self.tx_expected_dws}")
            # it consumes no sequence number, so it carries the one the next new TLP will carry
            if packet.seq != self.wire_next_seq:
                self._fail(f"nullified TLP seq {packet.seq}, the next new TLP is seq {self.wire_next_seq}")
            self.tx_nullified.append(packet)
        else:
            if not packet_lcrc_ok(packet):
                self._fail(f"TLP seq {packet.seq} with a bad LCRC from the root port: {packet.raw.hex()}")
                return
            dws = len(packet.raw) // 4 - 2
            if dws != self.tx_expected_dws:
                self._fail(f"TLP seq {packet.seq} has {dws} dwords, its header gives {self.tx_expected_dws}")
            self._tx_tlp_first_copy(packet)
        for callback in self.on_tx_packet:
            callback(packet)
        for copy, delay in self.tx_inject.apply(packet):
            self.tx_pending.append((self.cycles + delay, copy))

    def _tx_tlp_first_copy(self, packet):
        seq = packet.seq
        if seq == self.wire_next_seq:
            self.wire_next_seq = (seq + 1) % SEQ_MOD
            self.wire_copies[seq] = packet.raw
            tlp = OnxTlp.unpack(packet_tlp_bytes(packet))
            tlp.seq = seq
            self._check_rc_tlp(tlp)
            record = TlpRecord(tlp, seq, packet.t_first, packet.t_last, packet.raw, self.port)
            self.tx_log.append(record)
            for callback in self.on_tx_tlp:
                callback(record)
        elif (self.wire_next_seq - 1 - seq) % SEQ_MOD < 2048:
            if self.wire_copies.get(seq) != packet.raw:
                self._fail(f"replayed TLP seq {seq} differs from its first copy")
        else:
            self._fail(f"sequence gap: TLP seq {seq} sent, {self.wire_next_seq} expected")

    def _check_rc_tlp(self, tlp):
        if tlp.is_message():
            return
        if tlp.is_nonposted() and self.ten_bit_tags and tlp.tag >> 8 == 0:
            self._fail(f"10-bit tag {tlp.tag:#x} with Tag[9:8] = 00b: {tlp!r}")

    def _deliver_tx(self):
        while self.tx_pending and self.tx_pending[0][0] <= self.cycles:
            _, packet = self.tx_pending.popleft()
            if self.link_up:
                if packet.kind == "tlp" and self.ep_pm in ("acked", "l1") and packet_lcrc_ok(packet) \
                        and not packet.nullified:
                    self._fail(f"TLP seq {packet.seq} from the root port after it acknowledged L1 entry")
                self.dll.receive(packet)

    def _link_down(self):
        if self.link_up:
            self.log.info("link down")
        self.link_up = False
        self.dll.stop()
        self.deframer.reset()
        self.rx_beats.clear()
        self.rx_packet = None
        self.tx_pending.clear()
        self.wire_next_seq = 0
        self.wire_copies = {}
        self.pm_ack = 0
        self.pm_target = None
        self.ep_pm = "idle"
        self.train_count = 0
        self.ack_delivered_seq = SEQ_MOD - 1
        self.rc_acked_seq = SEQ_MOD - 1
        self.ep_exit_request = False
        self.l1ss_released = False
        if self.l1_stays and self.l1_stays[-1]["exit"] is None:
            self.l1_stays[-1]["exit"] = self.now
            self.l1_stays[-1]["cause"] = "link down"

    def _reset_endpoint(self):
        if self.device is None:
            return
        for function in self.device.functions:
            function.bus_master_enable = False
            function.memory_space_enable = False
            function.io_space_enable = False
            function.bar = [0] * len(function.bar)
            function.pcie_cap.max_payload_size = 0
            function.pcie_cap.max_read_request_size = 2
            function.pcie_cap.extended_tag_field_enable = False
            function.pm_cap.power_state = 0

    def _link_state(self, sig):
        perst_n = sig["perst_n_o"]
        if not perst_n and self.perst_last:
            self._reset_endpoint()
        self.perst_last = perst_n
        disable = sig["phy_link_disable_o"]
        if disable and self.link_up and self.disable_delay:
            self.disable_held += 1
            disable = self.disable_held > self.disable_delay
        else:
            self.disable_held = 0
        enabled = perst_n and not disable
        if self.forced_down:
            self.forced_down -= 1
            if self.link_up or self.state != DETECT:
                self._link_down()
                self.state = DETECT
            return
        # the LTSSM leaves L0 for Disabled at a packet boundary, so a TLP on the wire is let finish
        if perst_n and not enabled and self.link_up and self.deframer.in_packet \
                and self.disable_wait < DISABLE_WAIT_CYCLES:
            self.disable_wait += 1
            return
        self.disable_wait = 0
        if not enabled:
            if self.link_up:
                # packets that ended on the wire before the link left L0 still reach the endpoint
                self._deliver_tx()
            self._link_down()
            self.state = DISABLED if perst_n else DETECT
            return
        if not self.link_up:
            self.train_count += 1
            if self.train_count >= self.train_cycles:
                self.state = L0
                self.link_up = True
                self.tx_bucket = 0.0
                self.rx_bucket = 0.0
                self.dll.start()
                self.log.info("link up at gen%d x%d", self.speed, self.width)
            elif self.train_count >= 2 * self.train_cycles // 3:
                self.state = CONFIGURATION
            elif self.train_count >= self.train_cycles // 3:
                self.state = POLLING
            else:
                self.state = DETECT
            return

        if self.state == RECOVERY:
            self.recovery_count -= 1
            if self.recovery_count <= 0:
                self.state = L0
                if sig["phy_retrain_o"] and not self.retrain_seen:
                    self.retrain_seen = True
                    self.retrain_ack = 1
            return
        if sig["phy_retrain_o"] and not self.retrain_seen and self.state == L0 and not self.deframer.in_packet \
                and self.rx_packet is None:
            self.state = RECOVERY
            self.recovery_count = self.retrain_cycles
            return
        if not sig["phy_retrain_o"]:
            self.retrain_seen = False

    def _power(self, sig):
        if not self.link_up:
            self.pm_req_last = sig["phy_pm_req_o"]
            return
        request = sig["phy_pm_req_o"]

        if self.state in (L1, L2):
            line = bool(self.ep_clkreq_n) and not sig["clkreq_n_oe_o"]
            if line:
                self.l1_line_high = True
            if self.ep_l1ss and not self.l1ss_released and not self._ep_exit_wanted():
                self.ep_clkreq_n = 1
                self.l1ss_released = True
            if request == 0:
                if line and self.state == L1:
                    self._fail("L1 exit requested while CLKREQ# is deasserted, with the reference clock off")
                self._pm_exit(self.l1_exit_cycles)
            elif self._ep_exit_wanted():
                # once the line has been high the endpoint wakes the root port through CLKREQ# and
                # waits for it to request the exit, in L1.0 the link leaves L1 at once
                if not self.l1_line_high:
                    if self.l1_stays:
                        self.l1_stays[-1]["cause"] = "endpoint"
                    self._pm_exit(self.l1_exit_cycles)
                elif self.ep_clkreq_n:
                    self.ep_clkreq_n = 0
            elif sig["clkreq_n_oe_o"] and self.ep_clkreq_n and self.l1_line_high:
                # the root port driving CLKREQ# again after the line was high is a wake-up
                self.ep_clkreq_n = 0
        elif self.state == L0S:
            if self.l0s_exit:
                self.l0s_exit -= 1
                if not self.l0s_exit:
                    self.state = L0
            elif request != 1:
                self.pm_ack = 0
                self.l0s_exit = self.l0s_exit_cycles
        elif self.state == L0:
            if self.pm_target is not None:
                self.pm_count -= 1
                if self.pm_count <= 0:
                    self._pm_enter(self.pm_target)
            elif request == 1 and not self.pm_ack and not self.deframer.in_packet:
                self.pm_target = L0S
                self.pm_count = 4
            elif request >= 2 and self.ep_pm == "acked" and not self.deframer.in_packet \
                    and self.rx_packet is None:
                self.pm_target = L1 if request == 2 else L2
                self.pm_count = 8
            if request == 0:
                self.pm_ack = 0
        self.pm_req_last = request

        if self.auto_d3_l1 and self.ep is not None and self.ep_pm == "idle" and self.state == L0:
            d3 = self.ep.pm_cap.power_state == 3
            if d3 and not self._d3_requested:
                self.ep_request_l1("l1")
            self._d3_requested = d3

        # TLPs queued before the request (a completion, PME_TO_Ack) go out first
        if self.ep_pm == "draining" and not self.dll.tx_queue:
            self.dll.block_tlps = True
        # an endpoint that withholds its Acks does not wait for them
        if self.ep_pm == "draining" and self.dll.block_tlps and not self.dll.replay_buffer \
                and (not self.dll.ack_owed or self.dll.ack_withheld) and self.rx_packet is None:
            self.ep_pm = "requesting"
            self.dll.send_pm_dllp(self.ep_pm_dllp)

    def _ep_exit_wanted(self):
        if self.ep_pm != "l1" or self.ep_pm_dllp == DllpType.PM_ENTER_L23:
            return False
        return self.ep_exit_request or bool(self.dll.tx_queue)

    def _check_nothing_owed(self, when):
        """At L1 entry and at each PM_Request_Ack: every TLP either side sent is acknowledged on the
        wire, and once the test has declared the inbound traffic retired, no credit return is owed."""
        unacked = (self.wire_next_seq - 1 - self.ack_delivered_seq) % SEQ_MOD
        if 0 < unacked < 2048:
            self._fail(f"{when} with {unacked} root port TLPs not acknowledged by the endpoint")
        owed_acks = (self.dll.next_tx_seq - 1 - self.rc_acked_seq) % SEQ_MOD
        if 0 < owed_acks < 2048:
            self._fail(f"{when} with {owed_acks} endpoint TLPs the root port has not acknowledged")
        if self.credits_settled:
            for cls, (headers, data) in self.credits_unreturned().items():
                if headers >= 8 or data >= 64:
                    self._fail(f"{when} with an UpdateFC owed: {headers} header and {data} data credits of "
                               f"class {cls} freed and not returned")

    def _pm_enter(self, state):
        self.pm_target = None
        if state == L0S:
            self.state = L0S
            self.pm_ack = 1
            return
        if self.dll.replay_buffer:
            self._fail(f"L1 entered with {len(self.dll.replay_buffer)} endpoint TLPs not acknowledged")
        if self.deframer.in_packet or self.tx_pending:
            self._fail("L1 entered with a root port packet in flight")
        if self.dll.ack_owed or self.dll.nak_owed:
            self._fail("L1 entered with an Ack or Nak owed by the endpoint")
        self._check_nothing_owed("L1 entry" if state == L1 else "L2/L3 Ready entry")
        self.l1_line_high = False
        self.l1_stays.append({"enter": self.now, "state": state, "kind": self.ep_pm_dllp, "exit": None,
                              "line_high": [], "line_low": [], "woken_by": [], "oe": [], "exit_request": None,
                              "cause": None})
        self.state = state
        self.pm_ack = 1
        self.ep_pm = "l1"
        self.l1_entries += 1
        self.log.info("link in %s", "L1" if state == L1 else "L2")

    def _pm_exit(self, cycles):
        if self.l1_stays and self.l1_stays[-1]["exit"] is None:
            self.l1_stays[-1]["exit"] = self.now
        self.ep_exit_request = False
        self.pm_ack = 0
        self.l1ss_released = False
        if self.ep_pm == "l1":
            self.ep_pm = "idle"
            self.dll.block_tlps = False
        self.ep_clkreq_n = 0
        self.state = RECOVERY
        self.recovery_count = cycles

    def _drive_tx_ready(self):
        self.tx_bucket = min(self.tx_bucket + self.rate, self.rate)
        if not self.link_up:
            ready = 1
        elif self.state not in (L0,) or self.pm_target is not None:
            ready = 0
        else:
            ready = int(self.tx_bucket >= 0)
            if ready and self.tx_stall_probability and self.rng.random() < self.tx_stall_probability:
                ready = 0
        self.tx_ready = ready

    def _drive_rx(self):
        self.rx_bucket = min(self.rx_bucket + self.rate, self.rate)
        beat = None
        if self.link_up and not self.rx_beats and self.rx_pending and self.rx_pending[0][0] <= self.cycles:
            _, packet = self.rx_pending.popleft()
            self._start_rx_packet(packet)
        if self.link_up and not self.rx_beats and self.state in (L0, L0S) and self.rx_bucket >= 0 \
                and self.ep_pm not in ("acked", "l1") and self.pm_target is None:
            packet = self.dll.next_packet()
            if packet is not None:
                for copy, delay in self.rx_inject.apply(packet):
                    if delay or self.rx_pending:
                        self.rx_pending.append((self.cycles + delay, copy))
                    elif self.rx_beats:
                        self.rx_pending.append((self.cycles, copy))
                    else:
                        self._start_rx_packet(copy)
        if self.rx_beats:
            beat = self.rx_beats.popleft()
            if beat.eop:
                record = self.rx_packet
                if isinstance(record, TlpRecord) and record.t_last is None:
                    record.t_last = self.now + LINK_CLK_NS
                    for callback in self.on_rx_tlp:
                        callback(record)
                self.rx_packet = None
        drive = self.bus.drive
        port = self.port
        if beat is None:
            # the fields already hold the idle values once a cycle without a beat has written them
            if not self.rx_driving:
                return
            self.rx_driving = False
            drive["phy_rx_valid_i"][port] = 0
            drive["phy_rx_sop_i"][port] = 0
            drive["phy_rx_eop_i"][port] = 0
            drive["phy_rx_dllp_i"][port] = 0
            drive["phy_rx_error_i"][port] = 0
            drive["phy_rx_nullify_i"][port] = 0
        else:
            self.rx_driving = True
            drive["phy_rx_valid_i"][port] = 1
            drive["phy_rx_data_i"][port] = beat.data
            drive["phy_rx_sop_i"][port] = beat.sop
            drive["phy_rx_eop_i"][port] = beat.eop
            drive["phy_rx_dllp_i"][port] = beat.dllp
            drive["phy_rx_last_dws_i"][port] = beat.last_dws
            drive["phy_rx_error_i"][port] = beat.error
            drive["phy_rx_nullify_i"][port] = beat.nullify

    def _start_rx_packet(self, packet):
        self.rx_bucket -= packet.wire_bytes
        self.rx_beats.extend(frame(packet))
        if packet.kind == "dllp":
            self.dllp_log.append((self.now, "rx", packet.dllp))
            self.rx_packet = True
            if packet.dllp is not None and packet.dllp.type in (DllpType.ACK, DllpType.NAK) \
                    and dllp_crc_ok(packet.raw):
                self.ack_delivered_seq = packet.dllp.seq
        else:
            record = packet.tlp if isinstance(packet.tlp, TlpRecord) else None
            if record is not None and record.t_first is None:
                # the beat driven now is taken by the block at the next edge
                record.t_first = self.now + LINK_CLK_NS
                self.rx_packet = record
            else:
                self.rx_packet = True

    def _drive_side(self):
        # this is the only writer of these fields, so a cycle that changes none of them skips the writes
        link_up = self.link_up
        values = (self.tx_ready, link_up, self.state, self.speed, self.width, self.retrain_ack, self.pm_ack,
                  self.wake_n, self.ep_clkreq_n, self.rc_clkreq_oe)
        if values == self._side_driven:
            return
        self._side_driven = values
        drive = self.bus.drive
        port = self.port
        drive["phy_tx_ready_i"][port] = self.tx_ready
        drive["phy_link_up_i"][port] = int(link_up)
        drive["phy_link_state_i"][port] = self.state
        drive["phy_link_speed_i"][port] = self.speed if link_up else 0
        drive["phy_link_width_i"][port] = self.width if link_up else 0
        drive["phy_retrain_ack_i"][port] = self.retrain_ack
        drive["phy_pm_ack_i"][port] = self.pm_ack
        drive["wake_n_i"][port] = self.wake_n
        drive["clkreq_n_i"][port] = int(bool(self.ep_clkreq_n) and not self.rc_clkreq_oe)
