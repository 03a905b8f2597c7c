"""Error logging of onx_regs under random events and software accesses, against a model of the APB
error registers written from the specification (Registers)."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import regs_map as rm
from regs_env import Env, hdr_pack, pack, PORT_EVENT_FIELDS, PORT_STATUS_FIELDS
from regs_tests import setup

ERR = rm.ERR_CODES
RECORD_CODES = [c for c in ERR.values() if c not in (13, 14, 15)]
COUNTED = {"bad_tlp": ERR["BAD_TLP"], "bad_dllp": ERR["BAD_DLLP"],
           "replay_timeout": ERR["REPLAY_TIMEOUT"], "replay_rollover": ERR["REPLAY_ROLLOVER"]}
COUNTER_SHIFT = {"bad_tlp": 0, "bad_dllp": 8, "replay_timeout": 16, "replay_rollover": 24}
MESSAGES = {"msg_err_cor": ERR["MSG_COR"], "msg_err_nonfatal": ERR["MSG_NONFATAL"],
            "msg_err_fatal": ERR["MSG_FATAL"]}


class ErrModel:
    def __init__(self):
        self.status = 0
        self.mask = 0
        self.irq_ctrl = 0
        self.log_valid = False
        self.log_code = 0
        self.log_hdr = [0, 0, 0, 0]
        self.log_hdr_lost = 0
        self.root = 0
        self.source_cor = 0
        self.source_uncor = 0
        self.counts = dict.fromkeys(COUNTED, 0)
        self.serr = 0
        self.fatal = rm.ERR_FATAL_RESET
        self.dev_status = 0

    def event(self, ev):
        if ev.get("err_valid"):
            code = ev["err_code"]
            self.status |= 1 << code
            if not self.log_valid:
                self.log_valid = True
                self.log_code = code
                self.log_hdr = list(ev["hdr"])
                self.log_hdr_lost = ev.get("err_hdr_lost", 0)
            sev = severity(code, self.fatal)
            self.dev_status |= {"cor": 1, "nonfatal": 2, "fatal": 4}[sev]
            if code == ERR["UNSUPPORTED"]:
                self.dev_status |= 8
        for name, code in COUNTED.items():
            if ev.get(name):
                self.status |= 1 << code
                self.counts[name] = min(255, self.counts[name] + 1)
                self.dev_status |= 1
        for name, code in MESSAGES.items():
            if ev.get(name):
                self.status |= 1 << code
        rid = ev.get("msg_requester_id", 0)
        if ev.get("msg_err_cor"):
            self.root |= 0b01000 if self.root & 1 else 0
            self.root |= 1
            self.source_cor = rid
        if ev.get("msg_err_nonfatal") or ev.get("msg_err_fatal"):
            self.root |= 0b10000 if self.root & 0b110 else 0
            self.root |= 0b010 if ev.get("msg_err_nonfatal") else 0b100
            self.source_uncor = rid

    def clear_status(self, value):
        self.status &= ~value
        if self.status == 0:
            self.log_valid = False

    def irq(self):
        if self.status & ~self.mask & rm.ERR_MASK and self.irq_ctrl & 1:
            return 1
        cor = self.root & 0b01001
        uncor_nonfatal = self.root & 0b00010
        uncor_fatal = self.root & 0b00100
        multi_uncor = self.root & 0b10000
        if cor and self.serr & 1:
            return 1
        if uncor_nonfatal and self.serr & 2:
            return 1
        if uncor_fatal and self.serr & 4:
            return 1
        if multi_uncor and self.serr & 6:
            return 1
        return 0


def severity(code, fatal):
    if (rm.ERR_UNCOR >> code) & 1 and (fatal >> code) & 1:
        return "fatal"
    if (rm.ERR_ADVISORY >> code) & 1 or (rm.ERR_CORRECTABLE >> code) & 1:
        return "cor"
    return "nonfatal"


async def check(env, p, model, context):
    base = rm.PORT_BASE + rm.PORT_STRIDE * p
    status = await env.read(base + 0x030)
    assert status == model.status, f"{context}: ERR_STATUS {status:#x}, model {model.status:#x}"
    log = await env.read(base + 0x038)
    assert log >> 31 == int(model.log_valid), f"{context}: log valid {log:#x}"
    if model.log_valid:
        assert log & 0x1F == model.log_code, \
            f"{context}: log code {log & 0x1F}, model {model.log_code}"
        assert (log >> 30) & 1 == model.log_hdr_lost, f"{context}: header lost flag {log:#x}"
        for i in range(4):
            hdr = await env.read(base + 0x040 + 4 * i)
            assert hdr == model.log_hdr[i], f"{context}: header dword {i} {hdr:#x}"
    root = await env.read(base + 0x050)
    assert root == model.root, f"{context}: ROOT_ERR_STATUS {root:#x}, model {model.root:#x}"
    source = await env.read(base + 0x054)
    assert source == (model.source_uncor << 16 | model.source_cor), f"{context}: source {source:#x}"
    counts = await env.read(base + 0x058)
    want = sum(v << COUNTER_SHIFT[k] for k, v in model.counts.items())
    assert counts == want, f"{context}: ERR_COUNT {counts:#x}, model {want:#x}"
    dev_status = (await env.cfg.read(p, 0x50)) >> 16 & 0xF
    assert dev_status == model.dev_status, f"{context}: device status {dev_status:#x}"
    await env.cycles(3)
    assert env.bit(env.dut.irq_err_o, p) == model.irq(), f"{context}: irq_err_o"


@cocotb.test()
async def error_logging_random(dut):
    """Random error records, counted errors and error messages against random clears, masks,
    interrupt enables, severities and Root Control enables."""
    env = await setup(dut)
    rng = env.rng
    for p in range(env.ports):
        base = rm.PORT_BASE + rm.PORT_STRIDE * p
        model = ErrModel()
        # the containment interrupt is covered elsewhere, so no containment reason is held here
        env.contain.set(p, 0)
        for step in range(300):
            choice = rng.random()
            if choice < 0.45:
                ev = {}
                if rng.random() < 0.7:
                    ev["err_valid"] = 1
                    ev["err_code"] = rng.choice(RECORD_CODES)
                    ev["hdr"] = [rng.getrandbits(32) for _ in range(4)]
                    if rng.random() < 0.2:
                        # a record that lost its header arrives with a zero header
                        ev["hdr"] = [0, 0, 0, 0]
                        ev["err_hdr_lost"] = 1
                for name in COUNTED:
                    if rng.random() < 0.15:
                        ev[name] = 1
                if rng.random() < 0.2:
                    ev[rng.choice(list(MESSAGES))] = 1
                    ev["msg_requester_id"] = rng.getrandbits(16)
                fields = {k: v for k, v in ev.items() if k != "hdr"}
                if "hdr" in ev:
                    fields["err_hdr"] = hdr_pack(ev["hdr"])
                await env.pulse_event(p, **fields)
                model.event(ev)
            elif choice < 0.6:
                value = rng.choice([0xFFFFFFFF, rng.getrandbits(32), 1 << rng.randrange(19),
                                    model.status])
                await env.write(base + 0x030, value)
                model.clear_status(value)
            elif choice < 0.68:
                model.mask = rng.getrandbits(32) & rm.ERR_MASK
                await env.write(base + 0x034, model.mask)
            elif choice < 0.76:
                model.irq_ctrl = rng.randrange(4)
                await env.write(base + 0x07C, model.irq_ctrl)
            elif choice < 0.82:
                value = rng.getrandbits(32)
                await env.write(base + 0x050, value)
                model.root &= ~value & 0x1F
            elif choice < 0.88:
                model.serr = rng.randrange(8)
                await env.cfg.write(p, 0x64, model.serr)
            elif choice < 0.93:
                model.fatal = rng.getrandbits(32) & rm.ERR_UNCOR
                await env.write(base + 0x03C, model.fatal)
            elif choice < 0.96:
                await env.write(base + 0x058, rng.getrandbits(32) | 1)
                model.counts = dict.fromkeys(COUNTED, 0)
            else:
                value = rng.getrandbits(4) << 16
                await env.cfg.write(p, 0x50, value | 2 << 12 | 1 << 4 | 1 << 11)
                model.dev_status &= ~(value >> 16)
            if step % 10 == 9:
                await check(env, p, model, f"port {p} step {step}")
        await check(env, p, model, f"port {p} end")

        # leave the port clean for the next one
        await env.write(base + 0x030, 0xFFFFFFFF)
        await env.write(base + 0x050, 0xFFFFFFFF)
        await env.write(base + 0x058, 0xFFFFFFFF)
        await env.write(base + 0x034, 0)
        await env.write(base + 0x03C, rm.ERR_FATAL_RESET)
        await env.write(base + 0x07C, 0)
        await env.cfg.write(p, 0x64, 0)


@cocotb.test()
async def same_cycle_record_and_clear(dut):
    """A record that arrives in the cycle of the W1C write that empties ERR_STATUS is applied after
    the clear, so it is the next first error."""
    env = Env(dut)
    p = 0
    env.status.set(p, pack(PORT_STATUS_FIELDS, {"outbound_idle": 1}))
    await env.start()
    clk = dut.aclk_i
    hdr1 = [0x11111111, 0x22222222, 0x33333333, 0x44444444]
    hdr2 = [0xAAAAAAAA, 0xBBBBBBBB, 0xCCCCCCCC, 0xDDDDDDDD]
    await env.pulse_event(p, err_valid=1, err_code=ERR["MALFORMED"], err_hdr=hdr_pack(hdr1))

    # drive the apb write by hand so that the record meets its completing edge
    await RisingEdge(clk)
    dut.apb_psel_i.value = 1
    dut.apb_penable_i.value = 0
    dut.apb_pwrite_i.value = 1
    dut.apb_paddr_i.value = rm.PORT_BASE + 0x030
    dut.apb_pwdata_i.value = 0xFFFFFFFF
    dut.apb_pstrb_i.value = 0xF
    await RisingEdge(clk)
    dut.apb_penable_i.value = 1
    completed = False
    for _ in range(4):
        await ReadOnly()
        if int(dut.apb_pready_o.value):
            completed = True
            break
        await RisingEdge(clk)
        env.events.set(p, 0)
    assert completed, "apb write not completed"
    await FallingEdge(clk)
    env.events.set(p, pack(PORT_EVENT_FIELDS, {"err_valid": 1, "err_code": ERR["CPL_TIMEOUT"],
                                               "err_hdr": hdr_pack(hdr2)}))
    await RisingEdge(clk)
    dut.apb_psel_i.value = 0
    dut.apb_penable_i.value = 0
    env.events.set(p, 0)

    env.attach()
    await env.cycles(2)
    base = rm.PORT_BASE
    assert await env.read(base + 0x030) == 1 << ERR["CPL_TIMEOUT"]
    assert await env.read(base + 0x038) == 1 << 31 | ERR["CPL_TIMEOUT"]
    for i in range(4):
        assert await env.read(base + 0x040 + 4 * i) == hdr2[i]
