import cocotb
from cocotb.triggers import Combine, Timer

import ref_model as rm
from phy import LINK_CLK_NS, tlp_wire_bytes
from tb_dma_lib import PAGE, DmaHarness, wait_reads

WRITE_TARGET = 0.95
READ_TARGET = 0.90
MEMORY_LATENCY = 200

# a window of 200 equal TLPs moves the share in steps of 0.5% of capacity, which resolves either target
WINDOW = 200
TAIL = 8

# writes are measured from past the 32 posted header credits the block advertises, so the credits
# banked at link up are spent and the window sees credits come back at the rate writes retire
WRITE_WARMUP = 40
WRITES = WRITE_WARMUP + WINDOW + TAIL

# a read completion is 512 bytes, so one TLP a read, and the read pipeline is full once the first
# completions arrive, 200 host cycles after the first AR; 16 completions take about three times that
READ_WARMUP = 16
READS = READ_WARMUP + WINDOW + TAIL

# a neighbour at x1 carries a quarter of the completions in the same time, so it stays busy as long
SLOW_READS = READS // 4


def report(line):
    print(line)
    with open("perf.txt", "a") as out:
        out.write(line + "\n")


def wire_bytes(tlp):
    return tlp_wire_bytes(tlp.get_header_size_dw() + (tlp.length if tlp.has_data() else 0))


def write_share(phy, count):
    """Delivered 256-byte writes over the TLP capacity of the link model's receive side, over the
    WINDOW writes after the warm-up."""
    records = [record for record in phy.rx_log if record.tlp.fmt_type in rm.MEM_WRITE_TYPES
               and record.t_last is not None and len(record.tlp.data) == 256]
    records.sort(key=lambda record: record.t_last)
    assert len(records) >= count, f"{len(records)} writes crossed the link, {count} sent"
    start, end = records[WRITE_WARMUP].t_last, records[WRITE_WARMUP + WINDOW].t_last
    delivered = sum(1 for record in records if start < record.t_last <= end)
    return delivered / phy.capacity(start, end, wire_bytes(records[0].tlp))


def completion_share(phy, since=0.0):
    """Wire bytes of completions the block sent over the transmit capacity of the link model, in the
    steady part of the stream."""
    records = [record for record in phy.tx_log if record.tlp.is_completion() and record.t_first >= since]
    records.sort(key=lambda record: record.t_last)
    assert len(records) > READ_WARMUP + WINDOW, f"only {len(records)} completions"
    start, end = records[READ_WARMUP].t_last, records[READ_WARMUP + WINDOW].t_last
    carried = sum(wire_bytes(record.tlp) for record in records if start < record.t_last <= end)
    return carried / ((end - start) * phy.rate / LINK_CLK_NS)


async def read_stream(harness, port, count, size=512):
    dma = harness.dma[port]
    reads = []
    for index in range(count):
        reads.append(await dma.read_tlp(harness.high(port, (index * size) % (32 * PAGE)), size))
    await wait_reads(reads, timeout_us=300)
    harness.check_reads(reads)
    return reads


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_write_throughput(dut):
    harness = DmaHarness(dut, mem_write_latency=50)
    await harness.start(mps=256)
    rng = harness.rng
    for port in harness.ports:
        dma = harness.dma[port]
        for index in range(WRITES):
            dma.write_tlp(harness.high(port, 256 * index), rng.randbytes(256))
    await harness.drain(timeout_us=200)
    shares = []
    for port in harness.ports:
        share = write_share(harness.env.phy[port], WRITES)
        report(f"perf: inbound write port{port} {100 * share:.1f}%")
        shares.append(share)
    await harness.finish_dma(timeout_us=200)
    for port, share in enumerate(shares):
        assert share >= WRITE_TARGET, f"port {port} carried {100 * share:.1f}% of its TLP capacity in 256-byte " \
                                      f"writes, target {100 * WRITE_TARGET:.0f}%"


@cocotb.test(timeout_time=500, timeout_unit="us")
async def test_read_throughput(dut):
    """Port 0 reading alone, then both ports at once, which share the m_axi R channel."""
    harness = DmaHarness(dut, mem_read_latency=MEMORY_LATENCY)
    await harness.start(mps=512, mrrs=512)
    for port in harness.ports:
        harness.image.fill(harness.high(port), 32 * PAGE)
    results = []
    start = harness.env.phy[0].now
    await read_stream(harness, 0, READS)
    share = completion_share(harness.env.phy[0], since=start)
    report(f"perf: read completions port0 alone {100 * share:.1f}%")
    results.append(("port 0 alone", share))

    start = harness.env.phy[0].now
    await Combine(*[cocotb.start_soon(read_stream(harness, port, READS)) for port in harness.ports])
    for port in harness.ports:
        share = completion_share(harness.env.phy[port], since=start)
        report(f"perf: read completions port{port} {100 * share:.1f}%")
        results.append((f"port {port} with both ports reading", share))
    await harness.finish_dma(timeout_us=200)
    for what, share in results:
        assert share >= READ_TARGET, f"{what} filled {100 * share:.1f}% of its transmit capacity with " \
                                     f"completions, target {100 * READ_TARGET:.0f}%"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def test_read_throughput_neighbour_slow(dut):
    """Port 0 keeps its completion throughput while port 1's link runs at x1, and while port 1's
    transmitter is stalled."""
    harness = DmaHarness(dut, mem_read_latency=MEMORY_LATENCY)
    await harness.start(mps=512, mrrs=512)
    for port in harness.ports:
        harness.image.fill(harness.high(port), 32 * PAGE)
    slow = harness.env.phy[1]
    results = []

    slow.set_link_rate(4, 1)
    start = harness.env.phy[0].now
    await Combine(cocotb.start_soon(read_stream(harness, 0, READS)),
                  cocotb.start_soon(read_stream(harness, 1, SLOW_READS)))
    share = completion_share(harness.env.phy[0], since=start)
    report(f"perf: read completions port0 with port1 at x1 {100 * share:.1f}%")
    results.append(("port 1 at x1", share))
    slow.set_link_rate(4, 4)

    start = harness.env.phy[0].now
    slow.tx_stall_probability = 1.0
    stalled = cocotb.start_soon(read_stream(harness, 1, 40))
    await read_stream(harness, 0, READS)
    share = completion_share(harness.env.phy[0], since=start)
    report(f"perf: read completions port0 with port1 stalled {100 * share:.1f}%")
    results.append(("port 1 stalled", share))
    slow.tx_stall_probability = 0.0
    await stalled
    await Timer(1, "us")
    await harness.finish_dma(timeout_us=200)
    for what, share in results:
        assert share >= READ_TARGET, f"with {what}, port 0 filled {100 * share:.1f}% of its transmit capacity " \
                                     f"with completions, target {100 * READ_TARGET:.0f}%"
