"""onx_fc against a credit model written from the flow control rules of the PCI Express base
specification: InitFC1/InitFC2 exchange, receive accounting, UpdateFC policy and transmit gating."""

import os
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.pcie.core.dllp import Dllp, DllpType, FcType
from cocotbext.pcie.core.tlp import Tlp, TlpType

DL_INACTIVE, DL_INIT, DL_ACTIVE = 0, 1, 2
P, NP, CPL = 0, 1, 2
CAP = {"ph": 32, "pd": 256, "nph": 32}
HDR_THRESHOLD, DATA_THRESHOLD = 8, 64
UPDATE_PERIOD = 2048
ERR_FC_PROTOCOL = 7
INIT1 = {P: DllpType.INIT_FC1_P, NP: DllpType.INIT_FC1_NP, CPL: DllpType.INIT_FC1_CPL}
INIT2 = {P: DllpType.INIT_FC2_P, NP: DllpType.INIT_FC2_NP, CPL: DllpType.INIT_FC2_CPL}
UPDATE = {P: DllpType.UPDATE_FC_P, NP: DllpType.UPDATE_FC_NP}


def rng_for(name):
    return random.Random(f"{os.environ.get('ONX_SEED', '1')}-{name}")


def decode(dw):
    return Dllp.unpack(struct.pack(">L", dw))


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.sent = []          # (cycle, Dllp)
        self.errors = []        # (cycle, code, dllp)
        self.tx_ready = 1
        self.inputs = {}

    async def start(self):
        d = self.dut
        d.rst_n.value = 0
        for name in ("fc_dllp_valid", "fc_dllp_cls", "fc_dllp_init2", "fc_dllp_update", "fc_dllp_hdr", "fc_dllp_data",
                     "rx_tlp", "consume_valid", "consume_cls", "consume_data", "refund_valid",
                     "refund_cls", "refund_data", "free_valid", "free_cls", "free_data", "ret_p_hdr",
                     "ret_p_data", "ret_np_hdr", "rx_flush", "pm_flush", "commit_valid", "commit_cls",
                     "commit_data", "nullify_valid", "nullify_hdr"):
            getattr(d, name).value = 0
        d.dl_state.value = DL_INACTIVE
        d.fc_tx_ready.value = 1
        d.clk.value = 0
        await Timer(1, unit="ns")
        d.clocks_on.value = 1
        cocotb.start_soon(Clock(d.clk, 2000, unit="ps").start(start_high=False))
        await Timer(10, unit="ns")
        await RisingEdge(d.clk)
        d.rst_n.value = 1
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            self.cycle += 1
            if int(d.fc_tx_valid.value) and int(d.fc_tx_ready.value):
                self.sent.append((self.cycle, decode(int(d.fc_tx_dllp.value))))
            if int(d.err_valid.value):
                self.errors.append((self.cycle, int(d.err_code.value), int(d.err_dllp.value)))

    async def step(self, **drive):
        """Drive inputs for one cycle, then clear the pulses."""
        await RisingEdge(self.dut.clk)
        for name, val in drive.items():
            getattr(self.dut, name).value = val
        await RisingEdge(self.dut.clk)
        for name in drive:
            if name not in ("dl_state", "fc_tx_ready", "pm_flush"):
                getattr(self.dut, name).value = 0

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def partner_dllp(self, cls, init2, hdr, data, update=0):
        await self.step(fc_dllp_valid=1, fc_dllp_cls=cls, fc_dllp_init2=init2, fc_dllp_update=update,
                        fc_dllp_hdr=hdr, fc_dllp_data=data)

    def sent_of(self, kind, since=0):
        return [x for c, x in self.sent if x.type == kind and c > since]

    async def bring_up(self, partner):
        """Run the InitFC exchange with the partner advertising the given (hdr, data) per class."""
        d = self.dut
        d.dl_state.value = DL_INIT
        await self.cycles(10)
        for cls in (P, NP, CPL):
            await self.partner_dllp(cls, 0, *partner[cls])
        await self.cycles(40)
        await self.partner_dllp(P, 1, *partner[P])
        await self.cycles(2)
        assert int(d.fc_init_done.value) == 1
        d.dl_state.value = DL_ACTIVE
        await self.cycles(4)

    async def read(self):
        await ReadOnly()
        d = self.dut
        hdr = int(d.tx_hdr_avail.value)
        data = int(d.tx_data_avail.value)
        tx = {c: ((hdr >> (8 * c)) & 0xFF, (data >> (12 * c)) & 0xFFF) for c in (P, NP, CPL)}
        rx = (int(d.rx_p_hdr_avail.value), int(d.rx_p_data_avail.value), int(d.rx_np_hdr_avail.value))
        await Timer(1, unit="ps")
        return tx, rx


