import copy
from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpAttr, TlpType
from cocotbext.pcie.core.utils import PcieId

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

FIXED = 0
INCR = 1
WRAP = 2

HOST_BYTES = 32
ECAM_BYTES = 1 << 28
NUM_WINDOWS = 8
MAX_OWED_BEATS = 1024
ALL_ONES_DW = 0xffffffff

MEM_WRITE_TYPES = (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)
MEM_READ_TYPES = (TlpType.MEM_READ, TlpType.MEM_READ_64)
CFG_READ_TYPES = (TlpType.CFG_READ_0, TlpType.CFG_READ_1)
CFG_WRITE_TYPES = (TlpType.CFG_WRITE_0, TlpType.CFG_WRITE_1)
CPL_TYPES = (TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA)

ERR_CODES = {
    "malformed": 1,
    "unsupported_request": 2,
    "poisoned": 3,
    "completion_timeout": 4,
    "unexpected_completion": 5,
    "receiver_overflow": 6,
    "flow_control_protocol": 7,
    "bad_tlp": 8,
    "bad_dllp": 9,
    "replay_rollover": 10,
    "replay_timeout": 11,
    "surprise_down": 12,
    "err_cor_received": 13,
    "err_nonfatal_received": 14,
    "err_fatal_received": 15,
    "dll_protocol": 16,
    "completer_abort_completion": 17,
    "ur_completion": 18,
}

CONTAIN_BITS = {
    "software": 0,
    "fatal": 1,
    "err_nonfatal": 2,
    "link_down": 3,
    "host_reset": 4,
    "link_reset": 5,
    "stall": 6,
    "err_fatal": 7,
}

LINK_STATES = {
    "detect": 0, "polling": 1, "configuration": 2, "l0": 3, "recovery": 4,
    "l0s": 5, "l1": 6, "l2": 7, "disabled": 8, "hot_reset": 9,
}


def log2(value):
    return value.bit_length() - 1


def payload_code(size_bytes):
    return log2(size_bytes) - 7


@dataclass
class Params:
    num_ports: int = 2
    num_tags: int = 256
    replay_bytes: int = 8192
    max_payload_bytes: int = 512
    vendor_id: int = 0xffff
    device_id: int = 0x0000
    revision_id: int = 0x00
    class_code: int = 0x060400

    @property
    def slot_bits(self):
        return log2(self.num_tags)

    @property
    def generation_bits(self):
        return 10 - self.slot_bits

    @property
    def mps_code_supported(self):
        return payload_code(self.max_payload_bytes)


# registers

@dataclass
class Reg:
    name: str
    reset: int = 0
    rw: int = 0
    w1c: int = 0
    w1s: int = 0
    dynamic: int = 0
    clear_all: bool = False

    def copy(self):
        return copy.copy(self)


class RegFile:
    """Registers of one address space: value per offset, masks give access per bit."""

    def __init__(self):
        self.regs = {}
        self.values = {}

    def add(self, offset, reg):
        self.regs[offset] = reg
        self.values[offset] = reg.reset

    def reset(self):
        for offset, reg in self.regs.items():
            self.values[offset] = reg.reset

    def exists(self, offset):
        return offset in self.regs

    def read(self, offset):
        """Expected value and the mask of bits whose value the model knows."""
        reg = self.regs[offset]
        value = self.values[offset] & ~reg.w1s & 0xffffffff
        return value, ~reg.dynamic & 0xffffffff

    def write(self, offset, data, byte_enable=0xf):
        reg = self.regs[offset]
        mask = 0
        for byte in range(4):
            if byte_enable >> byte & 1:
                mask |= 0xff << (8 * byte)
        data &= mask
        value = self.values[offset]
        value = (value & ~(reg.rw & mask)) | (data & reg.rw)
        if reg.clear_all:
            if data & reg.w1c:
                value &= ~reg.w1c
        else:
            value &= ~(data & reg.w1c)
        self.values[offset] = value & 0xffffffff
        return data & reg.w1s

    def set_bits(self, offset, bits):
        self.values[offset] |= bits

    def field(self, offset, low, width):
        return (self.values[offset] >> low) & ((1 << width) - 1)


GLOBAL_REGS = {
    0x000: Reg("ID", reset=0x4f4e5801),
    0x004: Reg("BUILD"),
    0x010: Reg("ECAM_BASE_LO", rw=0xf0000000),
    0x014: Reg("ECAM_BASE_HI", rw=0x0000ffff),
    0x018: Reg("ECAM_CTRL", rw=0x0000ff01),
    0x020: Reg("MSI_BASE_LO", rw=0xfffffffc),
    0x024: Reg("MSI_BASE_HI", rw=0x0000ffff),
    0x028: Reg("MSI_LIMIT_LO", rw=0xfffffffc),
    0x02c: Reg("MSI_LIMIT_HI", rw=0x0000ffff),
    0x030: Reg("MSI_CTRL", rw=0x1),
    0x040: Reg("TICK", reset=533, rw=0x3ff),
}

WINDOW_REGS = {
    0x00: Reg("WIN_CTRL", rw=0x3f37),
    0x04: Reg("WIN_AXI_LO", rw=0xfffff000),
    0x08: Reg("WIN_AXI_HI", rw=0x0000ffff),
    0x0c: Reg("WIN_PCIE_LO", rw=0xfffff000),
    0x10: Reg("WIN_PCIE_HI", rw=0xffffffff),
}

ERR_MASK = 0x7fffe

