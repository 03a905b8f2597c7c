import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, with_timeout

import axi_slv_ref as ref
from axi_slv_ref import OKAY, SLVERR, DECERR, FIXED, INCR, WRAP
from axi_slv_env import Env, pause_gen, MAX_OWED

SEED = int(os.environ.get("ONX_SEED", "1"))
PORTS = int(os.environ.get("ONX_AXI_SLV_PORTS", "4"))

# added latency in aclk cycles, from an accepted AR or an offered AW to the port's request or first
# posted word, from an offered AW to its acceptance, and from a tag R beat to the slave's R beat
AR_TO_TAG_REQ = 6
AW_TO_POSTED_WORD = 6
AW_TO_ACCEPT = 5
TAG_R_TO_R = 2


def ecam(env, bus, device, func, offset):
    return env.host.ecam_base | (bus << 20) | (device << 15) | (func << 12) | offset


async def gather(*coros):
    tasks = [cocotb.start_soon(c) for c in coros]
    return [await t for t in tasks]


async def setup(dut, raw=False, seed=SEED, **kwargs):
    env = Env(dut, raw=raw, seed=seed, **kwargs)
    env.default_windows()
    await env.start()
    return env


async def finish(env, cycles=100):
    await ClockCycles(env.dut.aclk, cycles)
    env.assert_drained()


def window_points(env, w, rng):
    lo, hi = w.span()
    return [lo, lo + 0x1000 - 64, lo + (hi - lo) // 2 + 0x20, hi - 64,
            lo + (rng.randrange(hi - lo) & ~0x3f)]


@cocotb.test()
async def test_windows(dut):
    """Every window, both pcie address widths, overlaps, disabled windows and DECERR."""
    env = await setup(dut)
    rng = random.Random(SEED)
    w = env.host.windows
    # window 5 holds window 0 and window 4 holds window 3; lower numbers win
    w[5] = ref.Window(enable=1, axi_base=0x0010_0000_0000, size_log2=21,
                      pcie_base=0x0000_0002_4000_0000, port=1 % env.n, ro=1, ns=0)
    w[4] = ref.Window(enable=1, axi_base=0x0020_0000_0000, size_log2=33,
                      pcie_base=0x0000_0000_0000_0000, port=2 % env.n, ro=0, ns=1)
    env.apply_cfg()
    await ClockCycles(dut.aclk, 4)

    for i, win in enumerate(w):
        for addr in window_points(env, win, rng):
            await gather(env.read(addr, beats=2),
                         env.write(addr + 0x40, bytes(rng.randrange(256) for _ in range(48))))
    lo0, hi0 = w[0].span()
    lo3, _ = w[3].span()
    await gather(env.read(hi0 - 32), env.read(hi0 + 0x8000), env.read(lo3 - 0x1000),
                 env.read(lo3), env.read(0x0050_0000_0000), env.write(0x0050_0000_0000, b"\1" * 8))
    route = ref.decode(env.host, env.ports, env.port_ready, env.n, hi0 + 0x8000, 1, 5, INCR)
    assert route.kind == "mem" and route.addr == 0x0000_0002_4010_8000 or env.n < 2

    # a disabled window decodes as unmapped
    w[7].enable = 0
    env.apply_cfg()
    await ClockCycles(dut.aclk, 4)
    r = await env.read(w[7].axi_base + 0x100)
    assert int(r.resp) == DECERR
    w[7].enable = 1
    env.apply_cfg()
    await ClockCycles(dut.aclk, 4)
    await env.read(w[7].axi_base + 0x100)
    await finish(env)


@cocotb.test()
async def test_window_base_low_bits(dut):
    """Base bits below SIZE are ignored in both bases, at every SIZE."""
    env = await setup(dut)
    rng = random.Random(SEED + 2)
    w = env.host.windows
    env.host.ecam_enable = 0
    w[0] = ref.Window(enable=1, axi_base=0x5000_3000, size_log2=20, pcie_base=0x8003_5000,
                      port=0, ro=0, ns=0)
    env.apply_cfg()
    await ClockCycles(dut.aclk, 4)
    for addr, pcie in [(0x5000_0100, 0x8000_0100), (0x5000_3100, 0x8000_3100),
                       (0x500f_ffc0, 0x800f_ffc0)]:
        route = ref.decode(env.host, env.ports, env.port_ready, env.n, addr, 1, 5, INCR)
        assert route.kind == "mem" and route.addr == pcie
        await env.read(addr)
    r = await env.read(0x5010_0000)
    assert int(r.resp) == DECERR

    for size in range(13, 48):
        mask = (1 << size) - 1
        axi = rng.randrange(1 << 48) & ~mask
        pcie = rng.randrange(1 << 64) & ~mask
        low_axi = rng.randrange(1, 1 << (size - 12)) << 12
        low_pcie = rng.randrange(1, 1 << (size - 12)) << 12
        w[0] = ref.Window(enable=1, axi_base=axi | low_axi, size_log2=size,
                          pcie_base=pcie | low_pcie, port=size % env.n, ro=0, ns=0)
        env.apply_cfg()
        await ClockCycles(dut.aclk, 4)
        for offset in [0x40, low_axi + 0x100, mask - 0x3f]:
            route = ref.decode(env.host, env.ports, env.port_ready, env.n, axi + offset, 1, 5, INCR)
            assert route.kind == "mem" and route.addr == pcie + offset
            await gather(env.read(axi + offset),
                         env.write(axi + offset, bytes(rng.randrange(256) for _ in range(32))))
    await finish(env)