@cocotb.test()
async def test_init_exchange(dut):
    """InitFC1 then InitFC2 for every class with the advertised values; done only after InitFC2."""
    env = Env(dut)
    await env.start()
    await env.cycles(20)
    assert not env.sent, "no DLLP may be sent while the link is inactive"
    dut.dl_state.value = DL_INIT
    await env.cycles(60)
    init1 = [x for _, x in env.sent]
    kinds = [x.type for x in init1[:3]]
    assert kinds == [INIT1[P], INIT1[NP], INIT1[CPL]], kinds
    values = {x.type: (x.hdr_fc, x.data_fc) for x in init1}
    assert values[INIT1[P]] == (CAP["ph"], CAP["pd"])
    assert values[INIT1[NP]] == (CAP["nph"], 0), "non-posted data must be advertised infinite"
    assert values[INIT1[CPL]] == (0, 0), "completion credits must be infinite"
    assert len(init1) >= 6, "InitFC1 must repeat until the partner's values are recorded"
    assert not env.sent_of(INIT2[P])

    partner = {P: (16, 64), NP: (8, 0), CPL: (0, 0)}
    for cls in (P, NP, CPL):
        await env.partner_dllp(cls, 0, *partner[cls])
    mark = env.cycle
    await env.cycles(60)
    assert env.sent_of(INIT2[P], mark) and env.sent_of(INIT2[NP], mark) and env.sent_of(INIT2[CPL], mark)
    for x in env.sent_of(INIT2[P], mark):
        assert (x.hdr_fc, x.data_fc) == (CAP["ph"], CAP["pd"])
    # an InitFC1 repeated by the partner does not finish the exchange
    await env.partner_dllp(NP, 0, *partner[NP])
    await env.cycles(3)
    assert int(dut.fc_init_done.value) == 0
    await env.partner_dllp(CPL, 1, 0, 0)
    await env.cycles(2)
    assert int(dut.fc_init_done.value) == 1
    dut.dl_state.value = DL_ACTIVE
    await env.cycles(2)
    tx, rx = await env.read()
    assert tx[P] == (16, 64)
    assert tx[NP] == (8, 0xFFF), "an infinite field reads as the largest value"
    assert tx[CPL] == (0xFF, 0xFFF)
    assert rx == (CAP["ph"], CAP["pd"], CAP["nph"])

    # a received tlp also ends FC_INIT2
    dut.dl_state.value = DL_INACTIVE
    await env.cycles(4)
    assert int(dut.fc_init_done.value) == 0
    dut.dl_state.value = DL_INIT
    await env.cycles(4)
    for cls in (P, NP, CPL):
        await env.partner_dllp(cls, 0, *partner[cls])
    await env.cycles(5)
    await env.step(rx_tlp=1)
    await env.cycles(2)
    assert int(dut.fc_init_done.value) == 1


