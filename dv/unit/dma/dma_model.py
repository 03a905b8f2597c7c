"""Reference rules for the inbound DMA path: AXI burst split, byte strobes and completion checks."""

from cocotbext.pcie.core.tlp import Tlp, TlpAttr, TlpType, CplStatus
from cocotbext.pcie.core.utils import PcieId


def fields_width(fields):
    return sum(width for _, width in fields)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = int(values.get(name, 0))
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


IB_WR = [("addr", 48), ("len_dw", 11), ("first_be", 4), ("last_be", 4), ("ns", 1)]
IB_RD = [("kind", 2), ("addr", 48), ("len_dw", 11), ("first_be", 4), ("last_be", 4),
         ("requester_id", 16), ("tag", 10), ("tc", 3), ("ro", 1), ("ns", 1), ("ido", 1)]
HOST_BEAT = [("sop", 1), ("eop", 1), ("dws", 4), ("data", 256)]
TLP_DESC = [("port", 2), ("cls", 2), ("len_dw", 11), ("hdr", 128)]

IB_READ, IB_UR, IB_FLUSH = 0, 1, 2
CLASS_CPL = 2
MPS_CODE = {128: 0, 256: 1, 512: 2}


def dword_bytes(addr, len_dw, first_be, last_be):
    """Byte addresses a request with these byte enables covers."""
    out = []
    for d in range(len_dw):
        if d == 0:
            be = first_be
        elif d == len_dw - 1:
            be = last_be
        else:
            be = 0xF
        for b in range(4):
            if be >> b & 1:
                out.append(addr + 4 * d + b)
    return out


