"""Expected register map of onx_regs, written by hand from the interface specification (Registers)."""

from dataclasses import dataclass

ID_VALUE = 0x4F4E5801
WIN_BASE = 0x0100
WIN_STRIDE = 0x20
NUM_WINDOWS = 8
PORT_BASE = 0x1000
PORT_STRIDE = 0x400
ALL_ONES = 0xFFFFFFFF


@dataclass
class Reg:
    name: str
    offset: int
    access: str            # RW, RO, W1C, or a mix given by the masks below
    reset: int = 0
    rw: int = 0            # bits that read back what was written
    w1c: int = 0           # bits cleared by writing one
    w1s: int = 0           # bits that act on a written one and read zero
    dynamic: int = 0       # bits driven by the block's inputs or events
    clear_all: bool = False


GLOBAL_REGS = [
    Reg("ID", 0x000, "RO", reset=ID_VALUE),
    Reg("BUILD", 0x004, "RO"),
    Reg("ECAM_BASE_LO", 0x010, "RW", rw=0xF0000000),
    Reg("ECAM_BASE_HI", 0x014, "RW", rw=0x0000FFFF),
    Reg("ECAM_CTRL", 0x018, "RW", rw=0x0000FF01),
    Reg("MSI_BASE_LO", 0x020, "RW", rw=0xFFFFFFFC),
    Reg("MSI_BASE_HI", 0x024, "RW", rw=0x0000FFFF),
    Reg("MSI_LIMIT_LO", 0x028, "RW", rw=0xFFFFFFFC),
    Reg("MSI_LIMIT_HI", 0x02C, "RW", rw=0x0000FFFF),
    Reg("MSI_CTRL", 0x030, "RW", rw=0x1),
    Reg("TICK", 0x040, "RW", reset=533, rw=0x3FF),
]

WINDOW_REGS = [
    Reg("WIN_CTRL", 0x00, "RW", rw=0x3F37),
    Reg("WIN_AXI_LO", 0x04, "RW", rw=0xFFFFF000),
    Reg("WIN_AXI_HI", 0x08, "RW", rw=0x0000FFFF),
    Reg("WIN_PCIE_LO", 0x0C, "RW", rw=0xFFFFF000),
    Reg("WIN_PCIE_HI", 0x10, "RW", rw=0xFFFFFFFF),
]

ERR_MASK = 0x0007FFFE
# uncorrectable codes and the ones fatal by default
ERR_UNCOR = sum(1 << c for c in (1, 2, 3, 4, 5, 6, 7, 12, 16, 17, 18))
ERR_FATAL_RESET = sum(1 << c for c in (1, 6, 7, 12, 16))
ERR_ADVISORY = sum(1 << c for c in (3, 5))
ERR_CORRECTABLE = sum(1 << c for c in (8, 9, 10, 11))

PORT_REGS = [
    Reg("PORT_CTRL", 0x000, "RW", rw=0x1F, w1s=0x100),
    Reg("PORT_STATUS", 0x004, "RO", reset=0x00100004, dynamic=0x001FF7F7),
    Reg("CONTAIN_STATUS", 0x008, "W1C", reset=0x10, w1c=0xFF, dynamic=0xFF),
    Reg("CONTAIN_CTRL", 0x00C, "RW", reset=0x80, rw=0x82, w1s=0x1),
    Reg("CPL_TIMEOUT", 0x010, "RW", reset=10000, rw=0xFFFF),
    Reg("CRS_CTRL", 0x014, "RW", reset=4, rw=0xF),
    Reg("ACK_LATENCY", 0x018, "RW", reset=256, rw=0xFFFF),
    Reg("REPLAY_TIMEOUT", 0x01C, "RW", reset=768, rw=0xFFFF),
    Reg("L0S_IDLE", 0x020, "RW", reset=256, rw=0xFFFF),
    Reg("L1_IDLE", 0x024, "RW", reset=4096, rw=0xFFFF),
    Reg("STALL_LIMIT", 0x028, "RW", rw=0xFFFF),
    Reg("ERR_STATUS", 0x030, "W1C", w1c=ERR_MASK, dynamic=ERR_MASK),
    Reg("ERR_IRQ_MASK", 0x034, "RW", rw=ERR_MASK),
    Reg("ERR_LOG_CODE", 0x038, "RO", dynamic=0xC000001F),
    Reg("ERR_SEVERITY", 0x03C, "RW", reset=ERR_FATAL_RESET, rw=ERR_UNCOR),
    Reg("ERR_LOG_HDR0", 0x040, "RO", dynamic=ALL_ONES),
    Reg("ERR_LOG_HDR1", 0x044, "RO", dynamic=ALL_ONES),
    Reg("ERR_LOG_HDR2", 0x048, "RO", dynamic=ALL_ONES),
    Reg("ERR_LOG_HDR3", 0x04C, "RO", dynamic=ALL_ONES),
    Reg("ROOT_ERR_STATUS", 0x050, "W1C", w1c=0x1F, dynamic=0x1F),
    Reg("ROOT_ERR_SOURCE", 0x054, "RO", dynamic=ALL_ONES),
    Reg("ERR_COUNT", 0x058, "W1C", w1c=ALL_ONES, dynamic=ALL_ONES, clear_all=True),
    Reg("L1SS_CTRL", 0x060, "RW", rw=0xFF0F),
    Reg("LTR_THRESHOLD", 0x064, "RW", rw=0x1FFF),
    Reg("LTR_STATUS", 0x068, "RO", dynamic=ALL_ONES),
    Reg("L12_RESIDENCY", 0x06C, "W1C", w1c=ALL_ONES, dynamic=ALL_ONES, clear_all=True),
    Reg("PME_STATUS", 0x070, "W1C", w1c=0xF, dynamic=0xFFFF000F),
    Reg("PME_CTRL", 0x074, "RW", rw=0x00FF0006, w1s=0x1),
    Reg("INTX_STATUS", 0x078, "RO", dynamic=0xF),
    Reg("IRQ_CTRL", 0x07C, "RW", rw=0x3),
]