@cocotb.test()
async def test_init_after_partner_done(dut):
    """A partner that finished first sends only UpdateFC: FC_INIT1 ignores them and one ends FC_INIT2."""
    env = Env(dut)
    await env.start()
    partner = {P: (16, 64), NP: (8, 0), CPL: (0, 0)}
    dut.dl_state.value = DL_INIT
    await env.cycles(10)
    for cls in (P, NP, CPL):
        await env.partner_dllp(cls, 0, *partner[cls], update=1)
    await env.cycles(20)
    assert not env.sent_of(INIT2[P]), "an UpdateFC must not be recorded as an InitFC"
    for cls in (P, NP, CPL):
        await env.partner_dllp(cls, 1, *partner[cls])
    await env.cycles(20)
    assert env.sent_of(INIT2[P]), "InitFC2 from the partner records its values"
    assert int(dut.fc_init_done.value) == 0
    await env.partner_dllp(P, 0, 17, 65, update=1)
    await env.cycles(2)
    assert int(dut.fc_init_done.value) == 1, "an UpdateFC ends FC_INIT2"
    dut.dl_state.value = DL_ACTIVE
    await env.cycles(2)
    tx, _ = await env.read()
    assert tx[P] == (17, 65), "the UpdateFC that ends FC_INIT2 raises the limit"
    assert tx[NP] == (8, 0xFFF)


@cocotb.test()
async def test_tx_gating(dut):
    """Random commits gated by the advertised credits never overdraw, including infinite ones."""
    rng = rng_for("tx_gating")
    env = Env(dut)
    await env.start()
    partner = {P: (4, 96), NP: (3, 0), CPL: (0, 0)}
    await env.bring_up(partner)
    limit = {P: [4, 96], NP: [3, None], CPL: [None, None]}
    used = {c: [0, 0] for c in (P, NP, CPL)}
    commits = {c: 0 for c in (P, NP, CPL)}
    blocked = 0
    pending = None

    def model_avail(c):
        h = None if limit[c][0] is None else (limit[c][0] - used[c][0]) % 256
        dd = None if limit[c][1] is None else (limit[c][1] - used[c][1]) % 4096
        return h, dd

    for cycle in range(3000):
        await RisingEdge(dut.clk)
        dut.commit_valid.value = 0
        dut.fc_dllp_valid.value = 0
        if pending is not None:
            c, n = pending
            used[c][0] += 1
            used[c][1] += n
            pending = None
        tx, _ = await env.read()
        # outputs must equal the model, with infinite fields at the maximum
        for c in (P, NP, CPL):
            h, dd = model_avail(c)
            assert tx[c][0] == (0xFF if h is None else h), f"class {c} hdr {tx[c][0]} model {h}"
            assert tx[c][1] == (0xFFF if dd is None else dd), f"class {c} data {tx[c][1]} model {dd}"
        await RisingEdge(dut.clk)
        c = rng.choice((P, NP, CPL))
        n = rng.randrange(0, 33) if c != NP else rng.randrange(0, 2)
        h, dd = tx[c]
        if h != 0 and dd >= n:
            mh, md = model_avail(c)
            assert (mh is None or mh >= 1) and (md is None or md >= n), "gate allowed an overdraw"
            dut.commit_valid.value = 1
            dut.commit_cls.value = c
            dut.commit_data.value = n
            pending = (c, n)
            commits[c] += 1
        else:
            blocked += 1
        await RisingEdge(dut.clk)
        dut.commit_valid.value = 0
        if pending is not None:
            c2, n2 = pending
            used[c2][0] += 1
            used[c2][1] += n2
            pending = None
        # the partner returns credits from time to time
        if rng.random() < 0.15:
            for cls in (P, NP):
                limit[cls][0] = used[cls][0] + partner[cls][0]
                if limit[cls][1] is not None:
                    limit[cls][1] = used[cls][1] + partner[cls][1]
                dut.fc_dllp_valid.value = 1
                dut.fc_dllp_cls.value = cls
                dut.fc_dllp_init2.value = 0
                dut.fc_dllp_update.value = 1
                dut.fc_dllp_hdr.value = limit[cls][0] % 256
                dut.fc_dllp_data.value = 0 if limit[cls][1] is None else limit[cls][1] % 4096
                await RisingEdge(dut.clk)
                dut.fc_dllp_valid.value = 0
    assert commits[P] > 100 and commits[NP] > 100 and commits[CPL] > 100
    assert blocked > 100, "the test must also hit empty credits"
    assert used[P][0] > 256 and used[P][1] > 4096, "counters must wrap"
    assert not env.errors


