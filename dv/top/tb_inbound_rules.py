import cocotb
from cocotb.triggers import Timer
from cocotbext.pcie.core.tlp import CplStatus, TlpAttr

import ref_contain as rc
import ref_model as rm
from phy import (MSG_PM_AS_NAK, MSG_UNLOCK, MSG_VENDOR_0, MSG_VENDOR_1, ROUTE_BCAST, ROUTE_LOCAL, ROUTE_TO_RC,
                 OnxTlp)
from tb_contain_common import CONTAIN_STATUS, ERR_STATUS, start
from tb_dma_lib import PAGE, DmaHarness, wait_reads

ERR_LOG_CODE = 0x038
ERR_LOG_HDR0 = 0x040
ERR_LOG_VALID = 1 << 31
ERR_LOG_NO_HEADER = 1 << 30
MSG_SET_SLOT_POWER = 0x50
VENDOR_ID = 0x1ab4
IDO_COMPLETION_ENABLE = 1 << 9


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_unnamed_messages_logged(dut):
    """Messages that the message table does not name are logged as unsupported requests (code 2), except
    Vendor_Defined Type 1 and Unlock, which are dropped silently. None of them contains the port."""
    harness = await start(dut)
    port = 0
    phy = harness.phy(port)
    assert rc.error_reason(harness.model, port, "unsupported_request") is None
    messages = [
        (MSG_VENDOR_0, ROUTE_TO_RC, None, "Vendor_Defined Type 0 routed to the root complex"),
        (MSG_VENDOR_0, ROUTE_LOCAL, None, "Vendor_Defined Type 0 routed local"),
        (MSG_SET_SLOT_POWER, ROUTE_LOCAL, bytes(4), "Set_Slot_Power_Limit"),
        (MSG_PM_AS_NAK, ROUTE_LOCAL, None, "PM_Active_State_Nak"),
        (MSG_VENDOR_1, ROUTE_TO_RC, None, "Vendor_Defined Type 1 routed to the root complex"),
        (MSG_VENDOR_1, ROUTE_LOCAL, None, "Vendor_Defined Type 1 routed local"),
        (MSG_UNLOCK, ROUTE_BCAST, None, "Unlock"),
    ]
    failures = []
    for code, routing, data, name in messages:
        await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
        await harness.sync()
        dw2 = VENDOR_ID if code in (MSG_VENDOR_0, MSG_VENDOR_1) else 0
        tlp = phy.send_message(code, routing=routing, dw2=dw2, data=data)
        await Timer(2, "us")
        status = await harness.apb_read(rm.port_reg(port, ERR_STATUS))
        log = await harness.apb_read(rm.port_reg(port, ERR_LOG_CODE))
        contained = await harness.apb_read(rm.port_reg(port, CONTAIN_STATUS))
        unsupported = rm.message_action(code) == "unsupported"
        want = rc.err_bit("unsupported_request") if unsupported else 0
        seen = f"{name} (code {code:#04x}): ERR_STATUS {status:#x}, ERR_LOG_CODE {log:#x}, CONTAIN_STATUS {contained:#x}"
        if status != want or contained:
            failures.append(f"{seen}, expected ERR_STATUS {want:#x} and no containment")
            continue
        if not unsupported:
            continue
        if log & (ERR_LOG_VALID | 0x1f) != ERR_LOG_VALID | rm.ERR_CODES["unsupported_request"]:
            failures.append(f"{seen}, expected the code logged as the first error")
            continue
        header = bytes(OnxTlp(tlp).pack_header()) if not log & ERR_LOG_NO_HEADER else bytes(16)
        for index in range(4):
            logged = await harness.apb_read(rm.port_reg(port, ERR_LOG_HDR0 + 4 * index))
            wanted = int.from_bytes(header[4 * index:4 * index + 4], "big")
            if logged != wanted:
                failures.append(f"{seen}: ERR_LOG_HDR{index} {logged:#010x}, expected {wanted:#010x}")
                break
    assert not failures, "\n  ".join(["messages handled against the message table:"] + failures)
    await harness.apb_write(rm.port_reg(port, ERR_STATUS), 0xffffffff)
    await harness.mmio_check(port)
    await harness.finish(allow_strays=True)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_completion_ido_follows_enable(dut):
    """The endpoint reads with the IDO attribute set. With IDO Completion Enable clear, as after reset, the
    completions carry IDO clear, and once software sets the enable they carry the request's IDO."""
    harness = DmaHarness(dut)
    await harness.start(mps=256)
    port = 0
    dma = harness.dma[port]
    rng = harness.rng
    harness.image.fill(harness.high(port), 2 * PAGE)
    assert not harness.model.cfg[port].ido_completion

    async def reads(enabled):
        attrs = [TlpAttr.IDO, TlpAttr.IDO | TlpAttr.RO, TlpAttr.IDO | TlpAttr.NS]
        batch = []
        for index, attr in enumerate(attrs):
            batch.append(await dma.read_tlp(harness.high(port, 0x100 * index + rng.randrange(0, 64, 4)),
                                            rng.choice([4, 64, 200, 256]), attr=attr))
        batch.append(await dma.read_tlp(harness.high(port, 0x800), 0, attr=TlpAttr.IDO))
        await wait_reads(batch)
        problems = []
        for read in batch:
            want = rm.completion_attr(read.tlp.attr, enabled)
            for cpl in read.completions:
                if int(cpl.attr) != want or cpl.status != CplStatus.SC:
                    problems.append(f"{read.tlp.fmt_type.name} {read.tlp.address:#x} attr {int(read.tlp.attr)}: "
                                    f"completion attr {int(cpl.attr)} status {cpl.status.name}, expected attr {want}")
        assert not problems, f"IDO Completion Enable {int(enabled)}:\n  " + "\n  ".join(problems)
        harness.check_reads(batch)

    await reads(False)
    await harness.root_cfg_update(port, rm.CFG_DEVICE_CONTROL_2, 0, IDO_COMPLETION_ENABLE)
    harness.snapshot()
    assert harness.model.cfg[port].ido_completion
    await reads(True)
    await harness.finish_dma()