@cocotb.test()
async def test_ecam(dut):
    """ECAM decode for the root bus, every port's secondary and subordinate buses and the rest."""
    env = await setup(dut)
    rng = random.Random(SEED + 1)
    n = env.n
    cases = []
    for device in list(range(n + 1)) + [31]:
        cases.append((0, device, rng.randrange(8), rng.randrange(1024) * 4))
    for p in range(n):
        sec = env.ports[p].secondary_bus
        sub = env.ports[p].subordinate_bus
        cases += [(sec, 0, 0, 0), (sec, 0, 5, 0xffc), (sec, 1, 0, 8), (sec + 1, 3, 2, 0x100),
                  (sub, 0, 0, 0x40), (sub + 1, 0, 0, 0)]
    cases.append((0xf0, 0, 0, 0))
    for bus, device, func, offset in cases:
        base = ecam(env, bus, device, func, offset)
        await gather(env.read(base, size=2), env.read(base + 3, size=0),
                     env.read(base + 2, size=1))
        data = rng.getrandbits(32).to_bytes(4, "little")
        await env.write(base, data, size=2)
        await env.write(base + 1, data[:1], size=0)
        await env.write(base + 2, data[:2], size=1)

    # configuration writes are non-posted: the B follows the completion
    p = n - 1
    env.tags[p].delay = (60, 60)
    start = env.cycle
    await env.write(ecam(env, env.ports[p].secondary_bus, 0, 0, 0x10), b"\x11\x22\x33\x44", size=2)
    assert env.tags[p].b_sent and env.tags[p].b_sent[-1][0] >= start + 60
    env.tags[p].delay = (2, 30)
    sent = len(env.root.rsp_sent)
    await env.write(ecam(env, 0, 0, 0, 0x3c), b"\x55", size=0)
    assert len(env.root.rsp_sent) == sent + 1

    # illegal configuration accesses
    base = ecam(env, env.ports[0].secondary_bus, 0, 0, 0)
    for coro in (env.read(base, size=3), env.read(base, beats=2, size=2),
                 env.read(base, size=2, burst=FIXED), env.write(base, bytes(8), size=3),
                 env.write(base, bytes(8), size=2), env.read(ecam(env, 0, 0, 0, 0), size=5)):
        r = await coro
        assert int(r.resp) == SLVERR

    # a port that cannot forward
    env.port_ready[0] = 0
    env.apply_cfg()
    await ClockCycles(dut.aclk, 2)
    r = await env.read(base, size=2)
    assert int(r.resp) == SLVERR
    await env.write(base, bytes(4), size=2)
    env.ports[0].err_okay = 1
    env.apply_cfg()
    await ClockCycles(dut.aclk, 2)
    r = await env.read(base, size=2)
    assert int(r.resp) == OKAY and r.data == b"\xff" * 4
    await env.write(base, bytes(4), size=2)
    env.port_ready[0] = 1
    env.ports[0].err_okay = 0
    env.host.ecam_enable = 0
    env.apply_cfg()
    await ClockCycles(dut.aclk, 2)
    r = await env.read(base, size=2)
    assert int(r.resp) == DECERR
    await finish(env)


@cocotb.test()
async def test_read_split(dut):
    """Reads split at every MRRS, at 4 KiB, full width and narrow."""
    env = await setup(dut)
    rng = random.Random(SEED + 2)
    w = env.host.windows[0]
    lo, _ = w.span()
    for mrrs in range(6):
        env.ports[0].mrrs = mrrs
        env.apply_cfg()
        await ClockCycles(dut.aclk, 4)
        page = lo + 0x1000 * rng.randrange(1, 200)
        ops = [env.read(page, beats=128), env.read(page + 0xfe0 - 32 * 5, beats=6),
               env.read(page + 0x7c4, beats=100, size=2), env.read(page + 0x33, beats=256, size=0)]
        for _ in range(6):
            size = rng.choice([0, 1, 2, 3, 4, 5, 5, 5])
            start = rng.randrange(0x1000)
            room = (0x1000 - start) >> size
            beats = rng.randint(1, max(1, min(256, room)))
            ops.append(env.read(page + start, beats=beats, size=size))
        await gather(*ops)
        # the master cuts a read across 4 KiB into two bursts
        length = 0x300
        addr = page + 0x1000 - 0x100 + 4
        expected = bytes(ref.mem_byte(0, ref.decode(env.host, env.ports, env.port_ready, env.n,
                                                    a, 1, 0, INCR).addr)
                         for a in range(addr, addr + length))
        r = await env.axi.read(addr, length)
        assert int(r.resp) == OKAY and r.data == expected
    env.ports[0].mrrs = 2
    env.apply_cfg()
    await finish(env)