def split_bursts(addr, len_dw):
    """AXI bursts of a request: 32-byte beats, at most 256 bytes, never across 256 bytes."""
    start = addr
    end = addr + 4 * len_dw
    bursts = []
    while start < end:
        stop = min(end, (start // 256 + 1) * 256)
        bursts.append((start & ~31, (stop - 1) // 32 - start // 32, start, stop))
        start = stop
    return bursts


def tlp_from_hdr(hdr_word):
    """Decode a 128-bit header (dword i in bits 32i+31:32i, specification bit order)."""
    raw = b"".join(((hdr_word >> (32 * i)) & 0xFFFFFFFF).to_bytes(4, "big") for i in range(3))
    return Tlp.unpack_header(raw)


def request_tlp(req):
    """The memory read the dispatcher turned into this request, as a cocotbext-pcie TLP."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64
    tlp.requester_id = PcieId.from_int(req["requester_id"])
    tlp.tag = req["tag"]
    tlp.tc = req["tc"]
    tlp.attr = (req["ido"] << 2) | (req["ro"] << 1) | req["ns"]
    tlp.address = req["addr"]
    tlp.length = req["len_dw"]
    tlp.first_be = req["first_be"]
    tlp.last_be = req["last_be"] if req["len_dw"] > 1 else 0
    return tlp


class ReadCheck:
    """Tracks one read request and checks each completion the block returns for it."""

    def __init__(self, req, memory, completer_id, mps, error_blocks=(), ido_cpl=1):
        self.req = req
        self.ido_cpl = ido_cpl
        self.tlp = request_tlp(req)
        self.completer_id = completer_id
        self.mps = mps
        offset = self.tlp.get_first_be_offset()
        self.next_addr = req["addr"] + offset
        self.remaining = self.tlp.get_be_byte_count()
        self.end = self.next_addr + self.remaining
        self.memory = memory
        self.error_blocks = set(error_blocks)
        self.done = False
        self.count = 0

    def expected(self, status, has_data):
        exp = Tlp.create_completion_for_tlp(self.tlp, PcieId.from_int(self.completer_id), has_data, status)
        if not self.ido_cpl:
            exp.attr &= ~TlpAttr.IDO
        return exp

    def check_common(self, cpl, exp):
        assert cpl.fmt_type == exp.fmt_type, (cpl, exp)
        assert cpl.status == exp.status, (cpl, exp)
        assert cpl.completer_id == exp.completer_id, (cpl, exp)
        assert cpl.requester_id == exp.requester_id, (cpl, exp)
        assert cpl.tag == exp.tag, (cpl, exp)
        assert cpl.tc == exp.tc, (cpl, exp)
        assert int(cpl.attr) == int(exp.attr), (cpl, exp)
        assert not cpl.ep and not cpl.td and not cpl.bcm

    def completion(self, cpl, data):
        assert not self.done, f"completion after the request ended: {cpl!r}"
        self.count += 1
        if cpl.status == CplStatus.CA:
            self.check_common(cpl, self.expected(CplStatus.CA, False))
            # the failing burst starts at a 256-byte block, or at the request start
            block = self.next_addr // 256
            assert block in self.error_blocks, (hex(self.next_addr), self.error_blocks)
            assert cpl.byte_count == self.remaining, (cpl, self.remaining)
            assert cpl.lower_address == self.next_addr & 0x7F, (cpl, hex(self.next_addr))
            self.done = True
            return
        self.check_common(cpl, self.expected(CplStatus.SC, True))
        assert not any(b in self.error_blocks for b in range(self.next_addr // 256,
                                                             (self.next_addr + 4 * cpl.length - 1) // 256 + 1)), \
            "data returned from a failed burst"
        assert cpl.byte_count == (self.remaining & 0xFFF or 4096), (cpl, self.remaining)
        assert cpl.lower_address == self.next_addr & 0x7F, (cpl, hex(self.next_addr))
        assert 1 <= cpl.length and cpl.length * 4 <= self.mps, (cpl.length, self.mps)
        assert len(data) == cpl.length * 4
        first_dw = self.next_addr & ~3
        covered = cpl.length * 4 - (self.next_addr & 3)
        if covered < self.remaining:
            assert (first_dw + cpl.length * 4) % 64 == 0, \
                f"completion ends off the RCB: {hex(first_dw)} + {cpl.length} dw"
        else:
            assert first_dw + cpl.length * 4 == ((self.end + 3) & ~3), "last completion length"
        lo = max(self.next_addr, first_dw)
        hi = min(self.end, first_dw + cpl.length * 4)
        expect = self.memory.read(lo, hi - lo)
        got = bytes(data[lo - first_dw:hi - first_dw])
        assert got == expect, f"data mismatch at {hex(lo)}"
        consumed = hi - self.next_addr
        self.next_addr += consumed
        self.remaining -= consumed
        if self.remaining == 0:
            self.done = True


def ur_expected(req, completer_id, ido_cpl=1):
    """Completion for an IB_UR or IB_FLUSH request. IDO is kept only while IDO Completion Enable is
    set."""
    tlp = request_tlp(req)
    if req["kind"] == IB_UR:
        exp = Tlp.create_ur_completion_for_tlp(tlp, PcieId.from_int(completer_id))
        exp.byte_count = tlp.get_be_byte_count()
        exp.lower_address = (req["addr"] & 0x7C) + tlp.get_first_be_offset()
    else:
        exp = Tlp.create_completion_data_for_tlp(tlp, PcieId.from_int(completer_id))
        exp.length = 1
        exp.byte_count = 1
        exp.lower_address = req["addr"] & 0x7C
    if not ido_cpl:
        exp.attr &= ~TlpAttr.IDO
    return exp


def write_beats(req, payload, shift_lanes=None):
    """Expected W beats of a write: per burst, list of (strobe, data) with payload aligned to address."""
    addr = req["addr"]
    nbytes = dword_bytes(addr, req["len_dw"], req["first_be"], req["last_be"])
    enabled = set(nbytes)
    out = []
    for awaddr, awlen, _, _ in split_bursts(addr, req["len_dw"]):
        beats = []
        for k in range(awlen + 1):
            base = awaddr + 32 * k
            strb = 0
            data = 0
            for b in range(32):
                a = base + b
                if addr <= a < addr + 4 * req["len_dw"]:
                    data |= payload[a - addr] << (8 * b)
                    if a in enabled:
                        strb |= 1 << b
            beats.append((strb, data))
        out.append((awaddr, awlen, beats))
    return out