async def run_rx_traffic(env, rng, ops, free_prob):
    """Consume, refund and free P and NP credits at random, one step a cycle, returning the model.
    The advertised credits are checked every cycle against the last UpdateFC the DUT sent."""
    dut = env.dut
    model = {"ph": [32, 0, 32], "pd": [256, 0, 256], "nph": [32, 0, 32]}   # alloc, recv, sent
    held = []       # (cls, data) queued tlps
    totals = {"consumed": [0, 0, 0], "freed": [0, 0, 0], "refunded": [0, 0, 0]}
    pulses = ("consume_valid", "refund_valid", "free_valid", "ret_p_hdr", "ret_np_hdr", "ret_p_data")
    late = []
    for _ in range(ops):
        await RisingEdge(dut.clk)
        await ReadOnly()
        rx = (int(dut.rx_p_hdr_avail.value), int(dut.rx_p_data_avail.value),
              int(dut.rx_np_hdr_avail.value))
        adv = ((model["ph"][2] - model["ph"][1]) % 256, (model["pd"][2] - model["pd"][1]) % 4096,
               (model["nph"][2] - model["nph"][1]) % 256)
        assert rx == adv, f"receive credits {rx} != advertised minus received {adv}"
        # refunds and newly advertised credits count a cycle after they happen
        for key, k, v in late:
            model[key][k] += v
        late = []
        sent = None
        if int(dut.fc_tx_valid.value) and int(dut.fc_tx_ready.value):
            sent = decode(int(dut.fc_tx_dllp.value))
        await Timer(1, unit="ps")
        for name in pulses:
            getattr(dut, name).value = 0
        # an UpdateFC taken at the coming edge moves the advertised limit
        if sent is not None and sent.type == UPDATE[P]:
            late += [("ph", 2, sent.hdr_fc - model["ph"][2] % 256),
                     ("pd", 2, sent.data_fc - model["pd"][2] % 4096)]
        elif sent is not None and sent.type == UPDATE[NP]:
            late += [("nph", 2, sent.hdr_fc - model["nph"][2] % 256)]
        # one new tlp if it fits the advertised credits
        if rng.random() < 0.5:
            cls = rng.choice((P, NP))
            data = rng.randrange(1, 33) if cls == P else 0
            fits = rx[0] >= 1 and rx[1] >= data if cls == P else rx[2] >= 1
            if fits:
                dut.consume_valid.value = 1
                dut.consume_cls.value = cls
                dut.consume_data.value = data
                if cls == P:
                    model["ph"][1] += 1
                    model["pd"][1] += data
                else:
                    model["nph"][1] += 1
                totals["consumed"][cls] += 1
                if rng.random() < 0.1:
                    # the link layer drops it at the last beat: credits come straight back
                    dut.refund_valid.value = 1
                    dut.refund_cls.value = cls
                    dut.refund_data.value = data
                    if cls == P:
                        late += [("ph", 1, -1), ("pd", 1, -data)]
                    else:
                        late += [("nph", 1, -1)]
                    totals["refunded"][cls] += 1
                else:
                    held.append((cls, data))
        if held and rng.random() < free_prob:
            cls, data = held.pop(rng.randrange(len(held)))
            if cls == P:
                if rng.random() < 0.5:
                    dut.ret_p_hdr.value = 1
                    dut.ret_p_data.value = data
                else:
                    dut.free_valid.value = 1
                    dut.free_cls.value = P
                    dut.free_data.value = data
                model["ph"][0] += 1
                model["pd"][0] += data
            else:
                dut.ret_np_hdr.value = 1
                model["nph"][0] += 1
            totals["freed"][cls] += 1
    await RisingEdge(dut.clk)
    for name in pulses:
        getattr(dut, name).value = 0
    for key, k, v in late:
        model[key][k] += v
    return model, held, totals