@cocotb.test()
async def test_write_narrow(dut):
    """Posted writes of every size, unaligned, narrow bursts merged into aligned words."""
    env = await setup(dut)
    rng = random.Random(SEED + 3)
    lo, _ = env.host.windows[1 % 8].span()
    ops = []
    for size in range(6):
        for _ in range(4):
            addr = lo + rng.randrange(0x10000 - 0x200)
            length = rng.randint(1, 300)
            ops.append(env.write(addr, bytes(rng.randrange(256) for _ in range(length)),
                                 size=size))
    ops.append(env.write(lo + 0x2000, bytes(range(256)), size=0))
    ops.append(env.write(lo + 0x3001, bytes(range(255)), size=0))
    await gather(*ops)
    await finish(env)


@cocotb.test()
async def test_burst_types(dut):
    """FIXED and WRAP get SLVERR without forwarding; exclusive accesses are done and get OKAY."""
    env = await setup(dut)
    lo, _ = env.host.windows[0].span()
    for burst in (FIXED, WRAP):
        r = await env.read(lo + 0x100, beats=4, burst=burst)
        assert int(r.resp) == SLVERR
        r = await env.write(lo + 0x100, bytes(128), burst=burst)
        assert int(r.resp) == SLVERR
    r = await env.read(lo + 0x200, beats=2, lock=1)
    assert int(r.resp) == OKAY
    r = await env.write(lo + 0x240, bytes(range(40)), lock=1)
    assert int(r.resp) == OKAY
    await finish(env)


@cocotb.test()
async def test_sparse_strobes(dut):
    """Sparse and empty strobes, strobes outside a narrow beat's lanes, and illegal bursts."""
    env = await setup(dut, raw=True)
    rng = random.Random(SEED + 4)
    lo, _ = env.host.windows[0].span()
    count = 0
    for _ in range(24):
        size = rng.choice([0, 2, 3, 5, 5])
        start = rng.randrange(0x1000) & ~((1 << size) - 1) if rng.random() < 0.7 else \
            rng.randrange(0x1000)
        room = ((0x1000 - start) >> size) or 1
        beats = rng.randint(1, min(32, room))
        strobes = [rng.choice([0, (1 << 32) - 1, rng.getrandbits(32), 0x0f0f00f0])
                   for _ in range(beats)]
        await env.raw_write(rng.randrange(4), lo + 0x4000 * rng.randrange(64) + start, beats,
                            size, strobes=strobes)
        count += 1
    # a burst that leaves its 4 KiB page, and a beat wider than the bus
    await env.raw_write(9, lo + 0xfc0, 4, 5)
    await env.raw_read(9, lo + 0xfc0, 4, 5)
    await env.raw_read(10, lo + 0x100, 1, 6)
    resps = []
    for _ in range(count + 1):
        b = await with_timeout(env.b_sink.recv(), 20000, "ns")
        resps.append((int(b.bid), int(b.bresp)))
    assert all(r == OKAY for _, r in resps[:-1]) and resps[-1] == (9, SLVERR), resps[-4:]
    beats = []
    for _ in range(5):
        r = await with_timeout(env.r_sink.recv(), 20000, "ns")
        beats.append((int(r.rid), int(r.rresp), int(r.rdata), int(r.rlast)))
    assert [b[1] for b in beats] == [SLVERR] * 5
    assert all(b[2] == ref.ALL_ONES_WORD for b in beats)
    assert [b[3] for b in beats] == [0, 0, 0, 1, 1]
    await finish(env)