PORT_REGS = {
    0x000: Reg("PORT_CTRL", rw=0x1f, w1s=0x100),
    0x004: Reg("PORT_STATUS", reset=0x00100004, dynamic=0x001ff7f7),
    0x008: Reg("CONTAIN_STATUS", w1c=0xff, dynamic=0xff),
    0x00c: Reg("CONTAIN_CTRL", reset=0x80, rw=0x82, w1s=0x1),
    0x010: Reg("CPL_TIMEOUT", reset=10000, rw=0xffff),
    0x014: Reg("CRS_CTRL", reset=4, rw=0xf),
    0x018: Reg("ACK_LATENCY", reset=256, rw=0xffff),
    0x01c: Reg("REPLAY_TIMEOUT", reset=768, rw=0xffff),
    0x020: Reg("L0S_IDLE", reset=256, rw=0xffff),
    0x024: Reg("L1_IDLE", reset=4096, rw=0xffff),
    0x028: Reg("STALL_LIMIT", rw=0xffff),
    0x030: Reg("ERR_STATUS", w1c=ERR_MASK, dynamic=ERR_MASK),
    0x034: Reg("ERR_IRQ_MASK", rw=ERR_MASK),
    0x038: Reg("ERR_LOG_CODE", dynamic=0xc000001f),
    0x03c: Reg("ERR_SEVERITY", reset=0x000110c2, rw=0x000710fe),
    0x040: Reg("ERR_LOG_HDR0", dynamic=0xffffffff),
    0x044: Reg("ERR_LOG_HDR1", dynamic=0xffffffff),
    0x048: Reg("ERR_LOG_HDR2", dynamic=0xffffffff),
    0x04c: Reg("ERR_LOG_HDR3", dynamic=0xffffffff),
    0x050: Reg("ROOT_ERR_STATUS", w1c=0x1f, dynamic=0x1f),
    0x054: Reg("ROOT_ERR_SOURCE", dynamic=0xffffffff),
    0x058: Reg("ERR_COUNT", w1c=0xffffffff, dynamic=0xffffffff, clear_all=True),
    0x060: Reg("L1SS_CTRL", rw=0xff0f),
    0x064: Reg("LTR_THRESHOLD", rw=0x1fff),
    0x068: Reg("LTR_STATUS", dynamic=0xffffffff),
    0x06c: Reg("L12_RESIDENCY", w1c=0xffffffff, dynamic=0xffffffff, clear_all=True),
    0x070: Reg("PME_STATUS", w1c=0xf, dynamic=0xffff000f),
    0x074: Reg("PME_CTRL", rw=0xff0006, w1s=0x1),
    0x078: Reg("INTX_STATUS", dynamic=0xf),
    0x07c: Reg("IRQ_CTRL", rw=0x3),
}

APB_WINDOW_BASE = 0x100
APB_WINDOW_STRIDE = 0x20
APB_PORT_BASE = 0x1000
APB_PORT_STRIDE = 0x400


def window_reg(window, offset):
    return APB_WINDOW_BASE + APB_WINDOW_STRIDE * window + offset


def port_reg(port, offset):
    return APB_PORT_BASE + APB_PORT_STRIDE * port + offset


def reg_offset(name):
    for table in (GLOBAL_REGS, WINDOW_REGS, PORT_REGS):
        for offset, reg in table.items():
            if reg.name == name:
                return offset
    raise KeyError(name)