@cocotb.test()
async def test_update_policy(dut):
    """UpdateFC on the threshold, on a class that ran out, and on the timer, with exact values."""
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    await env.cycles(20)
    start = env.cycle

    # seven posted tlps consumed and freed stay below every threshold
    for _ in range(7):
        await env.step(consume_valid=1, consume_cls=P, consume_data=2)
    for _ in range(7):
        await env.step(ret_p_hdr=1, ret_p_data=2)
    await env.cycles(50)
    assert not env.sent_of(UPDATE[P], start), "UpdateFC below the thresholds"

    # the eighth freed header crosses the header threshold
    await env.step(consume_valid=1, consume_cls=P, consume_data=2)
    mark = env.cycle
    await env.step(ret_p_hdr=1, ret_p_data=2)
    await env.cycles(8)
    upd = env.sent_of(UPDATE[P], mark)
    assert len(upd) == 1, upd
    assert (upd[0].hdr_fc, upd[0].data_fc) == (32 + 8, 256 + 16), upd[0]

    # data threshold: 64 data credits freed in two tlps
    mark = env.cycle
    for _ in range(2):
        await env.step(consume_valid=1, consume_cls=P, consume_data=32)
    await env.step(ret_p_hdr=1, ret_p_data=32)
    await env.cycles(10)
    assert not env.sent_of(UPDATE[P], mark)
    await env.step(ret_p_hdr=1, ret_p_data=32)
    await env.cycles(8)
    upd = env.sent_of(UPDATE[P], mark)
    assert len(upd) == 1 and (upd[0].hdr_fc, upd[0].data_fc) == (42, 272 + 64), upd

    # non-posted headers run out: a single freed credit is returned at once
    mark = env.cycle
    for _ in range(32):
        await env.step(consume_valid=1, consume_cls=NP, consume_data=0)
    _, rx = await env.read()
    assert rx[2] == 0
    await env.cycles(20)
    assert not env.sent_of(UPDATE[NP], mark)
    await env.step(ret_np_hdr=1)
    await env.cycles(8)
    upd = env.sent_of(UPDATE[NP], mark)
    assert len(upd) == 1 and (upd[0].hdr_fc, upd[0].data_fc) == (32 + 1, 0), upd
    _, rx = await env.read()
    assert rx[2] == 1

    # the timer repeats both finite classes with unchanged values
    mark = env.cycle
    await env.cycles(UPDATE_PERIOD + 20)
    assert [(x.hdr_fc, x.data_fc) for x in env.sent_of(UPDATE[P], mark)] == [(42, 336)]
    assert [(x.hdr_fc, x.data_fc) for x in env.sent_of(UPDATE[NP], mark)] == [(33, 0)]
    assert not env.sent_of(DllpType.UPDATE_FC_CPL), "no UpdateFC for an infinite class"