@cocotb.test()
async def test_owed_limits(dut):
    """At most 1,024 R beats and 1,024 W beats owed, with narrow 256-beat bursts."""
    env = await setup(dut, raw=True, r_pause=0.0, b_pause=0.0)
    lo, _ = env.host.windows[0].span()
    env.tags[0].respond = False
    for k in range(6):
        await env.raw_read(k, lo + 0x1000 * k, 256, 0)
    await ClockCycles(dut.aclk, 200)
    assert len(env.ar_log) == 4 and env.owed_r == MAX_OWED, (len(env.ar_log), env.owed_r)
    env.tags[0].respond = True
    beats = 0
    while beats < 6 * 256:
        r = await with_timeout(env.r_sink.recv(), 50000, "ns")
        assert int(r.rresp) == OKAY
        beats += 1
    assert env.owed_r == 0

    for k in range(6):
        await env.aw_src.send(ref_aw(k, lo + 0x8000 + 0x1000 * k, 256, 0))
    await ClockCycles(dut.aclk, 200)
    assert len(env.aw_log) == 4 and env.owed_w == MAX_OWED, (len(env.aw_log), env.owed_w)
    for k in range(6):
        for beat in range(256):
            await env.w_src.send(w_beat(env.rng.getrandbits(256), (1 << 32) - 1, beat == 255))
    for _ in range(6):
        b = await with_timeout(env.b_sink.recv(), 50000, "ns")
        assert int(b.bresp) == OKAY
    await finish(env)


def ref_aw(awid, addr, beats, size, burst=INCR):
    from cocotbext.axi.axi_channels import AxiAWTransaction
    return AxiAWTransaction(awid=awid, awaddr=addr, awlen=beats - 1, awsize=size, awburst=burst)


def w_beat(data, strb, last):
    from cocotbext.axi.axi_channels import AxiWTransaction
    return AxiWTransaction(wdata=data, wstrb=strb, wlast=int(last))


@cocotb.test()
async def test_reservation(dut):
    """Posted space is reserved per burst: a full queue holds the next AW, never its W beats."""
    env = await setup(dut, b_pause=0.0)
    lo, _ = env.host.windows[0].span()
    q = env.queues[0]
    q.drain = False
    q.ready_prob = 1.0

    # 128 words exactly, then a burst that does not fit
    await gather(*[env.write(lo + 0x1000 * k, bytes(1024)) for k in range(4)])
    assert q.free() == (0, 28)
    # each B follows the header that commits its burst
    headers = sorted(c for c, _, _ in q.bursts[-4:])
    responses = sorted(c for c, _, _ in env.b_log[-4:])
    assert all(h < b for h, b in zip(headers, responses)), (headers, responses)
    beats = env.w_count
    late = cocotb.start_soon(env.write(lo + 0x8000, bytes(64)))
    await ClockCycles(dut.aclk, 100)
    assert not late.done() and env.w_count - beats <= 2
    q.drain = True
    await late

    # one word frees up while two one-word bursts wait in the pipeline: only one may go
    q.drain = False
    await ClockCycles(dut.aclk, 200)
    q.published.clear()
    await env.write(lo + 0x3000, bytes(32))
    await gather(*[env.write(lo + 0x4000 + 0x400 * k, bytes(1024 - 32 * (k == 3)))
                   for k in range(4)])
    assert q.free() == (0, 27)
    pair = [cocotb.start_soon(env.write(lo + 0x5000 + 0x40 * k, bytes(32))) for k in range(2)]
    await ClockCycles(dut.aclk, 30)
    q.published.popleft()
    await ClockCycles(dut.aclk, 60)
    assert [t.done() for t in pair].count(True) == 1 and q.free()[0] == 0
    q.drain = True
    for t in pair:
        await t

    # 32 headers exactly, then one more
    q.drain = False
    await ClockCycles(dut.aclk, 200)
    q.published.clear()
    await gather(*[env.write(lo + 0x40 * k, bytes(4), size=2) for k in range(32)])
    assert q.free()[1] == 0
    late = cocotb.start_soon(env.write(lo + 0x2000, bytes(4), size=2))
    await ClockCycles(dut.aclk, 100)
    assert not late.done()
    q.drain = True
    await late
    await finish(env)


@cocotb.test(skip=PORTS < 2)
async def test_same_id(dut):
    """An id with responses owed by one target waits before going to another."""
    env = await setup(dut)
    lo0, _ = env.host.windows[0].span()
    lo1, _ = env.host.windows[1].span()
    env.tags[0].delay = (300, 300)
    first = cocotb.start_soon(env.read(lo0 + 0x200, beats=4, arid=5))
    await ClockCycles(dut.aclk, 20)
    others = [cocotb.start_soon(env.read(lo1 + 0x400, beats=2, arid=5)),
              cocotb.start_soon(env.read(0x0050_0000_0000, arid=5)),
              cocotb.start_soon(env.read(lo0 + 0x800, beats=1, arid=6))]
    await first
    for t in others:
        await t
    first_last = min(c for c, rid, last, _ in env.r_log if rid == 5 and last)
    port1 = [c for c, p, req in env.tag_req_log if p == 1 and req["axi_id"] == 5]
    assert port1 and port1[0] > first_last, (port1, first_last)
    order = [resp for c, rid, last, resp in env.r_log if rid == 5 and last]
    assert order == [OKAY, OKAY, DECERR] or order == [OKAY, DECERR, OKAY], order

    # a configuration write holds a later posted write of its id
    env.tags[0].delay = (200, 200)
    cfg = cocotb.start_soon(env.write(ecam(env, env.ports[0].secondary_bus, 0, 0, 0x20),
                                      b"\1\2\3\4", size=2, awid=9))
    await ClockCycles(dut.aclk, 10)
    posted = cocotb.start_soon(env.write(lo1 + 0x1000, bytes(64), awid=9))
    await cfg
    await posted
    bs = [(c, resp) for c, bid, resp in env.b_log if bid == 9]
    assert len(bs) == 2 and env.tags[0].b_sent[-1][0] < bs[0][0] < bs[1][0]
    published = [c for c, hdr, _ in env.queues[1].bursts]
    assert published[-1] > env.tags[0].b_sent[-1][0]
    env.tags[0].delay = (2, 30)
    await finish(env)


