import os
import random

import cocotb

from dma_env import READ_REGION, WRITE_REGION, Env
from dma_model import IB_FLUSH, IB_UR

SEED = int(os.environ.get("ONX_SEED", "1"))


def random_be(rng, len_dw):
    first = rng.choice([0xF, 0xF, 0xE, 0xC, 0x8, 0x1, 0x3, 0x7, 0x6])
    last = rng.choice([0xF, 0xF, 0x1, 0x3, 0x7, 0x8])
    if len_dw == 1:
        return first, 0
    return first, last


def random_read(port, rng, region_off, max_dw=1024, error_blocks=()):
    len_dw = rng.choice([1, 2, 3, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 65, 100, 128, 255, 256, 512, 1000,
                         1024, rng.randint(1, max_dw)])
    len_dw = min(len_dw, max_dw)
    page = READ_REGION + region_off + 4096 * rng.randrange(64)
    off = 4 * rng.randrange(1024 - len_dw + 1)
    first, last = random_be(rng, len_dw)
    return port.read(page + off, len_dw, first, last, tc=rng.randrange(8), ro=rng.randrange(2),
                     ns=rng.randrange(2), ido=rng.randrange(2), error_blocks=error_blocks)


def random_write(port, rng, max_dw=128, abort=False):
    len_dw = rng.choice([1, 2, 3, 8, 9, 16, 31, 32, 33, 64, 65, 127, 128, rng.randint(1, max_dw)])
    len_dw = min(len_dw, max_dw)
    page = WRITE_REGION + 4096 * rng.randrange(64) + 0x40000 * port.p
    off = 4 * rng.randrange(1024 - len_dw + 1)
    first, last = random_be(rng, len_dw)
    abort_beat = rng.randrange((len_dw + 7) // 8) if abort else None
    port.write(page + off, len_dw, first, last, ns=rng.randrange(2), abort_beat=abort_beat)


async def setup(dut, seed, mps=512):
    env = Env(dut, seed)
    for port in env.ports:
        port.mps = mps
    await env.start()
    return env


@cocotb.test()
async def test_reads_mps(dut):
    """Reads of every alignment up to 4 KiB at each payload size, random latency, R out of order."""
    rng = random.Random(SEED)
    env = await setup(dut, SEED)
    env.slave.ar_ready_p = 0.7
    for mps in (128, 256, 512):
        for port in env.ports:
            port.mps = mps
            port.hdr_ready_p = 0.8
            port.data_ready_p = 0.8
            port.idle = 0.2
            start = port.cpl_count
            for _ in range(24):
                random_read(port, rng, 0)
        await env.drain()
        dut._log.info("mps %d: %d and %d completions in total", mps, env.ports[0].cpl_count,
                      env.ports[1].cpl_count)
        assert all(port.cpl_count > start for port in env.ports)


@cocotb.test()
async def test_rcb_split_out_of_order(dut):
    """RCB-split completions (MPS 128) whose AXI data returns out of order across IDs."""
    rng = random.Random(SEED + 1)
    env = await setup(dut, SEED + 1, 128)
    env.slave.r_latency = (2, 300)
    env.slave.ar_ready_p = 1.0
    for port in env.ports:
        for k in range(16):
            len_dw = 1024 if k % 2 == 0 else rng.randint(64, 1024)
            page = READ_REGION + 4096 * rng.randrange(64)
            off = 4 * rng.randrange(1024 - len_dw + 1)
            first, last = random_be(rng, len_dw)
            port.read(page + off, len_dw, first, last, tc=rng.randrange(8), ro=rng.randrange(2))
    await env.drain()
    dut._log.info("%d R beats passed an older burst", env.slave.r_passed)
    assert env.slave.r_passed > 500
    assert all(port.cpl_count >= 16 * 8 for port in env.ports)


@cocotb.test()
async def test_writes(dut):
    """Writes of every alignment and byte-enable pattern, random ready, delayed B, error responses."""
    rng = random.Random(SEED + 2)
    env = await setup(dut, SEED + 2)
    env.slave.berr_blocks = {(WRITE_REGION + 4096 * 3) // 256 + i for i in range(16)}
    for port in env.ports:
        port.idle = 0.2
        for _ in range(60):
            random_write(port, rng)
    await env.drain()
    for port in env.ports:
        assert port.writes_done == 60
    assert sum(port.write_errors for port in env.ports) > 0
    assert env.slave.w_beats > 200
    dut._log.info("%d AW, %d W beats", env.slave.aw_count, env.slave.w_beats)


@cocotb.test()
async def test_strict(dut):
    """Strict mode holds a port's AW until its earlier writes have B."""
    rng = random.Random(SEED + 3)
    env = await setup(dut, SEED + 3)
    env.slave.b_latency = (10, 60)
    env.ports[0].strict = 1
    for port in env.ports:
        for _ in range(40):
            random_write(port, rng, max_dw=128)
    waits = [0]

    def count_waits(o, i):
        if env.slave.port_out.get(0, 0) and (o["wr_req_ready_o"] & 1) == 0:
            waits[0] += 1
    env.hooks.append(count_waits)
    await env.drain()
    assert all(port.writes_done == 40 for port in env.ports)
    assert waits[0] > 0


@cocotb.test()
async def test_abort_pads_burst(dut):
    """A payload ended by wr_abort_i completes its open bursts with WSTRB zero up to WLAST (R7)."""
    rng = random.Random(SEED + 4)
    env = await setup(dut, SEED + 4)
    aborted = 0
    for port in env.ports:
        for k in range(40):
            abort = k % 3 == 0
            if abort:
                port.write(WRITE_REGION + 0x40000 * port.p + 4096 * k + 4 * rng.randrange(8),
                           rng.randint(9, 128), 0xF, 0xF, abort_beat=None)
                record = port.done_queue[-1]
                # rebuild this write with an abort in its payload
                port.wr_reqs.pop()
                beats = (record.req["len_dw"] + 7) // 8
                for _ in range(beats):
                    port.wr_beats.pop()
                port.writes.pop()
                port.done_queue.pop()
                port.write(record.req["addr"], record.req["len_dw"], 0xF, 0xF,
                           abort_beat=rng.randrange(1, beats))
                aborted += 1
            else:
                random_write(port, rng)
    await env.drain()
    assert all(port.writes_done == 40 for port in env.ports)
    # traffic after the aborts still flows
    for port in env.ports:
        for _ in range(10):
            random_write(port, rng)
            random_read(port, rng, 0, max_dw=256)
    await env.drain()
    assert aborted > 20


@cocotb.test()
async def test_flush(dut):
    """A port flushed mid-traffic drops its queued work and frees its slots; the other port is untouched."""
    rng = random.Random(SEED + 5)
    env = await setup(dut, SEED + 5)
    env.slave.r_latency = (5, 80)
    for port in env.ports:
        for _ in range(30):
            random_read(port, rng, 0, max_dw=512)
            random_write(port, rng)
    await env.cycles(400)
    victim = env.ports[1]
    victim.start_flush()
    for _ in range(2000):
        await env.cycles(1)
        if victim.idle_now() and not victim.done_queue:
            break
    await env.cycles(200)
    victim.end_flush()
    # all of the port's slots must be free again: more reads than it has slots
    for _ in range(40):
        victim.read(READ_REGION + 4096 * rng.randrange(64) + 256 * rng.randrange(16), 64)
    for _ in range(10):
        random_write(victim, rng)
    await env.drain()
    assert env.ports[0].cpl_count > 30
    assert not victim.reads and not victim.done_queue


@cocotb.test()
async def test_stalled_port(dut):
    """One port's completion output stalls while the other keeps streaming (R5), then drains at full rate."""
    rng = random.Random(SEED + 6)
    env = await setup(dut, SEED + 6)
    env.slave.ar_ready_p = 1.0
    env.slave.w_ready_p = 1.0
    env.slave.r_latency = (2, 6)
    stalled, other = env.ports
    stalled.stall = True
    for _ in range(40):
        stalled.read(READ_REGION + 4096 * rng.randrange(64), 256)
    for _ in range(40):
        other.read(READ_REGION + 4096 * rng.randrange(64), 256)
    for _ in range(200000):
        await env.cycles(1)
        if not other.reads:
            break
    assert not other.reads, "the healthy port did not finish while the other was stalled"
    assert stalled.cpl_count == 0
    # the stalled port's slots are full; released, it drains one beat a cycle
    await env.cycles(50)
    start_cycle, start_beats = env.cycle, stalled.data_beats
    stalled.stall = False
    while stalled.data_beats - start_beats < 256:
        await env.cycles(1)
    rate = 256 / (env.cycle - start_cycle)
    dut._log.info("drain rate %.3f beats per cycle", rate)
    assert rate > 0.9
    await env.drain()


@cocotb.test()
async def test_throughput(dut):
    """Two ports share W and R at one beat per cycle, and completions leave at the R rate."""
    rng = random.Random(SEED + 7)
    env = await setup(dut, SEED + 7)
    env.slave.ar_ready_p = env.slave.aw_ready_p = env.slave.w_ready_p = 1.0
    env.slave.r_latency = (2, 4)
    env.slave.b_latency = (1, 4)
    for port in env.ports:
        for _ in range(16):
            port.read(READ_REGION + 4096 * rng.randrange(64), 1024)
    first = last = None
    r0 = env.slave.r_beats
    c0 = env.cycle
    total = 2 * 16 * 128
    while sum(p.data_beats for p in env.ports) < total:
        await env.cycles(1)
        beats = sum(p.data_beats for p in env.ports)
        if first is None and beats:
            first = env.cycle
    last = env.cycle
    d_rate = total / (last - first)
    r_rate = (env.slave.r_beats - r0) / (last - c0)
    dut._log.info("R %.3f, completion data %.3f beats per cycle", r_rate, d_rate)
    await env.drain()
    for port in env.ports:
        for _ in range(40):
            port.write(WRITE_REGION + 0x40000 * port.p + 4096 * rng.randrange(60), 128)
    await env.cycles(60)
    c0, w0 = env.cycle, env.slave.w_beats
    await env.cycles(400)
    w_rate = (env.slave.w_beats - w0) / (env.cycle - c0)
    dut._log.info("W %.3f beats per cycle", w_rate)
    await env.drain()
    assert r_rate > 0.95 and d_rate > 0.95 and w_rate > 0.95


@cocotb.test()
async def test_ur_flush_and_read_errors(dut):
    """UR and zero-length-read completions mixed with reads; RRESP errors end reads with CA."""
    rng = random.Random(SEED + 8)
    env = await setup(dut, SEED + 8)
    env.slave.rerr_blocks = {(READ_REGION + 4096 * 5) // 256 + i for i in range(16)} | \
        {(READ_REGION + 4096 * 9) // 256 + 3}
    cas = []
    for port in env.ports:
        for k in range(30):
            choice = k % 3
            if choice == 0:
                port.ur(IB_UR, READ_REGION + 4 * rng.randrange(1000), rng.randint(1, 64), 0xF, 0xF)
            elif choice == 1:
                port.ur(IB_FLUSH, READ_REGION + 4 * rng.randrange(1000), 1, 0, 0)
            else:
                page = rng.choice([5, 9, 10])
                check = port.read(READ_REGION + 4096 * page + 4 * rng.randrange(200), rng.randint(1, 800),
                                  error_blocks=env.slave.rerr_blocks)
                cas.append(check)
    await env.drain()
    assert sum(1 for c in cas if c.error_blocks & set(range(c.req["addr"] // 256,
                                                             (c.req["addr"] + 4 * c.req["len_dw"] - 1) // 256 + 1)))


@cocotb.test()
async def test_ido_cpl_enable(dut):
    """Completions carry IDO only while IDO Completion Enable is set: read, UR and zero-length-read
    completions of requests with IDO set, with the enable clear on one port and set on the other, then
    the other way round."""
    rng = random.Random(SEED + 9)
    env = await setup(dut, SEED + 9)
    for enables in ((0, 1), (1, 0)):
        for port, enable in zip(env.ports, enables):
            port.ido_cpl = enable
        for port in env.ports:
            for k in range(12):
                choice = k % 3
                if choice == 0:
                    len_dw = rng.randint(1, 300)
                    port.read(READ_REGION + 4096 * rng.randrange(64) + 4 * rng.randrange(1025 - len_dw),
                              len_dw, ido=1, ro=rng.randrange(2), ns=rng.randrange(2))
                elif choice == 1:
                    port.ur(IB_UR, READ_REGION + 4 * rng.randrange(1000), rng.randint(1, 64), 0xF, 0xF,
                            ido=1)
                else:
                    port.ur(IB_FLUSH, READ_REGION + 4 * rng.randrange(1000), 1, 0, 0, ido=1)
        await env.drain()


@cocotb.test()
async def test_flush_drop_waits_for_payload(dut):
    """A burst dropped by a flush completes only after its payload has been taken, behind issued writes."""
    rng = random.Random(SEED + 9)
    env = await setup(dut, SEED + 9)
    env.slave.aw_ready_p = 1.0
    env.slave.w_ready_p = 1.0
    env.slave.b_latency = (30, 30)
    port = env.ports[0]
    base = WRITE_REGION + 4096 * rng.randrange(32)
    for offset, length in ((0x000, 256), (0x200, 256), (0x400, 256), (0x1000, 400)):
        port.write(base + offset, length // 4)
    taken = [0]

    # Flush two cycles after the take of the third request, the cycle its burst first asks for AW, while
    # the second write's payload is still coming in. The queue then delivers the rest slowly.
    def flush_at_third(o, i):
        if taken[0] == 3 and not port.flush:
            port.start_flush()
            port.beat_gap = 6
        if (i["wr_req_valid_i"] & 1) and (o["wr_req_ready_o"] & 1):
            taken[0] += 1
    env.hooks.append(flush_at_third)
    for _ in range(2000):
        await env.cycles(1)
        if port.idle_now() and not port.done_queue:
            break
    assert port.writes_done == 4, port.writes_done
    assert env.slave.aw_count == 2, "a write taken during the flush reached AW"
    await env.cycles(50)
    env.hooks.remove(flush_at_third)
    port.end_flush()
    port.beat_gap = 0

    # the port writes normally afterwards
    for _ in range(4):
        random_write(port, rng)
    await env.drain()
    assert port.writes_done == 8