@cocotb.test()
async def test_pm_flush(dut):
    """Credits freed below the thresholds are owed; a power management flush advertises them at once."""
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    await env.cycles(20)
    assert int(dut.update_owed.value) == 0, "nothing freed, nothing owed"

    # three posted and two non-posted tlps freed, all below the thresholds
    for _ in range(3):
        await env.step(consume_valid=1, consume_cls=P, consume_data=4)
    for _ in range(2):
        await env.step(consume_valid=1, consume_cls=NP, consume_data=0)
    for _ in range(3):
        await env.step(ret_p_hdr=1, ret_p_data=4)
    for _ in range(2):
        await env.step(ret_np_hdr=1)
    mark = env.cycle
    await env.cycles(40)
    assert not env.sent_of(UPDATE[P], mark) and not env.sent_of(UPDATE[NP], mark)
    assert int(dut.update_owed.value) == 1, "freed credits not yet advertised are owed"

    # the flush sends one UpdateFC per class with the full allocation, then nothing is owed
    dut.pm_flush.value = 1
    await env.cycles(12)
    p_upd = env.sent_of(UPDATE[P], mark)
    np_upd = env.sent_of(UPDATE[NP], mark)
    assert [(x.hdr_fc, x.data_fc) for x in p_upd] == [(32 + 3, 256 + 12)], p_upd
    assert [(x.hdr_fc, x.data_fc) for x in np_upd] == [(32 + 2, 0)], np_upd
    await env.cycles(4)
    assert int(dut.update_owed.value) == 0

    # while the flush is held, a single freed header goes out without waiting for a threshold
    mark = env.cycle
    await env.step(consume_valid=1, consume_cls=P, consume_data=1)
    await env.step(ret_p_hdr=1, ret_p_data=1)
    await env.cycles(10)
    assert [(x.hdr_fc, x.data_fc) for x in env.sent_of(UPDATE[P], mark)] == [(36, 269)]
    dut.pm_flush.value = 0
    await env.cycles(4)
    assert int(dut.update_owed.value) == 0


@cocotb.test()
async def test_returned_equals_consumed(dut):
    """Random consume, refund and free: advertised credits track exactly and all come back."""
    rng = rng_for("returned")
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    model, held, totals = await run_rx_traffic(env, rng, 8000, 0.45)
    assert totals["consumed"][P] > 500 and totals["refunded"][P] > 20
    assert model["pd"][1] > 4096, "data counters must wrap"
    # free what is left and let the timer send the final allocation
    for cls, data in held:
        if cls == P:
            await env.step(ret_p_hdr=1, ret_p_data=data)
            model["ph"][0] += 1
            model["pd"][0] += data
        else:
            await env.step(ret_np_hdr=1)
            model["nph"][0] += 1
    await env.cycles(UPDATE_PERIOD + 50)
    last_p = env.sent_of(UPDATE[P])[-1]
    last_np = env.sent_of(UPDATE[NP])[-1]
    assert (last_p.hdr_fc, last_p.data_fc) == (model["ph"][0] % 256, model["pd"][0] % 4096)
    assert last_np.hdr_fc == model["nph"][0] % 256
    # every consumed credit not refunded was returned
    assert model["ph"][0] - 32 == model["ph"][1]
    assert model["pd"][0] - 256 == model["pd"][1]
    assert model["nph"][0] - 32 == model["nph"][1]
    _, rx = await env.read()
    assert rx == (32, 256, 32)


@cocotb.test()
async def test_protocol_errors(dut):
    """An UpdateFC that would leave more than half the field outstanding, or that makes an
    infinite field finite, is a flow control protocol error and is ignored."""
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    await env.partner_dllp(P, 0, 16, 64 + 2100, update=1)
    await env.cycles(3)
    assert env.errors and env.errors[-1][1] == ERR_FC_PROTOCOL
    assert decode(env.errors[-1][2]).type == UPDATE[P]
    tx, _ = await env.read()
    assert tx[P] == (16, 64), "the bad update must be ignored"
    count = len(env.errors)
    await env.partner_dllp(CPL, 0, 0, 5, update=1)
    await env.cycles(3)
    assert len(env.errors) > count and env.errors[-1][1] == ERR_FC_PROTOCOL
    count = len(env.errors)
    await env.partner_dllp(NP, 0, 8 + 4, 0, update=1)
    await env.cycles(3)
    assert len(env.errors) == count, "a legal update is not an error"
    tx, _ = await env.read()
    assert tx[NP][0] == 12


