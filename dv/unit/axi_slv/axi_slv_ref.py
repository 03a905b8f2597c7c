"""Reference for the AXI slave's decode, split and packing rules, written from the specification."""

from dataclasses import dataclass, field
from typing import List, Optional

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
FIXED, INCR, WRAP = 0, 1, 2

PAGE = 4096
ECAM_SPAN = 1 << 28
WORD = 32
NUM_WINDOWS = 8
ALL_ONES_WORD = (1 << 256) - 1

REQ_MEM_READ, REQ_CFG_READ, REQ_CFG_WRITE = 0, 1, 2

# packed layouts of onx_pkg, most significant field first
WINDOW_FIELDS = [("enable", 1), ("axi_base", 48), ("size_log2", 6), ("pcie_base", 64),
                 ("port", 2), ("ro", 1), ("ns", 1)]
HOST_TAIL_FIELDS = [("ecam_base", 48), ("ecam_enable", 1), ("root_bus", 8), ("msi_base", 48),
                    ("msi_limit", 48), ("msi_enable", 1), ("aclk_per_us", 10)]
PORT_FIELDS = [("port_enable", 1), ("bus_master", 1), ("mem_enable", 1), ("secondary_bus", 8),
               ("subordinate_bus", 8), ("mps", 3), ("mrrs", 3), ("ten_bit_tag", 1),
               ("crs_sw_visible", 1), ("crs_retry_limit", 4), ("cpl_timeout_us", 16),
               ("err_okay", 1), ("strict_write", 1), ("ido_req", 1), ("ido_cpl", 1),
               ("ext_tag", 1)]
TAG_REQ_FIELDS = [("kind", 2), ("axi_id", 8), ("first", 1), ("last", 1), ("axi_len", 8),
                  ("axi_size", 3), ("axi_addr_lo", 5), ("addr", 64), ("byte_count", 13),
                  ("first_be", 4), ("last_be", 4), ("ro", 1), ("ns", 1), ("cfg_type1", 1),
                  ("wdata", 32)]
AXI_R_FIELDS = [("id", 8), ("data", 256), ("resp", 2), ("last", 1)]
AXI_B_FIELDS = [("id", 8), ("resp", 2)]
OB_WORD_FIELDS = [("strb", 32), ("data", 256)]
OB_BURST_FIELDS = [("addr", 64), ("byte_count", 13), ("words", 8), ("ro", 1), ("ns", 1)]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    v = 0
    for name, w in fields:
        v = (v << w) | (int(values.get(name, 0)) & ((1 << w) - 1))
    return v


def unpack(fields, v):
    out = {}
    shift = width(fields)
    for name, w in fields:
        shift -= w
        out[name] = (v >> shift) & ((1 << w) - 1)
    return out


@dataclass
class Window:
    enable: int = 0
    axi_base: int = 0
    size_log2: int = 12
    pcie_base: int = 0
    port: int = 0
    ro: int = 0
    ns: int = 0

    def size(self):
        return min(max(self.size_log2, 12), 48)

    def span(self):
        base = self.axi_base & ~((1 << self.size()) - 1)
        return base, base + (1 << self.size())

    def pcie_start(self):
        return self.pcie_base & ~((1 << self.size()) - 1)


@dataclass
class HostCfg:
    windows: List[Window] = field(default_factory=lambda: [Window() for _ in range(NUM_WINDOWS)])
    ecam_base: int = 0
    ecam_enable: int = 0
    root_bus: int = 0

    def pack(self):
        v = 0
        for w in reversed(self.windows):
            v = (v << width(WINDOW_FIELDS)) | pack(WINDOW_FIELDS, w.__dict__)
        tail = pack(HOST_TAIL_FIELDS, {"ecam_base": self.ecam_base,
                                       "ecam_enable": self.ecam_enable,
                                       "root_bus": self.root_bus})
        return (v << width(HOST_TAIL_FIELDS)) | tail


@dataclass
class PortCfg:
    secondary_bus: int = 1
    subordinate_bus: int = 1
    mrrs: int = 2
    mps: int = 1
    err_okay: int = 0

    def pack(self):
        values = dict(self.__dict__)
        values.update(port_enable=1, bus_master=1, mem_enable=1)
        return pack(PORT_FIELDS, values)


@dataclass
class Route:
    kind: str                  # mem, cfg_port, cfg_root or error
    resp: int = OKAY
    port: int = 0
    addr: int = 0              # pcie address, or the ecam offset for configuration
    ro: int = 0
    ns: int = 0
    type1: int = 0


def burst_bytes(addr, beats, size):
    """Byte addresses each beat of an INCR burst carries, first beat from the start address."""
    n = 1 << size
    aligned = addr & ~(n - 1)
    out = []
    for k in range(beats):
        lo = addr if k == 0 else aligned + k * n
        out.append(list(range(lo, aligned + (k + 1) * n)))
    return out


