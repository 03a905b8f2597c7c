import os

import cocotb
from cocotb.triggers import Combine, Timer
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.tlp import CplStatus, TlpAttr

from axi_mem import pause_generator
from tb_common import seed_from_env
from tb_dma_lib import MSI_BASE, PAGE, DmaHarness, wait_reads

# 60 operations a port send every kind of request below on seeds 1 and 2, all but one kind on both ports,
# and outlast the six memory backpressure changes; 40 left two kinds out on seed 2. The test fails when
# a kind is missing.
RANDOM_OPS = int(os.environ.get("ONX_DMA_OPS", "60"))
KINDS = ("write", "read", "ido_read", "readback", "zero_length", "msi", "unsupported", "intx")


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_read_after_write(dut):
    harness = DmaHarness(dut, mem_write_latency=30)
    await harness.start(mps=256, mrrs=1024)
    rng = harness.rng
    mem = harness.env.mem
    for port in harness.ports:
        harness.image.fill(harness.high(port), 4 * PAGE)
    mem.b_delay = 300
    ordered = []
    passing = []
    for port in harness.ports:
        dma = harness.dma[port]
        dma.write(harness.high(port, 0x100), rng.randbytes(600))
        ordered.append(await dma.read_tlp(harness.high(port, 0x100), 600))
        ordered.append(await dma.read_tlp(harness.high(port, 0x800), 64, attr=TlpAttr.RO))
        ordered.append(await dma.read_tlp(harness.high(port, 0xa00), 64, attr=TlpAttr.IDO))
        passing.append(await dma.read_tlp(harness.high(port, 0xc00), 64, attr=TlpAttr.IDO,
                                          requester_id=dma.other_requester()))
    await wait_reads(ordered + passing)
    harness.check_reads(ordered + passing)
    mem.b_delay = 0

    # a second round with the reads spread over time, so some are issued while the B is still held
    mem.b_delay = 200
    for round_ in range(8):
        for port in harness.ports:
            dma = harness.dma[port]
            place = harness.high(port, 0x1000 + 0x200 * round_ + rng.randrange(64))
            dma.write(place, rng.randbytes(rng.randint(1, 300)))
            ordered.append(await dma.read_tlp(place, rng.randint(1, 200)))
        await Timer(rng.randint(50, 600), "ns")
    await wait_reads(ordered)
    harness.check_reads(ordered)
    mem.b_delay = 0
    checker = await harness.finish_dma()

    by_tag = {(int(check.tlp.requester_id), check.tlp.tag, check.tlp.address): check
              for port in harness.ports for check in checker.reads[port]}
    for read in ordered:
        check = by_tag[(int(read.tlp.requester_id), read.tlp.tag, read.tlp.address)]
        earlier = [record for record in checker.posted[check.entry.port] if record.entry.t_last < check.entry.t_last]
        assert earlier, "no write was received ahead of the read"
        for burst in check.bursts:
            assert burst.ar.first_cycle > max(record.retire.cycle for record in earlier), \
                f"AR {burst.ar.addr:#x} offered before the B of an earlier write"
    harness.log.info("IDO reads of another requester that passed a pending write: %d",
                     checker.stats["ido_passes"])


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_mmio_read_after_dma_write(dut):
    harness = DmaHarness(dut, mem_write_latency=30)
    await harness.start(mps=256)
    rng = harness.rng
    mem = harness.env.mem
    port = 0
    dma = harness.dma[port]
    address, size, bar = await harness.target(port)
    region = harness.region(port, bar)

    index, bar_base, bar_size, _ = harness.bars(port)[0]
    size_log2 = max(12, (bar_size - 1).bit_length())
    relaxed_base = 0x5800 << 32
    await harness.program_window(harness.free_window(), relaxed_base, bar_base & ~((1 << size_log2) - 1), size_log2,
                                 port, relaxed=True)
    relaxed = relaxed_base + (bar_base & ((1 << size_log2) - 1))

    for round_, target in enumerate((address, relaxed, address)):
        mem.b_delay = 500
        dma.write(harness.high(port, PAGE * round_), rng.randbytes(1024))
        await Timer(100, "ns")
        offset = 0x40 * (round_ + 1)
        result = await harness.read(target + offset, 64)
        assert result.resp == AxiResp.OKAY and result.data == bytes(region[offset:offset + 64]), \
            f"MMIO read {target + offset:#x} answered {result.resp} with different data"
        beat = harness.sb.axi.events[-1] if harness.sb.axi.events[-1].channel == "r" else \
            [event for event in harness.sb.axi.events if event.channel == "r"][-1]
        await harness.drain()
        last_b = max(b.time for b in harness.monitor.events["b"])
        if target == address:
            assert beat.time > last_b, f"MMIO read data at {beat.time:.1f} ns before the DMA write B at {last_b:.1f} ns"
        else:
            harness.log.info("relaxed MMIO read data at %.1f ns, DMA write B at %.1f ns", beat.time, last_b)
        mem.b_delay = 0
    checker = await harness.finish_dma()
    assert checker.stats["mmio_reads_checked"] >= 3