@cocotb.test()
async def test_link_down_holds_init(dut):
    """Credits held by queued TLPs survive link down, and InitFC waits until they are free."""
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    for _ in range(3):
        await env.step(consume_valid=1, consume_cls=P, consume_data=4)
    await env.step(consume_valid=1, consume_cls=NP, consume_data=0)
    dut.dl_state.value = DL_INACTIVE
    await env.cycles(5)
    tx, rx = await env.read()
    assert rx == (0, 0, 0) and tx[P] == (0, 0), "nothing is advertised while the link is down"
    mark = env.cycle
    dut.dl_state.value = DL_INIT
    await env.cycles(100)
    assert not env.sent_of(INIT1[P], mark), "InitFC must wait for the queued TLPs"
    for _ in range(3):
        await env.step(ret_p_hdr=1, ret_p_data=4)
    await env.cycles(20)
    assert not env.sent_of(INIT1[P], mark)
    await env.step(ret_np_hdr=1)
    await env.cycles(30)
    init = env.sent_of(INIT1[P], mark)
    assert init and (init[0].hdr_fc, init[0].data_fc) == (32, 256)

    # a restart of the inbound crossing returns everything it held at once
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    for _ in range(5):
        await env.step(consume_valid=1, consume_cls=P, consume_data=8)
    await env.step(rx_flush=1)
    dut.dl_state.value = DL_INACTIVE
    await env.cycles(5)
    mark = env.cycle
    dut.dl_state.value = DL_INIT
    await env.cycles(40)
    assert env.sent_of(INIT1[P], mark), "flushed credits must not hold the next InitFC"


@cocotb.test()
async def test_flush_after_events(dut):
    """A restart of the inbound crossing in the cycle after a consume, a refund and a free, with
    another refund in the flush cycle, hands back every credit still held exactly once."""
    env = Env(dut)
    await env.start()
    await env.bring_up({P: (16, 64), NP: (8, 0), CPL: (0, 0)})
    consumed = [0, 0]
    for _ in range(10):
        await env.step(consume_valid=1, consume_cls=P, consume_data=4)
        consumed = [consumed[0] + 1, consumed[1] + 4]
    await env.cycles(4)
    mark = env.cycle
    # one more tlp arrives, one is nullified and one is dropped, and the flush follows in the
    # next cycle, while the three are still on their way into the count of credits held
    events = {"consume": P, "refund": P, "free": P}
    await RisingEdge(dut.clk)
    for name, cls in events.items():
        getattr(dut, f"{name}_valid").value = 1
        getattr(dut, f"{name}_cls").value = cls
        getattr(dut, f"{name}_data").value = 4
    await RisingEdge(dut.clk)
    for name in ("consume", "free"):
        getattr(dut, f"{name}_valid").value = 0
    # a second nullified tlp is refunded in the flush cycle itself
    dut.rx_flush.value = 1
    await RisingEdge(dut.clk)
    dut.rx_flush.value = 0
    dut.refund_valid.value = 0
    consumed = [consumed[0] + 1 - 2, consumed[1] + 4 - 8]
    await env.cycles(UPDATE_PERIOD + 50)
    updates = env.sent_of(UPDATE[P], mark)
    assert updates, "the returned credits must be advertised"
    # the refund is never advertised again, everything else that was consumed comes back once
    assert (updates[-1].hdr_fc, updates[-1].data_fc) == (32 + consumed[0], 256 + consumed[1])
    _, rx = await env.read()
    assert rx[:2] == (32, 256), "the partner may send exactly one buffer's worth"


NULLIFY_TYPES = {
    TlpType.MEM_WRITE: 1024, TlpType.MEM_WRITE_64: 1024, TlpType.MSG_ID: 0,
    TlpType.MSG_DATA_LOCAL: 16, TlpType.MEM_READ: 0, TlpType.MEM_READ_64: 0, TlpType.IO_READ: 0,
    TlpType.IO_WRITE: 1, TlpType.CFG_READ_1: 0, TlpType.CFG_WRITE_0: 1, TlpType.CFG_WRITE_1: 1,
    TlpType.FETCH_ADD: 2, TlpType.CAS_64: 8, TlpType.CPL: 0, TlpType.CPL_DATA: 1024,
    TlpType.CPL_LOCKED_DATA: 32,
}
FC_CLASS = {FcType.P: P, FcType.NP: NP, FcType.CPL: CPL}