# err_code_e
ERR_CODES = {
    "MALFORMED": 1, "UNSUPPORTED": 2, "POISONED": 3, "CPL_TIMEOUT": 4, "UNEXPECTED_CPL": 5,
    "RX_OVERFLOW": 6, "FC_PROTOCOL": 7, "BAD_TLP": 8, "BAD_DLLP": 9, "REPLAY_ROLLOVER": 10,
    "REPLAY_TIMEOUT": 11, "SURPRISE_DOWN": 12, "MSG_COR": 13, "MSG_NONFATAL": 14, "MSG_FATAL": 15,
    "DLL_PROTOCOL": 16, "CPL_ABORT": 17, "UR_CPL": 18,
}

SIZE_CODES = {128: 0, 256: 1, 512: 2, 1024: 3, 2048: 4, 4096: 5}


def build_value(num_ports, num_tags, replay_bytes, max_payload):
    return (num_ports | (num_tags.bit_length() - 1) << 8 | (replay_bytes // 1024) << 16 |
            SIZE_CODES[max_payload] << 24)


def global_addr(reg):
    return reg.offset


def window_addr(w, reg):
    return WIN_BASE + WIN_STRIDE * w + reg.offset


def port_addr(p, reg):
    return PORT_BASE + PORT_STRIDE * p + reg.offset


def apb_map(num_ports):
    """Every APB register as (address, Reg, group index or None)."""
    out = [(global_addr(r), r, None) for r in GLOBAL_REGS]
    for w in range(NUM_WINDOWS):
        out += [(window_addr(w, r), r, w) for r in WINDOW_REGS]
    for p in range(num_ports):
        out += [(port_addr(p, r), r, p) for r in PORT_REGS]
    return out


# root port configuration space (Type 1 header, PM capability at 0x40, PCIe capability at 0x48)
@dataclass
class CfgReg:
    name: str
    offset: int
    ro: int = 0            # constant bits read
    rw: int = 0
    w1c: int = 0
    reset: int = 0         # reset value of the rw bits
    dynamic: int = 0


CFG_REGS = [
    CfgReg("CFG_ID", 0x00),                                   # parameters
    CfgReg("CFG_COMMAND", 0x04, ro=1 << 20, rw=0x146,
           w1c=(1 << 24) | (1 << 27) | (1 << 28) | (1 << 29) | (1 << 30) | (1 << 31)),
    CfgReg("CFG_CLASS", 0x08),                                # parameters
    CfgReg("CFG_HEADER", 0x0C, ro=0x01 << 16, rw=0xFF),
    CfgReg("CFG_BAR0", 0x10),
    CfgReg("CFG_BAR1", 0x14),
    CfgReg("CFG_BUS", 0x18, rw=0x00FFFFFF),
    CfgReg("CFG_SEC_STATUS", 0x1C, w1c=(1 << 24) | (1 << 28) | (1 << 29) | (1 << 30) | (1 << 31)),
    CfgReg("CFG_MEM", 0x20, rw=0xFFF0FFF0),
    CfgReg("CFG_PREF_MEM", 0x24, ro=0x00010001, rw=0xFFF0FFF0),
    CfgReg("CFG_PREF_BASE_UPPER", 0x28, rw=ALL_ONES),
    CfgReg("CFG_PREF_LIMIT_UPPER", 0x2C, rw=ALL_ONES),
    CfgReg("CFG_CAP_PTR", 0x34, ro=0x40),
    CfgReg("CFG_INTERRUPT", 0x3C, rw=0xFF | (1 << 16) | (1 << 17) | (1 << 22)),
    CfgReg("CFG_PM_CAP", 0x40, ro=0x01 | 0x48 << 8 | (3 | 1 << 11 | 1 << 14) << 16),
    CfgReg("CFG_PMCSR", 0x44, ro=1 << 3, rw=0x3 | 1 << 8, w1c=1 << 15),
    CfgReg("CFG_PCIE_CAP", 0x48, ro=0x10 | 0x00 << 8 | (2 | 4 << 4) << 16),
    CfgReg("CFG_DEV_CAP", 0x4C),                              # parameters
    CfgReg("CFG_DEV_CTRL", 0x50, rw=0x000F | 1 << 4 | 7 << 5 | 1 << 8 | 1 << 11 | 7 << 12,
           reset=2 << 12 | 1 << 4 | 1 << 11, w1c=0xF << 16, dynamic=1 << 21),
    CfgReg("CFG_LINK_CAP", 0x54),                             # port number
    CfgReg("CFG_LINK_CTRL", 0x58, ro=1 << 28,
           rw=0x3 | 1 << 4 | 1 << 6 | 1 << 7 | 1 << 8 | 1 << 10 | 1 << 11, w1c=1 << 30 | 1 << 31,
           dynamic=0xF << 16 | 0x3F << 20 | 1 << 27 | 1 << 29 | 1 << 30 | 1 << 31),
    CfgReg("CFG_SLOT_CAP", 0x5C),
    CfgReg("CFG_SLOT_CTRL", 0x60, ro=1 << 22),
    CfgReg("CFG_ROOT_CTRL", 0x64, ro=1 << 16, rw=0x1F),
    CfgReg("CFG_ROOT_STATUS", 0x68, w1c=1 << 16, dynamic=0x3FFFF),
    CfgReg("CFG_DEV_CAP2", 0x6C, ro=0b0001 | 1 << 11 | 1 << 16 | 1 << 17),
    CfgReg("CFG_DEV_CTRL2", 0x70, rw=0xF | 1 << 8 | 1 << 9 | 1 << 10 | 1 << 12),
    CfgReg("CFG_LINK_CAP2", 0x74, ro=0b01111 << 1),
    CfgReg("CFG_LINK_CTRL2", 0x78, rw=0xFFFF & ~(1 << 6), reset=4),
    CfgReg("CFG_SLOT_CAP2", 0x7C),
    CfgReg("CFG_SLOT_CTRL2", 0x80),
    # l1 pm substates extended capability
    CfgReg("CFG_L1SS_HEADER", 0x100, ro=0x001E | 1 << 16),
    CfgReg("CFG_L1SS_CAP", 0x104, ro=0x1F | 10 << 8 | 1 << 16 | 1 << 19),
    CfgReg("CFG_L1SS_CTRL1", 0x108, rw=0xF | 0xFF << 8 | 0x3FF << 16 | 0x7 << 29),
    CfgReg("CFG_L1SS_CTRL2", 0x10C, rw=0x3 | 0x1F << 3),
]

# completion timeout value encodings of range a and the timeout used for each, in microseconds
CPL_TIMEOUT_RANGE_A = {0b0001: 90, 0b0010: 9000}
# t_power_on scale codes in microseconds (11b is reserved and treated as the largest)
T_POWER_ON_SCALE = {0: 2, 1: 10, 2: 100, 3: 100}


def t_power_on_us(ctrl2):
    return min(255, ((ctrl2 >> 3) & 0x1F) * T_POWER_ON_SCALE[ctrl2 & 3])


def link_cap(port):
    return (4 | 4 << 4 | 0b11 << 10 | 0b110 << 12 | 0b110 << 15 | 1 << 18 | 1 << 19 | 1 << 20 |
            1 << 21 | 1 << 22 | port << 24)


def cfg_constants(params, port):
    """Constant read values of the parameter-dependent registers."""
    return {
        0x00: params["DEVICE_ID"] << 16 | params["VENDOR_ID"],
        0x08: params["CLASS_CODE"] << 8 | params["REVISION_ID"],
        0x4C: SIZE_CODES[params["MAX_PAYLOAD_BYTES"]] | 1 << 5 | 1 << 15,
        0x54: link_cap(port),
    }


def cfg_table(params, port):
    """Offset -> CfgReg with the parameter-dependent constants filled in."""
    consts = cfg_constants(params, port)
    table = {}
    for r in CFG_REGS:
        ro = consts.get(r.offset, r.ro)
        table[r.offset] = CfgReg(r.name, r.offset, ro=ro, rw=r.rw, w1c=r.w1c, reset=r.reset,
                                 dynamic=r.dynamic)
    return table


def cfg_reset_value(reg):
    return reg.ro | (reg.reset & reg.rw)