def burst_span(addr, beats, size):
    n = 1 << size
    last = (addr & ~(n - 1)) + beats * n - 1
    return addr, last


def split_bursts(addr, length, size):
    """The INCR bursts a master must use for a transfer: at most 256 beats, none across 4 KiB."""
    n = 1 << size
    out = []
    end = addr + length
    while addr < end:
        aligned = addr & ~(n - 1)
        beats = min(256, (min(end, (addr // PAGE + 1) * PAGE) - aligned + n - 1) // n)
        out.append((addr, beats))
        addr = aligned + beats * n
    return out


def decode(host, ports, port_ready, num_ports, addr, beats, size, burst):
    """Where one AXI burst goes, by the decode rules."""
    first, last = burst_span(addr, beats, size)

    def port_gate(p, route):
        if not port_ready[p]:
            return Route("error", OKAY if ports[p].err_okay else SLVERR)
        return route

    if host.ecam_enable and (addr >> 28) == (host.ecam_base >> 28):
        if burst != INCR or beats != 1 or size > 2:
            return Route("error", SLVERR)
        offset = addr & (ECAM_SPAN - 1)
        bus = (offset >> 20) & 0xff
        device = (offset >> 15) & 0x1f
        if bus == host.root_bus:
            if device < num_ports:
                return Route("cfg_root", addr=offset)
            return Route("error", OKAY)
        for p in range(num_ports):
            if bus == ports[p].secondary_bus:
                if device != 0:
                    return Route("error", OKAY)
                return port_gate(p, Route("cfg_port", port=p, addr=offset))
            if ports[p].secondary_bus < bus <= ports[p].subordinate_bus:
                return port_gate(p, Route("cfg_port", port=p, addr=offset, type1=1))
        return Route("error", OKAY)

    for w in host.windows:
        lo, hi = w.span()
        if w.enable and lo <= addr < hi:
            if w.port >= num_ports:
                return Route("error", DECERR)
            if burst != INCR or size > 5 or (first // PAGE) != (last // PAGE):
                return Route("error", SLVERR)
            pcie = (w.pcie_start() + (addr - lo)) & ((1 << 64) - 1)
            return port_gate(w.port, Route("mem", port=w.port, addr=pcie, ro=w.ro, ns=w.ns))
    return Route("error", DECERR)


def dword_be(first, last):
    """First and last dword byte enables of the bytes first..last."""
    fbe = (0xf << (first & 3)) & 0xf
    lbe = 0xf >> (3 - (last & 3))
    if first >> 2 == last >> 2:
        return fbe & lbe, 0
    return fbe, lbe


def split_read(pcie_first, nbytes, mrrs_bytes):
    """Memory read chunks: never more than MRRS bytes, never across an MRRS-aligned boundary,
    and so never across 4 KiB."""
    chunks = []
    a = pcie_first
    end = pcie_first + nbytes
    while a < end:
        b = min(end, (a // mrrs_bytes + 1) * mrrs_bytes, (a // PAGE + 1) * PAGE)
        fbe, lbe = dword_be(a, b - 1)
        chunks.append({"addr": a, "byte_count": b - a, "first_be": fbe, "last_be": lbe})
        a = b
    return chunks


def cfg_be(addr, size):
    lanes = set(range(addr, (addr & ~((1 << size) - 1)) + (1 << size)))
    return sum(1 << (a & 3) for a in lanes)


def mem_byte(port, pcie_addr):
    """Contents of the memory behind each port, as the tag model returns it."""
    x = (pcie_addr * 0x9e3779b1 + port * 0x85ebca6b + (pcie_addr >> 13)) & 0xffffffff
    return (x >> 11) & 0xff


def cfg_dword(port, offset):
    x = ((offset & ~3) * 0x27d4eb2d + (port + 1) * 0x165667b1) & 0xffffffff
    return x ^ (x >> 15)


def root_dword(device, func, dword):
    return ((device << 24) | (func << 20) | (dword << 8) | 0x5a) & 0xffffffff


def expected_read(host, ports, port_ready, num_ports, addr, beats, size, burst):
    """Expected (resp, data bytes as cocotbext-axi returns them) for one read burst."""
    route = decode(host, ports, port_ready, num_ports, addr, beats, size, burst)
    lanes = [a for beat in burst_bytes(addr, beats, size) for a in beat]
    if route.kind == "error":
        return route, route.resp, bytes([0xff] * len(lanes))
    if route.kind == "mem":
        return route, OKAY, bytes(mem_byte(route.port, route.addr + (a - addr)) for a in lanes)
    if route.kind == "cfg_port":
        value = cfg_dword(route.port, route.addr)
    else:
        off = route.addr
        value = root_dword((off >> 15) & 0x1f, (off >> 12) & 7, (off >> 2) & 0x3ff)
    return route, OKAY, bytes((value >> (8 * (a & 3))) & 0xff for a in lanes)