@cocotb.test()
async def test_tx_nullify_refund(dut):
    """The credits committed for a TLP that the data link layer nullifies come back in full.

    Each TLP is built with cocotbext-pcie, whose get_fc_type and get_data_credits give the class
    and credits that the header dword handed to onx_fc must be refunded as. Some refunds land in
    the same cycle as the commit of another TLP.
    """
    rng = rng_for("tx_nullify")
    env = Env(dut)
    await env.start()
    partner = {P: (24, 1500), NP: (24, 200), CPL: (24, 1500)}
    await env.bring_up(partner)
    limit = {c: list(partner[c]) for c in (P, NP, CPL)}
    used = {c: [0, 0] for c in (P, NP, CPL)}
    refunds = {c: 0 for c in (P, NP, CPL)}
    overlapped = 0
    lengths_zero = 0

    def random_tlp():
        tlp_type = rng.choice(list(NULLIFY_TYPES))
        tlp = Tlp()
        tlp.fmt_type = tlp_type
        most = NULLIFY_TYPES[tlp_type]
        if most:
            dws = most if rng.random() < 0.15 else rng.randint(1, most)
            tlp.set_data(rng.randbytes(4 * dws))
        # cocotbext-pcie packs no message header, so dword 0 is built from the same fields
        dw0 = (tlp.fmt << 29) | (tlp.type << 24) | (tlp.length & 0x3FF)
        if tlp.get_fc_type() != FcType.P or tlp.fmt_type in (TlpType.MEM_WRITE,
                                                             TlpType.MEM_WRITE_64):
            assert int.from_bytes(tlp.pack_header()[:4], "big") == dw0
        return FC_CLASS[tlp.get_fc_type()], tlp.get_data_credits(), dw0

    async def check_avail():
        await env.cycles(3)
        tx, _ = await env.read()
        for c in (P, NP, CPL):
            expected = ((limit[c][0] - used[c][0]) % 256, (limit[c][1] - used[c][1]) % 4096)
            assert tx[c] == expected, f"class {c} credits {tx[c]}, model {expected}"

    pending = None
    for _ in range(400):
        cls, credits, dw0 = random_tlp()
        lengths_zero += (dw0 & 0x3FF) == 0 and (dw0 >> 30) & 1
        # the partner frees everything it holds when this TLP would not fit
        if (limit[cls][0] - used[cls][0]) % 256 < 1 or \
                (limit[cls][1] - used[cls][1]) % 4096 < credits:
            limit[cls] = [used[cls][0] + partner[cls][0], used[cls][1] + partner[cls][1]]
            await env.partner_dllp(cls, 0, limit[cls][0] % 256, limit[cls][1] % 4096, update=1)
            await check_avail()
        drive = {"commit_valid": 1, "commit_cls": cls, "commit_data": credits}
        used[cls][0] += 1
        used[cls][1] += credits
        if pending is not None:
            pcls, pcredits, pdw0 = pending
            drive.update(nullify_valid=1, nullify_hdr=pdw0)
            used[pcls][0] -= 1
            used[pcls][1] -= pcredits
            refunds[pcls] += 1
            overlapped += 1
            pending = None
        await env.step(**drive)
        await check_avail()
        if rng.random() < 0.5:
            if rng.random() < 0.5:
                pending = (cls, credits, dw0)
            else:
                await env.step(nullify_valid=1, nullify_hdr=dw0)
                used[cls][0] -= 1
                used[cls][1] -= credits
                refunds[cls] += 1
                await check_avail()
    assert min(refunds.values()) > 30, f"refunds per class {refunds}"
    assert overlapped > 30 and lengths_zero > 5
    assert not env.errors