class ApbModel:
    """APB register map: every register with its offset, reset value and access type."""

    def __init__(self, params):
        self.params = params
        self.file = RegFile()
        for offset, reg in GLOBAL_REGS.items():
            reg = reg.copy()
            if reg.name == "BUILD":
                reg.reset = (params.num_ports | params.slot_bits << 8
                             | (params.replay_bytes // 1024) << 16 | params.mps_code_supported << 24)
            self.file.add(offset, reg)
        for window in range(NUM_WINDOWS):
            for offset, reg in WINDOW_REGS.items():
                self.file.add(window_reg(window, offset), reg.copy())
        for port in range(params.num_ports):
            for offset, reg in PORT_REGS.items():
                self.file.add(port_reg(port, offset), reg.copy())
        self.pulses = []
        self.held = [True] * params.num_ports
        self.on_write = None

    def reset(self):
        self.file.reset()
        self.held = [True] * self.params.num_ports

    def addresses(self):
        return sorted(self.file.regs)

    def name(self, address):
        return self.file.regs[address].name

    def reg(self, address):
        return self.file.regs[address]

    def decodes(self, address):
        return address % 4 == 0 and self.file.exists(address)

    def read(self, address):
        """(value, known mask, pslverr)"""
        if not self.decodes(address):
            return 0, 0, True
        value, known = self.file.read(address)
        return value, known, False

    def write(self, address, data, strobe=0xf):
        if not self.decodes(address):
            return True
        pulses = self.file.write(address, data, strobe)
        if address >= APB_PORT_BASE and (address - APB_PORT_BASE) % APB_PORT_STRIDE == 0x008:
            port = (address - APB_PORT_BASE) // APB_PORT_STRIDE
            if self.contain_status(port) == 0:
                self.held[port] = False
        if self.on_write is not None:
            self.on_write(address)
        if pulses:
            self.pulses.append((address, pulses))
            if address >= APB_PORT_BASE and (address - APB_PORT_BASE) % APB_PORT_STRIDE == 0x00c:
                port = (address - APB_PORT_BASE) // APB_PORT_STRIDE
                self.contain(port, "software")
        return False

    def value(self, address):
        return self.file.values[address]

    def set_value(self, address, value):
        self.file.values[address] = value

    # global fields

    @property
    def ecam_enable(self):
        return bool(self.value(0x018) & 1)

    @property
    def root_bus(self):
        return (self.value(0x018) >> 8) & 0xff

    @property
    def ecam_base(self):
        return (self.value(0x014) & 0xffff) << 32 | (self.value(0x010) & 0xf0000000)

    @property
    def msi_range(self):
        base = (self.value(0x024) & 0xffff) << 32 | (self.value(0x020) & 0xfffffffc)
        limit = (self.value(0x02c) & 0xffff) << 32 | (self.value(0x028) & 0xfffffffc)
        return base, limit + 3, bool(self.value(0x030) & 1)

    def window(self, index):
        ctrl = self.value(window_reg(index, 0x00))
        size = max(12, (ctrl >> 8) & 0x3f)
        mask = (1 << size) - 1
        axi = ((self.value(window_reg(index, 0x08)) & 0xffff) << 32
               | (self.value(window_reg(index, 0x04)) & 0xfffff000))
        pcie = (self.value(window_reg(index, 0x10)) << 32
                | (self.value(window_reg(index, 0x0c)) & 0xfffff000))
        return Window(index=index, enable=bool(ctrl & 1), relaxed=bool(ctrl & 2), no_snoop=bool(ctrl & 4),
                      port=(ctrl >> 4) & 3, size=size, axi_base=axi & ~mask, pcie_base=pcie & ~mask)

    # port fields

    def port_field(self, port, offset, low=0, width=32):
        return (self.value(port_reg(port, offset)) >> low) & ((1 << width) - 1)

    def port_enabled(self, port):
        return bool(self.port_field(port, 0x000, 0, 1))

    def err_okay(self, port):
        return bool(self.port_field(port, 0x000, 2, 1))

    def contain_status(self, port):
        return self.value(port_reg(port, 0x008))

    def contained(self, port):
        """Every port leaves reset contained until software writes CONTAIN_STATUS."""
        return self.contain_status(port) != 0 or self.held[port]

    def contain(self, port, reason):
        self.file.set_bits(port_reg(port, 0x008), 1 << CONTAIN_BITS[reason])

    def cpl_timeout_us(self, port):
        return max(1, self.port_field(port, 0x010, 0, 16))

    def crs_limit(self, port):
        return self.port_field(port, 0x014, 0, 4)

    def tick(self):
        return self.value(0x040) & 0x3ff


@dataclass
class Window:
    index: int
    enable: bool
    relaxed: bool
    no_snoop: bool
    port: int
    size: int
    axi_base: int
    pcie_base: int

    def hit(self, address):
        return self.enable and self.axi_base <= address < self.axi_base + (1 << self.size)

    def translate(self, address):
        return self.pcie_base + (address - self.axi_base)

    @property
    def attr(self):
        return (TlpAttr.RO if self.relaxed else 0) | (TlpAttr.NS if self.no_snoop else 0)


# root port configuration space

# The PCI Express capability follows its standard layout from 0x48, so Root Control sits at 0x64.
CFG_DEVICE_CONTROL = 0x50
CFG_LINK_CONTROL = 0x58
CFG_ROOT_CONTROL = 0x64
CFG_DEVICE_CONTROL_2 = 0x70
CFG_L1SS_HEADER = 0x100
CFG_L1SS_CAPABILITIES = 0x104
CFG_L1SS_CONTROL_1 = 0x108
CFG_L1SS_CONTROL_2 = 0x10c

def link_capabilities(port):
    return (4 | 4 << 4 | 3 << 10 | 6 << 12 | 6 << 15 | 1 << 18 | 1 << 19 | 1 << 20 | 1 << 21 | 1 << 22
            | (port & 0xff) << 24)


def config_space_regs(params, port):
    """Type 1 header, PM capability at 0x40 and PCI Express capability at 0x48, by dword offset."""
    return {
        0x00: Reg("Vendor ID, Device ID", reset=params.vendor_id | params.device_id << 16),
        0x04: Reg("Command, Status", reset=1 << 20, rw=0x146, w1c=0xf9000000, dynamic=0xf9000000),
        0x08: Reg("Revision ID, Class Code", reset=params.revision_id | params.class_code << 8),
        0x0c: Reg("Cache Line Size, Header Type", reset=0x00010000, rw=0xff),
        0x10: Reg("BAR0"),
        0x14: Reg("BAR1"),
        0x18: Reg("Bus Numbers", rw=0x00ffffff),
        0x1c: Reg("I/O Base and Limit, Secondary Status", w1c=0xf1000000, dynamic=0xf1000000),
        0x20: Reg("Memory Base and Limit", rw=0xfff0fff0),
        0x24: Reg("Prefetchable Memory Base and Limit", reset=0x00010001, rw=0xfff0fff0),
        0x28: Reg("Prefetchable Base Upper", rw=0xffffffff),
        0x2c: Reg("Prefetchable Limit Upper", rw=0xffffffff),
        0x30: Reg("I/O Upper"),
        0x34: Reg("Capabilities Pointer", reset=0x40),
        0x38: Reg("Expansion ROM"),
        0x3c: Reg("Interrupt Line, Pin, Bridge Control", rw=0x004300ff),
        0x40: Reg("PM Capability", reset=0x01 | 0x48 << 8 | 3 << 16 | 1 << 27 | 1 << 30),
        0x44: Reg("PMCSR", reset=0x8, rw=0x103, w1c=0x8000, dynamic=0x8000),
        0x48: Reg("PCI Express Capabilities", reset=0x10 | 2 << 16 | 4 << 20),
        0x4c: Reg("Device Capabilities", reset=params.mps_code_supported | 1 << 5 | 1 << 15),
        0x50: Reg("Device Control, Device Status", reset=0x2810, rw=0x79ff, w1c=0xf0000,
                  dynamic=0x2f0000),
        0x54: Reg("Link Capabilities", reset=link_capabilities(port)),
        0x58: Reg("Link Control, Link Status", reset=1 << 28, rw=0xdd3, w1c=0xc0000000, dynamic=0xebff0000),
        0x5c: Reg("Slot Capabilities"),
        0x60: Reg("Slot Control, Slot Status", reset=1 << 22),
        CFG_ROOT_CONTROL: Reg("Root Control, Root Capabilities", reset=1 << 16, rw=0x1f),
        0x68: Reg("Root Status", w1c=1 << 16, dynamic=0x3ffff),
        0x6c: Reg("Device Capabilities 2", reset=1 | 1 << 11 | 1 << 16 | 1 << 17),
        # LTR Mechanism Enable clears when the link goes down, which the model does not see
        CFG_DEVICE_CONTROL_2: Reg("Device Control 2, Device Status 2", rw=0x170f, dynamic=1 << 10),
        0x74: Reg("Link Capabilities 2", reset=0b01111 << 1),
        0x78: Reg("Link Control 2, Link Status 2", reset=4, rw=0xffbf),
        0x7c: Reg("Slot Capabilities 2"),
        0x80: Reg("Slot Control 2, Slot Status 2"),
        CFG_L1SS_HEADER: Reg("L1 PM Substates Extended Capability Header", reset=0x0001001e),
        CFG_L1SS_CAPABILITIES: Reg("L1 PM Substates Capabilities", reset=0x00090a1f),
        CFG_L1SS_CONTROL_1: Reg("L1 PM Substates Control 1", rw=0xe3ffff0f),
        CFG_L1SS_CONTROL_2: Reg("L1 PM Substates Control 2", rw=0xfb),
    }


T_POWER_ON_SCALE_US = (2, 10, 100, 100)


def l1ss_control_1_from_apb(control_1, l1ss_ctrl, ltr_threshold):
    """Control 1 after APB writes: its enables are L1SS_CTRL[3:0] in reverse order and its threshold
    fields are LTR_THRESHOLD."""
    enables = sum(1 << (3 - bit) for bit in range(4) if l1ss_ctrl >> bit & 1)
    return (control_1 & 0x0000ff00) | enables | (ltr_threshold & 0x3ff) << 16 | (ltr_threshold >> 10 & 7) << 29


def apb_from_l1ss_control_1(control_1, l1ss_ctrl):
    """(L1SS_CTRL, LTR_THRESHOLD) after a write of Control 1."""
    enables = sum(1 << (3 - bit) for bit in range(4) if control_1 >> bit & 1)
    threshold = (control_1 >> 16 & 0x3ff) | (control_1 >> 29 & 7) << 10
    return (l1ss_ctrl & ~0xf) | enables, threshold


class ConfigSpaceModel:
    def __init__(self, params, port):
        self.params = params
        self.port = port
        self.file = RegFile()
        for offset, reg in config_space_regs(params, port).items():
            self.file.add(offset, reg)

    def reset(self):
        self.file.reset()

    def read(self, register):
        """Dword register number to (value, known mask). Unlisted offsets read zero."""
        offset = register * 4
        if self.file.exists(offset):
            return self.file.read(offset)
        return 0, 0xffffffff

    def write(self, register, data, byte_enable):
        offset = register * 4
        if not self.file.exists(offset):
            return
        if offset == 0x44 and byte_enable & 1 and (data & 3) in (1, 2):
            # PowerState writes of D1 and D2 are discarded
            data = (data & ~3) | self.file.field(0x44, 0, 2)
        self.file.write(offset, data, byte_enable)

    def reg(self, offset):
        return self.file.regs.get(offset)

    def offsets(self):
        return sorted(self.file.regs)

    def _field(self, offset, low, width):
        return self.file.field(offset, low, width)

    @property
    def memory_space_enable(self):
        return bool(self._field(0x04, 1, 1))

    @property
    def bus_master_enable(self):
        return bool(self._field(0x04, 2, 1))

    @property
    def primary_bus(self):
        return self._field(0x18, 0, 8)

    @property
    def secondary_bus(self):
        return self._field(0x18, 8, 8)

    @property
    def subordinate_bus(self):
        return self._field(0x18, 16, 8)

    @property
    def mps_bytes(self):
        code = min(self._field(0x50, 5, 3), self.params.mps_code_supported)
        return 128 << code

    @property
    def mrrs_bytes(self):
        return 128 << min(self._field(0x50, 12, 3), 5)

    @property
    def extended_tags(self):
        return bool(self._field(0x50, 8, 1))

    @property
    def ten_bit_tags(self):
        return bool(self._field(CFG_DEVICE_CONTROL_2, 12, 1))

    @property
    def tag_bits(self):
        """Tag width the enables ask for: 10, 8 or 5 bits."""
        if self.ten_bit_tags:
            return 10
        return 8 if self.extended_tags else 5

    @property
    def ido_request(self):
        return bool(self._field(CFG_DEVICE_CONTROL_2, 8, 1))

    @property
    def ido_completion(self):
        return bool(self._field(CFG_DEVICE_CONTROL_2, 9, 1))

    @property
    def crs_visibility(self):
        return bool(self._field(CFG_ROOT_CONTROL, 4, 1))

    @property
    def aspm_control(self):
        return self._field(0x58, 0, 2)

    @property
    def relaxed_ordering_enable(self):
        return bool(self._field(0x50, 4, 1))

    @property
    def no_snoop_enable(self):
        return bool(self._field(0x50, 11, 1))

    @property
    def completion_timeout_value(self):
        return self._field(CFG_DEVICE_CONTROL_2, 0, 4)


# burst geometry

@dataclass
class Burst:
    address: int
    length: int = 0
    size: int = 5
    burst: int = INCR
    lock: int = 0
    ident: int = 0

    @property
    def beats(self):
        return self.length + 1

    @property
    def beat_bytes(self):
        return 1 << self.size

    def beat_address(self, index):
        step = self.beat_bytes
        aligned = self.address & ~(step - 1)
        if self.burst == FIXED:
            return self.address
        if self.burst == WRAP:
            total = step * self.beats
            low = (self.address // total) * total
            return low + ((aligned - low + index * step) % total) if index else self.address
        return self.address if index == 0 else aligned + index * step

    def beat_lanes(self, index):
        """Byte lanes [low, high) that beat index selects on the 256-bit bus."""
        address = self.beat_address(index)
        step = self.beat_bytes
        low = address % HOST_BYTES
        high = (address & ~(step - 1)) % HOST_BYTES + step
        return low, high

    def beat_bytes_addresses(self, index):
        address = self.beat_address(index)
        base = address & ~(HOST_BYTES - 1)
        low, high = self.beat_lanes(index)
        return [base + lane for lane in range(low, high)]

    def read_range(self):
        """Contiguous byte range [start, end) that an INCR burst covers."""
        step = self.beat_bytes
        return self.address, (self.address & ~(step - 1)) + self.beats * step


def write_bytes(burst, beats):
    """Bytes written by a burst: {address: value} from (wdata, wstrb) beats."""
    written = {}
    for index, (data, strobe) in enumerate(beats):
        base = burst.beat_address(index) & ~(HOST_BYTES - 1)
        low, high = burst.beat_lanes(index)
        for lane in range(low, high):
            if strobe >> lane & 1:
                written[base + lane] = (data >> (8 * lane)) & 0xff
    return written


# TLP construction

def first_last_be(byte_enables):
    if len(byte_enables) == 1:
        return byte_enables[0], 0
    return byte_enables[0], byte_enables[-1]


def mem_tlp(kind, dword_address, byte_enables, requester_id, attr, data=None):
    tlp = Tlp()
    last_address = dword_address + 4 * len(byte_enables) - 1
    wide = last_address >= 1 << 32
    if kind == "write":
        tlp.fmt_type = TlpType.MEM_WRITE_64 if wide else TlpType.MEM_WRITE
        tlp.data = bytearray(data)
    else:
        tlp.fmt_type = TlpType.MEM_READ_64 if wide else TlpType.MEM_READ
    tlp.address = dword_address
    tlp.length = len(byte_enables)
    tlp.first_be, tlp.last_be = first_last_be(byte_enables)
    tlp.requester_id = requester_id
    tlp.attr = TlpAttr(attr)
    tlp.tag = 0
    return tlp


def tlp_shape_ok(dword_address, byte_enables):
    """Byte enable rules for one memory TLP of the given dwords."""
    count = len(byte_enables)
    if any(be == 0 for be in byte_enables):
        return False
    if count == 1:
        return True
    if count == 2 and dword_address % 8 == 0:
        return True
    if byte_enables[0] not in (0x8, 0xc, 0xe, 0xf):
        return False
    if byte_enables[-1] not in (0x1, 0x3, 0x7, 0xf):
        return False
    return all(be == 0xf for be in byte_enables[1:-1])


def split_write(written, to_pcie, mps, requester_id, attr):
    """MWr TLPs for the bytes of one burst, following the split rules of Memory writes."""
    if not written:
        return []
    first = min(written) & ~3
    last = max(written) & ~3
    tlps = []
    current = []

    def close():
        if current:
            address = to_pcie(current[0][0])
            data = bytearray()
            for dword, be in current:
                for byte in range(4):
                    data.append(written.get(dword + byte, 0) if be >> byte & 1 else 0)
            tlps.append(mem_tlp("write", address, [be for _, be in current], requester_id, attr, data))
            current.clear()

    for dword in range(first, last + 4, 4):
        be = sum(1 << byte for byte in range(4) if dword + byte in written)
        if be == 0:
            close()
            continue
        if current and to_pcie(dword) % mps == 0:
            close()
        if current:
            candidate = [b for _, b in current] + [be]
            if not tlp_shape_ok(to_pcie(current[0][0]), candidate):
                close()
        current.append((dword, be))
    close()
    return tlps


def split_read(pcie_start, pcie_end, mrrs, requester_id, attr):
    """MRd TLPs for [pcie_start, pcie_end), split at multiples of MRRS."""
    tlps = []
    start = pcie_start
    while start < pcie_end:
        end = min(pcie_end, (start // mrrs + 1) * mrrs)
        tlp = Tlp()
        tlp.set_addr_be(start, end - start)
        wide = (tlp.address + 4 * tlp.length - 1) >= 1 << 32
        tlp.fmt_type = TlpType.MEM_READ_64 if wide else TlpType.MEM_READ
        tlp.requester_id = requester_id
        tlp.attr = TlpAttr(attr)
        tlps.append(tlp)
        start = end
    return tlps


def cfg_tlp(write, type1, bus, device, function, register, byte_enable, requester_id, data=None):
    tlp = Tlp()
    if write:
        tlp.fmt_type = TlpType.CFG_WRITE_1 if type1 else TlpType.CFG_WRITE_0
        tlp.data = bytearray(data if data is not None else bytes(4))
    else:
        tlp.fmt_type = TlpType.CFG_READ_1 if type1 else TlpType.CFG_READ_0
    tlp.length = 1
    tlp.first_be = byte_enable
    tlp.last_be = 0
    tlp.completer_id = PcieId(bus, device, function)
    tlp.address = register * 4
    tlp.requester_id = requester_id
    return tlp


# request outcomes

@dataclass
class Target:
    kind: str
    port: int = None
    window: int = None
    pcie_address: int = None
    attr: int = 0
    bus: int = 0
    device: int = 0
    function: int = 0
    register: int = 0


@dataclass
class Expected:
    """What one AXI burst must produce.

    resp is the response when it does not depend on the link (None otherwise). tlps are the TLPs the
    request must send, in order, with tag 0 in place of the tag of a non-posted request. For a read,
    data is the expected data per beat where it does not depend on the link.
    """
    kind: str
    burst: Burst
    target: Target
    write: bool
    resp: int = None
    tlps: list = field(default_factory=list)
    posted: bool = False
    beat_data: list = None
    beat_known: list = None
    config_read_lanes: tuple = None
    byte_enable: int = 0


class RootComplexModel:
    """Transaction-level model of the outbound path, the register map and the ordering and tag rules."""

    def __init__(self, params=None):
        self.params = params or Params()
        self.apb = ApbModel(self.params)
        self.cfg = [ConfigSpaceModel(self.params, port) for port in range(self.params.num_ports)]
        self.apb.on_write = self._apb_written

    def reset(self):
        self.apb.reset()
        for cfg in self.cfg:
            cfg.reset()

    def requester_id(self, port):
        return PcieId(self.apb.root_bus, port, 0)

    # L1 substate enables and threshold, one state seen from APB and configuration space

    def _apb_written(self, address):
        if address < APB_PORT_BASE:
            return
        port, offset = divmod(address - APB_PORT_BASE, APB_PORT_STRIDE)
        if port < self.params.num_ports and offset in (0x060, 0x064):
            cfg = self.cfg[port].file
            cfg.values[CFG_L1SS_CONTROL_1] = l1ss_control_1_from_apb(
                cfg.values[CFG_L1SS_CONTROL_1], self.apb.value(port_reg(port, 0x060)),
                self.apb.value(port_reg(port, 0x064)))

    def _cfg_written(self, port, offset, byte_enable):
        cfg = self.cfg[port].file
        if offset == CFG_L1SS_CONTROL_1:
            l1ss, threshold = apb_from_l1ss_control_1(cfg.values[CFG_L1SS_CONTROL_1],
                                                      self.apb.value(port_reg(port, 0x060)))
            self.apb.set_value(port_reg(port, 0x060), l1ss)
            self.apb.set_value(port_reg(port, 0x064), threshold)
        elif offset == CFG_L1SS_CONTROL_2 and byte_enable & 1:
            control_2 = cfg.values[CFG_L1SS_CONTROL_2]
            t_power_on = min(255, (control_2 >> 3 & 0x1f) * T_POWER_ON_SCALE_US[control_2 & 3])
            l1ss = self.apb.value(port_reg(port, 0x060))
            self.apb.set_value(port_reg(port, 0x060), (l1ss & ~0xff00) | t_power_on << 8)

    def cpl_timeout_ns(self, port):
        """Completion timeout in ns: microseconds are counted in TICK host cycles."""
        return self.cpl_timeout_us(port) * self.apb.tick() * 1000.0 / 533.0

    def cpl_timeout_us(self, port):
        value = self.cfg[port].completion_timeout_value
        if value == 0b0001:
            return 90
        if value == 0b0010:
            return 9000
        return self.apb.cpl_timeout_us(port)

    # decode

    def decode(self, address):
        apb = self.apb
        if apb.ecam_enable and apb.ecam_base <= address < apb.ecam_base + ECAM_BYTES:
            offset = address - apb.ecam_base
            bus = (offset >> 20) & 0xff
            device = (offset >> 15) & 0x1f
            function = (offset >> 12) & 0x7
            register = (offset >> 2) & 0x3ff
            target = Target("ecam_none", bus=bus, device=device, function=function, register=register)
            if bus == apb.root_bus:
                if device < self.params.num_ports and function == 0:
                    target.kind = "ecam_root"
                    target.port = device
                else:
                    target.kind = "ecam_root_none"
                return target
            for port, cfg in enumerate(self.cfg):
                if bus == cfg.secondary_bus:
                    target.port = port
                    target.kind = "ecam_type0" if device == 0 else "ecam_secondary_none"
                    return target
                if cfg.secondary_bus < bus <= cfg.subordinate_bus:
                    target.port = port
                    target.kind = "ecam_type1"
                    return target
            return target
        for index in range(NUM_WINDOWS):
            window = apb.window(index)
            if window.hit(address):
                # RO and NS go out only while the port's Device Control enables them
                attr = int(window.attr)
                if window.port < self.params.num_ports:
                    cfg = self.cfg[window.port]
                    attr &= (TlpAttr.RO if cfg.relaxed_ordering_enable else 0) | \
                        (TlpAttr.NS if cfg.no_snoop_enable else 0)
                return Target("window", port=window.port, window=index,
                              pcie_address=window.translate(address), attr=attr)
        return Target("unmapped")

    def port_usable(self, port):
        return (port is not None and port < self.params.num_ports and self.apb.port_enabled(port)
                and not self.apb.contained(port))

    def error_resp(self, port):
        if port is not None and port < self.params.num_ports and self.apb.err_okay(port):
            return OKAY
        return SLVERR

    # requests

    def read_request(self, burst):
        target = self.decode(burst.address)
        expected = Expected(kind="read", burst=burst, target=target, write=False)
        beats = burst.beats
        ones = [(1 << (8 * HOST_BYTES)) - 1] * beats
        known = [self._lane_mask(burst, index) for index in range(beats)]
        expected.beat_known = known

        def answer(resp):
            expected.resp = resp
            expected.beat_data = ones
            return expected

        if target.kind == "unmapped":
            expected.kind = "decerr"
            return answer(DECERR)
        if target.kind.startswith("ecam"):
            if burst.burst != INCR or burst.length != 0 or burst.size > 2:
                expected.kind = "error"
                return answer(self.error_resp(target.port if target.kind != "ecam_root" else None))
            low, high = burst.beat_lanes(0)
            dword_lane = low & ~3
            byte_enable = sum(1 << (lane - dword_lane) for lane in range(low, high))
            expected.byte_enable = byte_enable
            expected.config_read_lanes = (low, high)
            if target.kind == "ecam_root":
                value, value_known = self.cfg[target.port].read(target.register)
                expected.kind = "config_local"
                expected.resp = OKAY
                expected.beat_data = [value << (8 * dword_lane)]
                lanes = sum(0xff << (8 * lane) for lane in range(low, high))
                expected.beat_known = [(value_known << (8 * dword_lane)) & lanes]
                return expected
            if target.kind in ("ecam_none", "ecam_root_none", "ecam_secondary_none"):
                expected.kind = "config_none"
                expected.resp = OKAY
                expected.beat_data = ones
                return expected
            if not self.port_usable(target.port):
                expected.kind = "contained"
                return answer(self.error_resp(target.port))
            expected.kind = "config_read"
            expected.tlps = [cfg_tlp(False, target.kind == "ecam_type1", target.bus, target.device,
                                     target.function, target.register, byte_enable,
                                     self.requester_id(target.port))]
            return expected
        if burst.burst != INCR:
            expected.kind = "error"
            return answer(self.error_resp(target.port))
        if not self.port_usable(target.port):
            expected.kind = "contained"
            return answer(self.error_resp(target.port))
        start, end = burst.read_range()
        window = self.apb.window(target.window)
        cfg = self.cfg[target.port]
        expected.kind = "mem_read"
        expected.tlps = split_read(window.translate(start), window.translate(end), cfg.mrrs_bytes,
                                   self.requester_id(target.port), target.attr)
        return expected

    def write_request(self, burst, beats):
        """Outcome of a write burst; beats are (wdata, wstrb) pairs. Root-bus writes update the model."""
        target = self.decode(burst.address)
        expected = Expected(kind="write", burst=burst, target=target, write=True)
        if target.kind == "unmapped":
            expected.kind = "decerr"
            expected.resp = DECERR
            return expected
        if target.kind.startswith("ecam"):
            # the shape is judged by AWSIZE as for reads, then the enabled bytes by the strobes
            data, strobe = beats[0] if beats else (0, 0)
            low, high = burst.beat_lanes(0)
            dword_lane = low & ~3
            strobe &= sum(1 << lane for lane in range(low, high))
            if burst.burst != INCR or burst.length != 0 or burst.size > 2 or strobe & ~(0xf << dword_lane):
                expected.kind = "error"
                expected.resp = self.error_resp(target.port if target.kind != "ecam_root" else None)
                return expected
            byte_enable = (strobe >> dword_lane) & 0xf
            dword = (data >> (8 * dword_lane)) & 0xffffffff
            expected.byte_enable = byte_enable
            if target.kind == "ecam_root":
                self.cfg[target.port].write(target.register, dword, byte_enable)
                self._cfg_written(target.port, target.register * 4, byte_enable)
                expected.kind = "config_local"
                expected.resp = OKAY
                return expected
            if target.kind in ("ecam_none", "ecam_root_none", "ecam_secondary_none"):
                expected.kind = "config_none"
                expected.resp = OKAY
                return expected
            if not self.port_usable(target.port):
                expected.kind = "contained"
                expected.resp = self.error_resp(target.port)
                return expected
            if byte_enable == 0:
                expected.kind = "config_none"
                expected.resp = OKAY
                return expected
            expected.kind = "config_write"
            expected.tlps = [cfg_tlp(True, target.kind == "ecam_type1", target.bus, target.device,
                                     target.function, target.register, byte_enable,
                                     self.requester_id(target.port), dword.to_bytes(4, "little"))]
            return expected
        if burst.burst != INCR:
            expected.kind = "error"
            expected.resp = self.error_resp(target.port)
            return expected
        if not self.port_usable(target.port):
            expected.kind = "contained"
            expected.resp = self.error_resp(target.port)
            return expected
        window = self.apb.window(target.window)
        cfg = self.cfg[target.port]
        written = write_bytes(burst, beats)
        expected.kind = "mem_write"
        expected.posted = True
        expected.resp = OKAY
        expected.tlps = split_write(written, window.translate, cfg.mps_bytes,
                                    self.requester_id(target.port), target.attr)
        return expected

    @staticmethod
    def _lane_mask(burst, index):
        low, high = burst.beat_lanes(index)
        return sum(0xff << (8 * lane) for lane in range(low, high))

    # responses from completions

    def read_response(self, expected, completions):
        """Per-beat (resp, data, known mask) of a read from the completions of each of its TLPs.

        completions[i] is the list of completion Tlps that finished TLP i, or None when TLP i timed out
        or was never answered. The caller handles the timeout prefix rule (see timeout_beats).
        """
        burst = expected.burst
        port = expected.target.port
        error = self.error_resp(port)
        ones = (1 << (8 * HOST_BYTES)) - 1
        if expected.kind == "config_read":
            cpls = completions[0]
            known = expected.beat_known[0]
            status, dword = self.config_read_value(expected, cpls)
            if status == "timeout":
                return [(error, ones, known)]
            if status == "error":
                return [(OKAY, ones, known)]
            return [(OKAY, dword << (8 * (expected.config_read_lanes[0] & ~3)), known)]
        window = self.apb.window(expected.target.window)
        byte_value = {}
        bad = set()
        for tlp, cpls in zip(expected.tlps, completions):
            first = tlp.address + tlp.get_first_be_offset()
            count = tlp.get_be_byte_count()
            tlp_bytes = range(first, first + count)
            if cpls is None:
                bad.update(tlp_bytes)
                continue
            got = {}
            for cpl in cpls:
                # byte count is what remains of the request, so it places the completion
                low = first + count - cpl.byte_count
                skip = cpl.lower_address & 3
                carried = max(0, min(cpl.byte_count, len(cpl.data) - skip))
                if cpl.status != CplStatus.SC or cpl.ep:
                    if cpl.ep and cpl.data:
                        bad.update(range(low, low + carried))
                    else:
                        bad.update(range(low, first + count))
                    continue
                for offset in range(carried):
                    got[low + offset] = cpl.data[skip + offset]
            for address in tlp_bytes:
                if address in got and address not in bad:
                    byte_value[address] = got[address]
                elif address not in bad:
                    bad.add(address)
        beats = []
        for index in range(burst.beats):
            addresses = burst.beat_bytes_addresses(index)
            known = self._lane_mask(burst, index)
            pcie = [window.translate(a) for a in addresses]
            if any(p in bad or p not in byte_value for p in pcie):
                beats.append((error, ones, known))
                continue
            data = 0
            for address, p in zip(addresses, pcie):
                data |= byte_value[p] << (8 * (address % HOST_BYTES))
            beats.append((OKAY, data, known))
        return beats

    def config_read_value(self, expected, cpls):
        """('ok', dword) | ('error', None) | ('timeout', None) for a configuration read."""
        if cpls is None:
            return "timeout", None
        cpl = cpls[-1]
        if cpl.status == CplStatus.SC and cpl.data and not cpl.ep:
            return "ok", int.from_bytes(bytes(cpl.data[:4]), "little")
        return "error", None

    def crs_outcome(self, expected, crs_count):
        """Response of a configuration request that got crs_count CRS completions in a row.

        Returns (done, resp, data): done is False while another reissue is owed.
        """
        port = expected.target.port
        if (not expected.write and expected.target.register == 0 and (expected.byte_enable & 0x3) == 0x3
                and self.cfg[port].crs_visibility):
            return True, OKAY, 0xffff0001
        if crs_count <= self.apb.crs_limit(port):
            return False, None, None
        if expected.write:
            return True, self.error_resp(port), None
        return True, OKAY, ALL_ONES_DW

    def config_write_resp(self, expected, cpl):
        if cpl is None:
            return self.error_resp(expected.target.port)
        if cpl.status == CplStatus.SC:
            return OKAY
        return self.error_resp(expected.target.port)


# tag rules

def valid_generations(params):
    gens = []
    for generation in range(1 << params.generation_bits):
        tag = generation << params.slot_bits
        if tag >> 8:
            gens.append(generation)
    return gens


def tag_limit(params, bits):
    """Requests a port may have outstanding with tags of the given width."""
    return 32 if bits == 5 else params.num_tags


def tag_slots(params, bits):
    """Slots a port may use with tags of the given width."""
    return min(params.num_tags, 32) if bits == 5 else params.num_tags


def fresh_tag(params, bits, slot):
    """Tag of a slot's first use after reset or after a change of width."""
    if bits == 10:
        return valid_generations(params)[0] << params.slot_bits | slot
    return slot


def tag_fits(params, bits, tag):
    if bits == 10:
        return tag >> 8 != 0 and tag < 1 << 10
    return tag < tag_slots(params, bits)


class TagTracker:
    """Outstanding tags of one port, checked against the Tags and completion timeout rules.

    ordered also checks that slots are first taken in order from slot 0 after reset and after each
    change of width."""

    def __init__(self, params, ordered=False):
        self.params = params
        self.ordered = ordered
        self.outstanding = {}
        self.last_generation = {}
        self.timed_out = {}
        self.errors = []
        self.peak = 0
        self.mode = None
        self.used = set()

    def split(self, tag):
        slot = tag & ((1 << self.params.slot_bits) - 1)
        return slot, tag >> self.params.slot_bits

    def _holding(self, time):
        return any(time is None or time < free_at for free_at in self.timed_out.values())

    def _width(self, tag, wanted, time, contained_since, burst_bits, busy):
        """Width the port must be using. The rest of a read burst keeps the width of its first request.
        A change waits until no slot is in use (busy: a response is still owed on s_axi), and held slots
        (timed out, or outstanding at containment) are not all visible here, so while one may be held
        the tag itself decides between the old and the new width."""
        if burst_bits is not None:
            return burst_bits
        if self.mode is None:
            return wanted
        if wanted == self.mode or self.outstanding or busy:
            return self.mode
        if self._holding(time) or contained_since:
            fits_new = tag_fits(self.params, wanted, tag)
            fits_old = tag_fits(self.params, self.mode, tag)
            return wanted if fits_new and not fits_old else self.mode
        return wanted

    def restart(self):
        """Reset or a change of width: slot order and generations start again."""
        self.last_generation.clear()
        self.used.clear()

    def issue(self, tag, ten_bit, request, time=None, contained_since=False, tag_bits=None, burst_bits=None,
              busy=False, retry_of=None):
        """Checks one request sent with tag and returns the tag width it was checked at. retry_of is the
        tag of the same request before a Configuration Request Retry Status, whose slot stays open, so the
        reissue carries the same tag."""
        if retry_of is not None:
            if tag != retry_of:
                self.errors.append(f"request reissued after CRS with tag {tag:#x}, it had {retry_of:#x}")
            if tag in self.outstanding:
                self.errors.append(f"tag {tag:#x} reused while outstanding")
            self.outstanding[tag] = request
            return self.mode
        wanted = tag_bits if tag_bits is not None else (10 if ten_bit else 8)
        bits = self._width(tag, wanted, time, contained_since, burst_bits, busy)
        if bits != self.mode:
            if self.mode is not None:
                self.restart()
            self.mode = bits
        ten_bit = bits == 10
        if ten_bit:
            if tag >> 8 == 0:
                self.errors.append(f"10-bit tag {tag:#x} has Tag[9:8] = 00b")
        elif tag >> 8:
            self.errors.append(f"tag {tag:#x} uses bits 9:8 with {bits}-bit tags")
        elif not tag_fits(self.params, bits, tag):
            self.errors.append(f"{bits}-bit tag {tag:#x} is not a slot below {tag_slots(self.params, bits)}")
        key = tag
        if key in self.outstanding:
            self.errors.append(f"tag {tag:#x} reused while outstanding")
        slot, generation = self.split(tag)
        if self.ordered and slot not in self.used and not contained_since:
            if slot != len(self.used):
                self.errors.append(f"slot {slot} taken first while slot {len(self.used)} was never used")
            elif tag != fresh_tag(self.params, bits, slot):
                self.errors.append(f"first use of slot {slot} has tag {tag:#x}, expected "
                                   f"{fresh_tag(self.params, bits, slot):#x}")
        self.used.add(slot)
        if ten_bit and slot in self.last_generation and not contained_since:
            previous = self.last_generation[slot]
            gens = valid_generations(self.params)
            if previous in gens:
                following = gens[(gens.index(previous) + 1) % len(gens)]
                if generation != following:
                    self.errors.append(f"slot {slot} reissued with generation {generation}, "
                                       f"expected {following} after {previous}")
        if slot in self.timed_out and time is not None:
            free_at = self.timed_out[slot]
            if time < free_at:
                self.errors.append(f"slot {slot} reissued at {time} before its quarantine ended at {free_at}")
        if ten_bit:
            self.last_generation[slot] = generation
        self.outstanding[key] = request
        self.peak = max(self.peak, len(self.outstanding))
        limit = tag_limit(self.params, bits)
        if len(self.outstanding) > limit:
            self.errors.append(f"{len(self.outstanding)} requests outstanding with {bits}-bit tags, at most "
                               f"{limit} allowed (NUM_TAGS {self.params.num_tags})")
        return bits

    def lookup(self, tag):
        return self.outstanding.get(tag, self.outstanding.get(tag & 0xff) if tag < 256 else None)

    def finish(self, tag):
        self.outstanding.pop(tag, None)

    def timeout(self, tag, time, period):
        self.outstanding.pop(tag, None)
        slot, _ = self.split(tag)
        self.timed_out[slot] = time + period


# inbound

INBOUND_BURST_BYTES = 256


def inbound_bursts(address, length):
    """AXI bursts (address, beats) for an inbound request of length bytes at address.

    Bursts are 32-byte aligned, at most 256 bytes and never cross a 256-byte boundary.
    """
    bursts = []
    start = address & ~(HOST_BYTES - 1)
    end = (address + length + HOST_BYTES - 1) & ~(HOST_BYTES - 1)
    while start < end:
        stop = min(end, (start // INBOUND_BURST_BYTES + 1) * INBOUND_BURST_BYTES)
        bursts.append((start, (stop - start) // HOST_BYTES))
        start = stop
    return bursts


def inbound_cache(attr):
    return 0b0000 if int(attr) & TlpAttr.NS else 0b0011


INBOUND_PROT = 0b010


def touches_range(tlp, base, limit):
    """Whether any dword of a memory write lies in the inclusive range from base to limit."""
    first = tlp.address & ~3
    last = first + 4 * ((tlp.length or 1024) - 1)
    return base <= limit and first <= limit and last >= base


def inbound_action(tlp, msi_range=None, bus_master=True):
    """Handling of a received TLP: 'axi_write', 'msi', 'axi_read', 'zero_read', 'ur', 'drop_ur',
    'drop_poisoned', 'completion' or 'message'."""
    kind = tlp.fmt_type
    if kind in CPL_TYPES:
        return "completion"
    if kind.name.startswith("MSG"):
        return "message"
    if kind in MEM_WRITE_TYPES:
        if not bus_master:
            return "drop_ur"
        if tlp.address >= 1 << 48:
            return "drop_ur"
        if tlp.ep:
            return "drop_poisoned"
        if msi_range is not None:
            base, limit, enable = msi_range
            if enable and base <= tlp.address <= limit and tlp.length == 1:
                return "msi"
            if enable and touches_range(tlp, base, limit):
                return "drop_ur"
        return "axi_write"
    if kind in MEM_READ_TYPES:
        if not bus_master or tlp.address >= 1 << 48:
            return "ur"
        if tlp.length == 1 and tlp.first_be == 0:
            return "zero_read"
        return "axi_read"
    if tlp.is_posted():
        return "drop_ur"
    return "ur"


# received messages with an action of their own, by message code
MESSAGE_ACTIONS = {0x18: "pm_pme", 0x1b: "pme_to_ack", 0x30: "error", 0x31: "error", 0x33: "error", 0x10: "ltr",
                   0x7f: "drop", 0x00: "drop"}
MESSAGE_ACTIONS.update({code: "intx" for code in range(0x20, 0x28)})


def message_action(code):
    """Handling of a received message: 'intx', 'pm_pme', 'pme_to_ack', 'error', 'ltr', 'drop' (vendor
    type 1 and unlock, dropped silently) or 'unsupported' (dropped and logged as an unsupported request)."""
    return MESSAGE_ACTIONS.get(code, "unsupported")


def completion_attr(request_attr, ido_completion):
    """Attributes of a completion to an inbound request. IDO is kept only while IDO Completion Enable is
    set in Device Control 2."""
    attr = int(request_attr)
    return attr if ido_completion else attr & ~int(TlpAttr.IDO)


def completion_split_ok(request_address, request_bytes, cpls, mps):
    """Completions for one inbound read: at most MPS each, every one but the last ends on a 64-byte
    boundary, byte counts and lower addresses consistent, data in address order."""
    errors = []
    address = request_address
    remaining = request_bytes
    for index, cpl in enumerate(cpls):
        size = len(cpl.data)
        if size > mps:
            errors.append(f"completion {index} carries {size} bytes, MPS {mps}")
        if cpl.byte_count != remaining:
            errors.append(f"completion {index} byte count {cpl.byte_count}, expected {remaining}")
        if cpl.lower_address != address & 0x7f:
            errors.append(f"completion {index} lower address {cpl.lower_address:#x}, expected {address & 0x7f:#x}")
        carried = min(remaining, size - (address & 3))
        end = address + carried
        if index < len(cpls) - 1 and end % 64:
            errors.append(f"completion {index} ends at {end:#x}, not on a 64-byte boundary")
        address = end
        remaining -= carried
    if remaining:
        errors.append(f"{remaining} bytes never completed")
    return errors