@cocotb.test(timeout_time=300, timeout_unit="us")
async def test_msi_and_intx_after_data(dut):
    harness = DmaHarness(dut, mem_write_latency=30)
    await harness.start(mps=256)
    rng = harness.rng
    mem = harness.env.mem
    mem.b_delay = 400
    values = {}
    for port in harness.ports:
        dma = harness.dma[port]
        for round_ in range(3):
            dma.write(harness.high(port, 0x400 * round_), rng.randbytes(rng.choice([64, 300, 512])))
            value = rng.getrandbits(32)
            values[(port, round_)] = value
            dma.msi(MSI_BASE + 0x100 * port + 4 * round_, value)
        dma.msi(MSI_BASE + 0x200, rng.getrandbits(32), first_be=0x3)
        dma.write_tlp(MSI_BASE + 0x300, rng.randbytes(8), track=False)
    await harness.drain()
    for port in harness.ports:
        forwarded = [event for event in harness.monitor.events["msi_aw"] if event.id == port]
        assert len(forwarded) == 4, f"port {port}: {len(forwarded)} MSI writes forwarded, 4 expected"
        requester = int(harness.dma[port].requester_id)
        for event in forwarded:
            assert event.user == port << 16 | requester, f"MSI AWUSER {event.user:#x}"

    for port in harness.ports:
        dma = harness.dma[port]
        bit = port % 4
        for level, offset in ((1, 0x2000), (0, 0x2400)):
            dma.write(harness.high(port, offset), rng.randbytes(256))
            dma.intx(0, bool(level))
            await harness.drain()
            for _ in range(20):
                if (harness.env.irq.intx >> bit & 1) == level:
                    break
                await Timer(100, "ns")
            assert (harness.env.irq.intx >> bit & 1) == level, \
                f"{'Assert' if level else 'Deassert'}_INTA of port {port} did not reach irq_intx_o[{bit}]"
    mem.b_delay = 0
    checker = await harness.finish_dma()
    assert checker.stats["msi_checked"] == 4 * len(harness.ports)
    assert checker.stats["intx_checked"] == 2 * len(harness.ports)
    received = list(harness.env.msi.queue)
    for (port, round_), value in values.items():
        assert any(address == MSI_BASE + 0x100 * port + 4 * round_ and data == value
                   for address, data, _, _ in received), f"MSI {port}/{round_} data {value:#x} not delivered"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_write_id_and_strict_mode(dut):
    """Posted writes of a port share its AWID against a memory that reorders IDs and holds B back;
    STRICT_WRITE then holds each AW of the port until the B of the previous write."""
    harness = DmaHarness(dut, mem_write_latency=40, mem_jitter=150)
    await harness.start(mps=256)
    rng = harness.rng
    mem = harness.env.mem
    mem.b_delay = 60
    phases = []
    for strict in (False, True, False):
        await harness.set_strict(0, strict)
        start = harness.monitor.events["aw"][-1].time if harness.monitor.events["aw"] else 0.0
        for index in range(40):
            for port in harness.ports:
                size = rng.choice([4, 64, 100, 256])
                harness.dma[port].write(harness.high(port, 0x200 * index + rng.randrange(4)), rng.randbytes(size))
        await harness.drain()
        phases.append((strict, start + 1, harness.monitor.events["aw"][-1].time))
    mem.b_delay = 0
    checker = await harness.finish_dma()
    for strict, start, end in phases:
        early = checker.early_writes(0, start, end)
        other = checker.early_writes(1, start, end)
        harness.log.info("strict %s: %d AWs of port 0 and %d of port 1 offered before an earlier B", strict,
                         len(early), len(other))
        if strict:
            assert not early, f"strict mode: AW at {early[0][0]:#x} offered before the B of {early[0][2]:#x}"
        else:
            assert early, "without strict mode no write overlapped an earlier one, so the phase proves nothing"
    assert checker.stats["peak_write_bursts"] > 1


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_both_ports_backpressure(dut):
    harness = DmaHarness(dut, mem_read_latency=60, mem_write_latency=40, mem_jitter=80)
    await harness.start(mps=512, mrrs=2048)
    rng = harness.rng
    env = harness.env
    for port in harness.ports:
        harness.image.fill(harness.high(port), 8 * PAGE)
    env.mem.set_backpressure(aw=0.5, w=0.5, ar=0.5)
    env.mem.r.set_pause_generator(pause_generator(rng, 0.3))
    env.mem.b.set_pause_generator(pause_generator(rng, 0.3))
    env.msi.set_backpressure(aw=0.5, w=0.5)

    async def traffic(port):
        dma = harness.dma[port]
        reads = []
        for index in range(40):
            choice = rng.random()
            if choice < 0.45:
                size = rng.randint(1, 2000)
                dma.write(harness.high(port, 16 * PAGE + rng.randrange(8 * PAGE - size)), rng.randbytes(size))
            elif choice < 0.9:
                size = rng.randint(1, 2048)
                reads += await dma.read(harness.high(port, rng.randrange(8 * PAGE - size)), size)
            else:
                dma.msi(MSI_BASE + 0x40 * port, rng.getrandbits(32))
            if rng.random() < 0.3:
                await Timer(rng.randint(10, 300), "ns")
        await wait_reads(reads)
        harness.check_reads(reads)

    await Combine(*[cocotb.start_soon(traffic(port)) for port in harness.ports])
    await harness.drain(timeout_us=200)
    env.mem.set_backpressure()
    for source in (env.mem.r, env.mem.b):
        source.set_pause_generator(None)
        source.pause = False
    env.msi.set_backpressure()
    await harness.finish_dma()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_random_traffic(dut):
    seed = seed_from_env()
    harness = DmaHarness(dut, seed=seed, mem_read_latency=20 + 37 * seed % 100, mem_write_latency=20 + 53 * seed % 80,
                         mem_jitter=50 * (seed % 4))
    rng = harness.rng
    mps = rng.choice([128, 256, 512])
    await harness.start(mps=mps, mrrs=rng.choice([512, 1024, 4096]))
    env = harness.env
    for port in harness.ports:
        harness.image.fill(harness.high(port), 8 * PAGE)
        harness.image.fill(harness.low(port), 8 * PAGE)
        if rng.random() < 0.5:
            await harness.set_strict(port, True)

    async def traffic(port):
        dma = harness.dma[port]
        reads = []
        last_write = None
        for index in range(RANDOM_OPS):
            choice = rng.random()
            attr = rng.choice([0, TlpAttr.NS, TlpAttr.RO, TlpAttr.NS | TlpAttr.RO])
            tc = rng.randrange(8)
            base = harness.high(port) if rng.random() < 0.5 else harness.low(port)
            if choice < 0.45:
                size = rng.randint(1, 1500)
                address = base + 8 * PAGE + rng.randrange(8 * PAGE - size)
                dma.write(address, rng.randbytes(size), attr=attr, tc=tc)
                last_write = (address, size)
                kind = "write"
            elif choice < 0.7:
                size = rng.randint(1, 2048)
                reads += await dma.read(base + rng.randrange(8 * PAGE - size), size, attr=attr, tc=tc)
                kind = "read"
            elif choice < 0.75:
                size = rng.randint(1, 512)
                reads += await dma.read(base + rng.randrange(8 * PAGE - size), size, attr=attr | TlpAttr.IDO, tc=tc,
                                        requester_id=dma.other_requester(rng.randint(1, 7)))
                kind = "ido_read"
            elif choice < 0.85 and last_write:
                address, size = last_write
                readback = await dma.read(address, size, attr=attr, tc=tc)
                await wait_reads(readback)
                reads += readback
                kind = "readback"
            elif choice < 0.9:
                reads.append(await dma.read_tlp(base + rng.randrange(8 * PAGE), 0))
                kind = "zero_length"
            elif choice < 0.95:
                dma.msi(MSI_BASE + 0x80 * port + 4 * rng.randrange(16), rng.getrandbits(32))
                kind = "msi"
            elif choice < 0.97:
                reads.append(await dma.read_tlp((1 << 48) + rng.randrange(1 << 20) * 4, 4))
                kind = "unsupported"
            else:
                dma.intx(rng.randrange(4), rng.random() < 0.5)
                kind = "intx"
            counts[port, kind] = counts.get((port, kind), 0) + 1
            if rng.random() < 0.2:
                await Timer(rng.randint(10, 500), "ns")
        await wait_reads(reads, timeout_us=400)
        for read in reads:
            if read.tlp.address >> 48:
                assert read.status == CplStatus.UR
            elif read.tlp.first_be == 0 and read.tlp.length == 1:
                assert read.ok and len(read.completions) == 1
            else:
                harness.check_reads([read])

    async def knobs():
        for _ in range(6):
            await Timer(rng.randint(1000, 4000), "ns")
            probability = rng.choice([0.0, 0.3, 0.7])
            env.mem.set_backpressure(aw=probability, w=probability * rng.random(), ar=probability)
            env.mem.b_delay = rng.choice([0, 0, 100])

    counts = {}
    knob_task = cocotb.start_soon(knobs())
    await Combine(*[cocotb.start_soon(traffic(port)) for port in harness.ports])
    knob_task.cancel()
    harness.log.info("requests of each kind by port: %s", dict(sorted(counts.items())))
    missing = [kind for kind in KINDS if not any(counts.get((port, kind)) for port in harness.ports)]
    assert not missing, f"seed {seed} sent no request of kind {', '.join(missing)}"
    env.mem.set_backpressure()
    env.mem.b_delay = 0
    checker = await harness.finish_dma(timeout_us=300)
    harness.log.info("random traffic, seed %d, MPS %d: %s", seed, mps, dict(checker.stats))