async def recv_bursts(env, count, timeout=40000):
    """R beats from the raw sink, grouped into bursts by RLAST."""
    bursts = []
    beats = []
    while len(bursts) < count:
        r = await with_timeout(env.r_sink.recv(), timeout, "ns")
        beats.append((int(r.rid), int(r.rdata), int(r.rresp)))
        if int(r.rlast):
            bursts.append(beats)
            beats = []
    return bursts


def burst_data(addr, beats, size, burst):
    out = []
    for lanes, (_, rdata, _) in zip(ref.burst_bytes(addr, beats, size), burst):
        out += [(rdata >> (8 * (a & 31))) & 0xff for a in lanes]
    return bytes(out)


@cocotb.test(skip=PORTS < 2)
async def test_same_id_alternate(dut):
    """One id alternating between two ports of unequal latency, the root space and DECERR."""
    env = await setup(dut, raw=True, r_pause=0.2)
    lo0, _ = env.host.windows[0].span()
    lo1, _ = env.host.windows[1].span()
    env.tags[0].delay = (150, 150)
    env.tags[1].delay = (6, 6)
    env.root.delay = (40, 40)
    ident = 3
    plan = [(lo0 + 0x100, 4, 5), (lo1 + 0x200, 2, 5), (lo0 + 0x400, 3, 5), (lo1 + 0x600, 1, 5),
            (ecam(env, 0, 1, 0, 0x10), 1, 2), (lo0 + 0x800, 2, 5), (0x0050_0000_0000, 3, 5),
            (ecam(env, 0, 0, 0, 0x3c), 1, 2), (lo1 + 0xa00, 3, 5), (lo0 + 0xc00, 1, 5)]
    for addr, beats, size in plan:
        await env.raw_read(ident, addr, beats, size)
    bursts = await recv_bursts(env, len(plan))

    # responses in request order
    for k, ((addr, beats, size), burst) in enumerate(zip(plan, bursts)):
        route, resp, data = env.expected(addr, beats, size, INCR)
        assert len(burst) == beats and all(b[0] == ident for b in burst), (k, route, len(burst))
        assert all(b[2] == resp for b in burst), (k, route, [b[2] for b in burst])
        assert burst_data(addr, beats, size, burst) == data, f"burst {k} ({route}) out of order"

    # each request leaves only once every burst owed by another target has ended
    ends = [c for c, rid, last, _ in env.r_log if rid == ident and last][-len(plan):]
    port_reqs = {p: deque(c for c, q, req in env.tag_req_log
                          if q == p and req["axi_id"] == ident and req["first"]) for p in (0, 1)}
    root_reqs = deque(c for c, req in env.root.log if req["id"] == ident)
    targets = []
    for k, (addr, beats, size) in enumerate(plan):
        route = ref.decode(env.host, env.ports, env.port_ready, env.n, addr, beats, size, INCR)
        if route.kind == "mem":
            target, sent = ("port", route.port), port_reqs[route.port].popleft()
        elif route.kind == "cfg_root":
            target, sent = "root", root_reqs.popleft()
        else:
            target, sent = "error", None
        if sent is not None:
            owed = [ends[j] for j in range(k) if targets[j] != target]
            assert not owed or sent > max(owed), \
                f"request {k} to {target} sent at {sent}, other targets owed until {max(owed)}"
        targets.append(target)
    env.tags[0].delay = env.tags[1].delay = (2, 30)
    await finish(env)


@cocotb.test(skip=PORTS < 2)
async def test_same_id_many(dut):
    """Many concurrent reads of one id over two ports of unequal latency, checked by data."""
    env = await setup(dut)
    rng = random.Random(SEED + 8)
    lo0, _ = env.host.windows[0].span()
    lo1, _ = env.host.windows[1].span()
    env.tags[0].delay = (200, 300)
    env.tags[1].delay = (20, 50)
    ops = []
    for k in range(24):
        base = (lo0, lo1)[k % 2] + 0x100 * k
        length = rng.choice([4, 32, 96, 256])
        ops.append(env.read(base, beats=(length + 31) // 32, arid=3))
        if k % 5 == 4:
            ops.append(env.read(ecam(env, 0, k % 2, 0, 0x10), size=2, arid=3))
    await gather(*ops)
    env.tags[0].delay = env.tags[1].delay = (2, 30)
    await finish(env)


@cocotb.test(skip=PORTS < 2)
async def test_r_bursts_whole(dut):
    """Long reads of two ids on two ports at once, with error bursts, never interleave."""
    env = await setup(dut, raw=True, r_pause=0.1)
    lo0, _ = env.host.windows[0].span()
    lo1, _ = env.host.windows[1].span()
    for t in env.tags[:2]:
        t.delay = (20, 20)
        t.gap_prob = 0.3
    plan = []
    for k in range(4):
        plan += [(4, lo0 + 0x1000 * k, 16), (5, lo1 + 0x1000 * k, 16),
                 (6, 0x0050_0000_0000 + 0x400 * k, 8)]
    for ident, addr, beats in plan:
        await env.raw_read(ident, addr, beats, 5)
    bursts = await recv_bursts(env, len(plan))
    for burst in bursts:
        assert len({b[0] for b in burst}) == 1, f"interleaved burst {[b[0] for b in burst]}"
    for ident in (4, 5, 6):
        mine = [(a, n) for i, a, n in plan if i == ident]
        got = [b for b in bursts if b[0][0] == ident]
        assert [len(b) for b in got] == [n for _, n in mine]
        for (addr, beats), burst in zip(mine, got):
            assert burst_data(addr, beats, 5, burst) == env.expected(addr, beats, 5, INCR)[2]
    # the two ports really had beats ready at the same time
    r0, r1 = env.tags[0].r_log, env.tags[1].r_log
    assert r0 and r1 and r0[0] < r1[-1] and r1[0] < r0[-1]
    for t in env.tags[:2]:
        t.delay = (2, 30)
        t.gap_prob = 0.1
    await finish(env)


@cocotb.test()
async def test_cfg_write_beside_read_split(dut):
    """Configuration writes issued around reads that split into several requests reach the port
    before the read's first request or after its last, never between two of them."""
    env = await setup(dut)
    rng = random.Random(SEED + 11)
    p = 0
    env.ports[p].mrrs = 0
    env.apply_cfg()
    await ClockCycles(dut.aclk, 4)
    lo, _ = next(w for w in env.host.windows if w.port == p).span()
    sec = env.ports[p].secondary_bus
    tag = env.tags[p]
    tag.accept_prob = 0.4
    before = len(tag.requests)
    for k in range(24):
        read = env.read(lo + 0x1000 * k + 0x1e0 + 0x20 * rng.randrange(3), beats=rng.randint(5, 16),
                        arid=1)
        writes = [env.write(ecam(env, sec, 0, 0, 0x10 + 4 * (j & 3)) + rng.randrange(4),
                            bytes([rng.randrange(256)]), size=0, awid=2) for j in range(3)]
        await gather(read, *writes)
    firsts = [req for _, req in tag.requests[before:] if req["kind"] == ref.REQ_MEM_READ and
              req["first"]]
    assert len(firsts) == 24 and sum(1 for _, req in tag.requests[before:]
                                     if req["kind"] == ref.REQ_CFG_WRITE) == 72
    tag.accept_prob = 0.9
    await finish(env)


@cocotb.test()
async def test_cfg_write_no_enables(dut):
    """A configuration write with no byte enabled sends nothing and gets OKAY in id order."""
    env = await setup(dut, raw=True, b_pause=0.0)
    p = env.n - 1
    sec = env.ports[p].secondary_bus
    reg = ecam(env, sec, 0, 0, 0x3c)
    lane = (0x3c >> 2) & 7
    tag = env.tags[p]

    # no strobe, strobes on another dword only, and a narrow beat whose strobe misses its byte
    before = len(tag.requests)
    await env.raw_write(7, reg, 1, 2, strobes=[0])
    await env.raw_write(7, reg, 1, 2, strobes=[0xf << (4 * ((lane + 1) % 8))])
    await env.raw_write(7, reg + 1, 1, 0, strobes=[1 << (reg & 31)])
    for _ in range(3):
        b = await with_timeout(env.b_sink.recv(), 20000, "ns")
        assert (int(b.bid), int(b.bresp)) == (7, OKAY)
    await ClockCycles(dut.aclk, 50)
    assert len(tag.requests) == before, "a write without enabled bytes reached the port"
    assert env.null_cfg_writes == 3

    # between slow writes of the same id, and answered after the earlier one
    tag.delay = (120, 120)
    await env.raw_write(9, ecam(env, sec, 0, 0, 0x10), 1, 2, strobes=[0xf << 16])
    await env.raw_write(9, reg, 1, 2, strobes=[0])
    await env.raw_write(9, ecam(env, sec, 0, 0, 0x14), 1, 2, strobes=[0xf << 20])
    for _ in range(3):
        b = await with_timeout(env.b_sink.recv(), 20000, "ns")
        assert (int(b.bid), int(b.bresp)) == (9, OKAY)
    assert len(tag.requests) == before + 2
    port_b = [c for c, b in tag.b_sent if b["id"] == 9]
    slave_b = [c for c, bid, _ in env.b_log if bid == 9]
    assert len(port_b) == 2 and slave_b[0] > port_b[0], (port_b, slave_b)
    tag.delay = (2, 30)
    await finish(env)


@cocotb.test(skip=PORTS < 2)
async def test_contain_write(dut):
    """A port contained with a write half accepted, another port starved of posted space."""
    env = await setup(dut, b_pause=0.0)
    lo0, _ = env.host.windows[0].span()
    lo1, _ = env.host.windows[1].span()

    # port 1 stops draining and fills up
    env.queues[1].drain = False
    await gather(*[env.write(lo1 + 0x1000 * k, bytes(1024)) for k in range(3)])

    env.tags[0].respond = False
    reads = [cocotb.start_soon(env.read(lo0 + 0x1000 * k, beats=64, check=False))
             for k in range(4)]
    await ClockCycles(dut.aclk, 50)
    env.axi.write_if.w_channel.set_pause_generator(pause_gen(random.Random(SEED), 0.8))
    beats_before = env.w_count
    victim = cocotb.start_soon(env.write(lo0 + 0x3000, bytes(2048), awid=3, check=False))
    await ClockCycles(dut.aclk, 5)
    starved = cocotb.start_soon(env.write(lo1 + 0x4000, bytes(2048), awid=4))
    while env.w_count - beats_before < 12:
        await ClockCycles(dut.aclk, 1)
    assert env.w_count - beats_before < 64
    env.lenient[0] = True
    bursts_before = len(env.queues[0].bursts)
    trigger = env.cycle
    env.set_contain(0, 1)
    env.axi.write_if.w_channel.clear_pause_generator()

    r = await victim
    assert int(r.resp) == SLVERR
    assert env.queues[0].aborts == 1, "the words of the cut burst were not aborted"
    for t in reads:
        r = await t
        assert int(r.resp) == SLVERR and r.data == b"\xff" * len(r.data)
    done = env.cycle
    assert done - trigger <= 2000, f"contained port answered after {done - trigger} cycles"
    assert len(env.queues[0].bursts) == bursts_before, "contained burst was published"

    # new reads of the contained port are answered at once; writes queue behind the starved one,
    # because aw is taken in order
    r = await env.read(lo0 + 0x40, beats=3)
    assert int(r.resp) == SLVERR
    assert not starved.done()
    env.queues[1].drain = True
    await starved
    await env.write(lo0 + 0x40, bytes(40))
    env.ports[0].err_okay = 1
    env.apply_cfg()
    await ClockCycles(dut.aclk, 2)
    r = await env.read(lo0 + 0x40, beats=3)
    assert int(r.resp) == OKAY and r.data == b"\xff" * 96
    await env.write(lo0 + 0x40, bytes(40))
    env.ports[0].err_okay = 0
    env.apply_cfg()

    # release: the port forwards again
    env.set_contain(0, 0)
    env.tags[0].respond = True
    env.lenient[0] = False
    for q in (env.exp_tag[(0, "read")], env.exp_tag[(0, "write")], env.exp_posted[0]):
        q.clear()
    await ClockCycles(dut.aclk, 5)
    await gather(env.read(lo0 + 0x80, beats=2), env.write(lo0 + 0x80, bytes(range(64))))
    await finish(env)


@cocotb.test(skip=PORTS < 4)
async def test_contain_read(dut):
    """Three busy ports while the fourth is contained with many R beats owed."""
    env = await setup(dut, r_pause=0.0)
    rng = random.Random(SEED + 5)
    env.tags[0].respond = False
    held = [cocotb.start_soon(env.read(env.host.windows[0].span()[0] + 0x1000 * k, beats=128,
                                       check=False)) for k in range(5)]
    busy = []
    for k in range(24):
        w = env.host.windows[1 + k % 3]
        busy.append(cocotb.start_soon(env.read(w.span()[0] + 0x1000 * rng.randrange(16),
                                               beats=64)))
    await ClockCycles(dut.aclk, 120)
    env.lenient[0] = True
    trigger = env.cycle
    env.set_contain(0, 1)
    for t in held:
        r = await t
        assert int(r.resp) == SLVERR
    done = env.cycle
    assert done - trigger <= 2000, f"contained port answered after {done - trigger} cycles"
    for t in busy:
        await t
    await finish(env)


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic, then an access in the first cycle after it ends."""
    env = await setup(dut)
    rng = random.Random(SEED + 6)

    async def traffic(k):
        w = env.host.windows[k % 8]
        lo, hi = w.span()
        for _ in range(6):
            addr = lo + (rng.randrange(min(hi - lo, 1 << 20)) & ~0x1f)
            if rng.random() < 0.5:
                r = await env.axi.read(addr, 96)
            else:
                r = await env.axi.write(addr, bytes(80))
            if r is None:
                return

    for k in range(8):
        cocotb.start_soon(traffic(k))
    await ClockCycles(dut.aclk, 60)
    checks = env.reset_checks
    await env.reset(12)
    assert env.reset_checks - checks >= 10
    lo, _ = env.host.windows[0].span()
    await gather(env.read(lo + 0x100, beats=2), env.write(lo + 0x200, bytes(range(64))))
    first_ar = [ar for ar in env.ar_log if ar["addr"] == lo + 0x100][-1]
    assert first_ar["cycle"] - env.reset_release <= 3
    await finish(env)


@cocotb.test()
async def test_random(dut):
    """Mixed traffic to every target with few ids, so same-id stalls and merges happen."""
    env = await setup(dut)
    rng = random.Random(SEED + 7)
    n_ops = 400

    async def op(k):
        choice = rng.random()
        ident = rng.randrange(4)
        if choice < 0.15:
            p = rng.randrange(env.n)
            bus = rng.choice([0, env.ports[p].secondary_bus, env.ports[p].secondary_bus + 2, 0xe0])
            addr = ecam(env, bus, rng.choice([0, 0, 1]), rng.randrange(8), rng.randrange(1024) * 4)
            if rng.random() < 0.5:
                await env.read(addr, size=2, arid=ident)
            else:
                await env.write(addr, rng.getrandbits(32).to_bytes(4, "little"), size=2, awid=ident)
            return
        if choice < 0.2:
            addr = 0x0050_0000_0000 + rng.randrange(1 << 20)
        else:
            w = env.host.windows[rng.randrange(8)]
            lo, hi = w.span()
            addr = lo + rng.randrange(min(hi - lo, 1 << 24))
        size = rng.choice([0, 2, 3, 5, 5, 5])
        room = (0x1000 - (addr & 0xfff)) >> size
        beats = rng.randint(1, max(1, min(room, 64)))
        if rng.random() < 0.5:
            await env.read(addr, beats=beats, size=size, arid=ident)
        else:
            length = env.length(addr, beats, size)
            await env.write(addr, bytes(rng.randrange(256) for _ in range(length)), size=size,
                            awid=ident)

    for p in range(env.n):
        env.tags[p].delay = (1, 80)
    running = []
    for k in range(n_ops):
        running.append(cocotb.start_soon(op(k)))
        if len(running) >= 12:
            await running.pop(0)
    for t in running:
        await t
    dut._log.info("same-id requests to a second target: %d", env.cross_target)
    assert env.cross_target > 20
    await finish(env)


@cocotb.test()
async def test_latency(dut):
    """Added latency with no backpressure."""
    env = await setup(dut, r_pause=0.0, b_pause=0.0)
    for t in env.tags:
        t.accept_prob = 1.0
        t.gap_prob = 0.0
        t.delay = (0, 0)
    for q in env.queues:
        q.ready_prob = 1.0
    lo, _ = env.host.windows[0].span()
    await ClockCycles(dut.aclk, 5)
    await env.read(lo + 0x40)
    ar = env.ar_log[-1]
    req = [c for c, p, r in env.tag_req_log if p == 0][-1]
    r_cycle = env.r_log[-1][0]
    tag_r = env.tags[0].r_log[-1]
    await env.write(lo + 0x80, bytes(32))
    aw = env.aw_log[-1]
    word = env.queues[0].word_log[-1]
    dut._log.info("latency: AR to tag request %d, AW to posted word %d, AW to acceptance %d, "
                  "tag R to R %d", req - ar["cycle"], word - aw["offered"], aw["cycle"] - aw["offered"],
                  r_cycle - tag_r)
    assert req - ar["cycle"] == AR_TO_TAG_REQ
    assert word - aw["offered"] == AW_TO_POSTED_WORD
    assert aw["cycle"] - aw["offered"] == AW_TO_ACCEPT
    assert r_cycle - tag_r == TAG_R_TO_R
    await finish(env)
