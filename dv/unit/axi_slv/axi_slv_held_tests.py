import os
import random
from collections import defaultdict

import cocotb
from cocotb.triggers import ClockCycles

import axi_slv_ref as ref
from axi_slv_ref import OKAY, SLVERR, DECERR, INCR, REQ_CFG_WRITE
from axi_slv_tests import ecam, finish, gather, setup

SEED = int(os.environ.get("ONX_SEED", "1"))
PORTS = int(os.environ.get("ONX_AXI_SLV_PORTS", "4"))

# bounds in aclk cycles: from an offered AW that the rules take at once to its acceptance, from
# acceptance to the last W beat of a short burst, and for any W beat an accepted AW leaves waiting
ACCEPT_BOUND = 30
W_BOUND = 30
W_WAIT_BOUND = 50
# W beats the block may take before their AW is accepted
EARLY_BEATS = 2

# a late port B, and an address no window decodes
SLOW = 300
UNMAPPED = 0x0050_0000_0000


def window(env, index):
    return env.host.windows[index].span()[0]


def cfg_addr(env, port, offset):
    return ecam(env, env.ports[port].secondary_bus, 0, 0, offset)


def pcie(env, addr):
    return ref.decode(env.host, env.ports, env.port_ready, env.n, addr, 1, 5, INCR).addr


def accepted(env, ident, addr):
    return next((aw for aw in env.aw_log if aw["id"] == ident and aw["addr"] == addr), None)


def published(env, port, addr):
    target = pcie(env, addr)
    return next((c for c, hdr, _ in env.queues[port].bursts if hdr["addr"] == target), None)


def port_b(env, port, ident):
    return [c for c, b in env.tags[port].b_sent if b["id"] == ident]


def cfg_requests(env, port, ident):
    return [c for c, p, req in env.tag_req_log
            if p == port and req["axi_id"] == ident and req["kind"] == REQ_CFG_WRITE]


def responses(env, ident):
    return [(c, resp) for c, bid, resp in env.b_log if bid == ident]


def start(coro):
    return cocotb.start_soon(coro)


async def until(env, condition, limit=2000):
    for _ in range(limit):
        if condition():
            return True
        await ClockCycles(env.dut.aclk, 1)
    return condition()


def offered(env, ident, addr):
    d = env.dut
    return (int(d.s_axi_awvalid.value) and int(d.s_axi_awid.value) == ident and
            int(d.s_axi_awaddr.value) == addr)


def check_w_wait(env):
    assert env.w_wait_max <= W_WAIT_BOUND, \
        f"an accepted AW left a W beat waiting {env.w_wait_max} cycles, up to cycle {env.w_wait_at}"


def early_beats(aw):
    return sum(taken < aw["cycle"] for taken in aw["w_cycles"])


def check_prompt(aw, beats=1):
    """A held AW that the rules take at once is accepted and gives up its W beats promptly."""
    assert aw["cycle"] - aw["offered"] <= ACCEPT_BOUND, \
        f"AW id {aw['id']} offered at {aw['offered']}, accepted at {aw['cycle']}"
    assert "w_done" in aw and aw["w_done"] - aw["cycle"] <= W_BOUND + beats, \
        f"AW id {aw['id']} accepted at {aw['cycle']}, last W beat at {aw.get('w_done')}"


async def slow_cfg_write(env, port, ident, offset, delay=SLOW):
    """A configuration write whose B the port gives late; returns the task once the port holds it."""
    tag = env.tags[port]
    tag.delay = (delay, delay)
    before = len(tag.requests)
    task = start(env.write(cfg_addr(env, port, offset), bytes([ident, 1, 2, 3]), size=2,
                           awid=ident))
    assert await until(env, lambda: len(tag.requests) > before), "configuration write not sent"
    tag.delay = (2, 30)
    return task


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_full_queue_holds_aw(dut):
    """An AW waits for posted space for its whole burst, and so do the AWs behind it."""
    env = await setup(dut, b_pause=0.0)
    lo0 = window(env, 0)
    q = env.queues[0]
    q.drain = False
    q.ready_prob = 1.0

    # fill port 0's queue
    await gather(*[env.write(lo0 + 0x1000 * k, bytes(1024)) for k in range(4)])
    assert q.free() == (0, 28), q.free()

    # a burst that does not fit, and one to another target behind it
    other = window(env, 1) + 0x2000 if env.n > 1 else UNMAPPED
    blocked = start(env.write(lo0 + 0x8000, bytes(64), awid=1))
    assert await until(env, lambda: offered(env, 1, lo0 + 0x8000), 50)
    behind = start(env.write(other, bytes(64), awid=2))
    await ClockCycles(dut.aclk, 200)
    assert offered(env, 1, lo0 + 0x8000), "the AW that does not fit left the channel"
    assert accepted(env, 1, lo0 + 0x8000) is None, "AW accepted into a full queue"
    assert accepted(env, 2, other) is None, "AW accepted past an earlier AW"
    check_w_wait(env)

    # both complete once the queue drains
    release = env.cycle
    q.drain = True
    await blocked
    await behind
    first = accepted(env, 1, lo0 + 0x8000)
    second = accepted(env, 2, other)
    assert release < first["cycle"] < second["cycle"], (release, first["cycle"], second["cycle"])
    check_w_wait(env)
    await finish(env)
    early = early_beats(first)
    assert early <= EARLY_BEATS, f"{early} W beats taken before their AW was accepted at {first['cycle']}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_cfg_write_slots(dut):
    """A port holds at most four configuration writes whose B has not been given."""
    env = await setup(dut, b_pause=0.0)
    tag = env.tags[0]
    tag.b_allowed = 0
    addrs = [cfg_addr(env, 0, 0x10 + 4 * k) for k in range(5)]

    writes = []
    for k, addr in enumerate(addrs):
        writes.append(start(env.write(addr, bytes([k + 1] * 4), size=2, awid=k + 1)))
        await ClockCycles(dut.aclk, 2)
    await ClockCycles(dut.aclk, 200)
    taken = [accepted(env, k + 1, addr) for k, addr in enumerate(addrs)]
    assert all(taken[:4]), "four configuration writes were not all accepted"
    assert offered(env, 5, addrs[4]), "the fifth configuration write is not offered"
    assert taken[4] is None, f"fifth configuration write accepted at {taken[4]['cycle']} " \
        "with four awaiting their B"
    sent = sum(len(cfg_requests(env, 0, k + 1)) for k in range(5))
    assert sent == 4, f"{sent} configuration requests reached the port"

    # one B frees one slot
    tag.b_allowed = 1
    assert await until(env, lambda: accepted(env, 5, addrs[4]) is not None, 500)
    fifth = accepted(env, 5, addrs[4])
    given = tag.b_sent[0][0]
    assert fifth["cycle"] > given, \
        f"fifth configuration write accepted at {fifth['cycle']}, first B given at {given}"
    assert fifth["cycle"] - given <= ACCEPT_BOUND
    assert await until(env, lambda: "w_done" in fifth, 100), "W beat of the fifth not taken"
    tag.b_allowed = None
    for t in writes:
        await t
    check_w_wait(env)
    await finish(env)
    early = early_beats(fifth)
    assert early <= EARLY_BEATS, f"{early} W beats taken before their AW was accepted at {fifth['cycle']}"


@cocotb.test(skip=PORTS < 2, timeout_time=400, timeout_unit="us")
async def test_held_posted_write(dut):
    """A short posted write whose id is owed elsewhere is taken at once and published later."""
    env = await setup(dut)
    lo0 = window(env, 0)
    lo1 = window(env, 1)
    cfg = await slow_cfg_write(env, 0, 5, 0x20)
    await ClockCycles(dut.aclk, 10)

    # held write, then a write to another queue and one to the held write's queue
    held_addr, other_addr, same_addr = lo1 + 0x100, lo0 + 0x200, lo1 + 0x300
    held = start(env.write(held_addr, bytes(range(64)), awid=5))
    await ClockCycles(dut.aclk, 10)
    other = start(env.write(other_addr, bytes(range(1, 65)), awid=6))
    await ClockCycles(dut.aclk, 10)
    same = start(env.write(same_addr, bytes(range(2, 66)), awid=6))
    for t in (other, cfg, held, same):
        await t

    given = port_b(env, 0, 5)[0]
    aw_held = accepted(env, 5, held_addr)
    check_prompt(aw_held, 2)
    assert aw_held["w_done"] < given
    held_pub = published(env, 1, held_addr)
    assert held_pub > given, f"held burst published at {held_pub}, port 0 gave the B at {given}"
    b5 = responses(env, 5)
    assert len(b5) == 2 and given < b5[0][0] < b5[1][0] and b5[1][0] > held_pub, (given, b5)

    # another queue proceeds; the held write's queue waits for it
    aw_other = accepted(env, 6, other_addr)
    assert aw_other["cycle"] - aw_other["offered"] <= ACCEPT_BOUND
    other_b = responses(env, 6)[0][0]
    assert other_b < given, f"write to another queue answered at {other_b}, after {given}"
    aw_same = accepted(env, 6, same_addr)
    assert aw_same["offered"] < given, "bench: the same-queue write came too late"
    assert aw_same["cycle"] > given, \
        f"same-queue AW offered at {aw_same['offered']} accepted at {aw_same['cycle']}, " \
        f"held write forwarded no earlier than {given}"
    same_pub = published(env, 1, same_addr)
    assert held_pub < same_pub, (held_pub, same_pub)
    check_w_wait(env)
    await finish(env)


@cocotb.test(skip=PORTS < 2, timeout_time=400, timeout_unit="us")
async def test_held_long_write(dut):
    """A posted write of more than four beats whose id is owed elsewhere waits for the id."""
    env = await setup(dut)
    lo1 = window(env, 1)
    cfg = await slow_cfg_write(env, 0, 5, 0x20)
    await ClockCycles(dut.aclk, 10)

    addr = lo1 + 0x400
    long = start(env.write(addr, bytes(range(256)), awid=5))
    await cfg
    await long

    given = port_b(env, 0, 5)[0]
    aw = accepted(env, 5, addr)
    assert aw["offered"] < given, "bench: the long write came too late"
    assert aw["cycle"] > given, \
        f"8-beat AW offered at {aw['offered']} accepted at {aw['cycle']}, id free at {given}"
    assert published(env, 1, addr) > given
    b5 = responses(env, 5)
    assert [r for _, r in b5] == [OKAY, OKAY] and given < b5[0][0] < b5[1][0], (given, b5)
    check_w_wait(env)
    await finish(env)
    early = early_beats(aw)
    assert early <= EARLY_BEATS, f"{early} W beats taken before their AW was accepted at {aw['cycle']}"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def test_held_error_write(dut):
    """A long write to the error responder whose id is owed elsewhere is taken at once."""
    env = await setup(dut)
    cfg = await slow_cfg_write(env, 0, 5, 0x20)
    await ClockCycles(dut.aclk, 10)

    addr = UNMAPPED + 0x800
    error = start(env.write(addr, bytes(range(256)) * 2, awid=5))
    await cfg
    await error

    given = port_b(env, 0, 5)[0]
    aw = accepted(env, 5, addr)
    check_prompt(aw, 16)
    assert aw["w_done"] < given
    b5 = responses(env, 5)
    assert [r for _, r in b5] == [OKAY, DECERR] and given < b5[0][0] < b5[1][0], (given, b5)
    check_w_wait(env)
    await finish(env)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_held_cfg_write(dut):
    """A configuration write whose id is owed elsewhere reaches its target after that response."""
    env = await setup(dut)
    lo0 = window(env, 0)
    target = 1 % env.n

    # owed by the posted queues: port 0 takes no header for a while
    q = env.queues[0]
    q.hold_headers = True
    posted_addr = lo0 + 0x400
    posted = start(env.write(posted_addr, bytes(range(128)), awid=9))
    assert await until(env, lambda: "w_done" in (accepted(env, 9, posted_addr) or {}), 200)
    addr = cfg_addr(env, target, 0x24)
    cfg = start(env.write(addr, b"\x09\x08\x07\x06", size=2, awid=9))
    await ClockCycles(dut.aclk, 150)
    aw = accepted(env, 9, addr)
    assert aw is not None, "held configuration write not accepted"
    assert aw["cycle"] - aw["offered"] <= ACCEPT_BOUND
    assert not posted.done(), "bench: the posted write was not held up"
    early = cfg_requests(env, target, 9)
    assert not early, f"configuration write sent at {early[0]}, posted write of its id still owed"
    q.hold_headers = False
    await posted
    await cfg
    commit = published(env, 0, posted_addr)
    sent = cfg_requests(env, target, 9)[0]
    assert sent > commit, f"configuration write sent at {sent}, posted write committed at {commit}"
    b9 = responses(env, 9)
    assert len(b9) == 2 and commit < b9[0][0] < b9[1][0], (commit, b9)

    # owed by port 0's configuration writes
    if env.n > 1:
        first = await slow_cfg_write(env, 0, 9, 0x28)
        await ClockCycles(dut.aclk, 10)
        addr = cfg_addr(env, 1, 0x2c)
        second = start(env.write(addr, b"\x01\x02\x03\x04", size=2, awid=9))
        await first
        await second
        given = port_b(env, 0, 9)[-1]
        check_prompt(accepted(env, 9, addr))
        sent = cfg_requests(env, 1, 9)[-1]
        assert sent > given, f"port 1 request at {sent}, port 0 gave the B of id 9 at {given}"
        b9 = responses(env, 9)[-2:]
        assert given < b9[0][0] < b9[1][0], (given, b9)

    # the root-bus configuration space
    first = await slow_cfg_write(env, 0, 9, 0x30)
    await ClockCycles(dut.aclk, 10)
    addr = ecam(env, env.host.root_bus, 0, 0, 0x3c)
    root = start(env.write(addr, b"\x5a", size=0, awid=9))
    await first
    await root
    given = port_b(env, 0, 9)[-1]
    check_prompt(accepted(env, 9, addr))
    sent = [c for c, req in env.root.log if req["id"] == 9 and req["write"]]
    assert len(sent) == 1 and sent[0] > given, \
        f"root request at {sent}, port 0 gave the B of id 9 at {given}"
    b9 = responses(env, 9)[-2:]
    assert given < b9[0][0] < b9[1][0], (given, b9)
    await finish(env)


@cocotb.test(skip=PORTS < 2, timeout_time=600, timeout_unit="us")
async def test_held_write_refused(dut):
    """A held posted write to a port that starts refusing gets an error after its id's response."""
    env = await setup(dut)
    lo1 = window(env, 1)
    for err_okay in (0, 1):
        env.ports[1].err_okay = err_okay
        env.apply_cfg()
        expected = OKAY if err_okay else SLVERR
        base = lo1 + 0x1000 * err_okay
        cfg = await slow_cfg_write(env, 0, 5, 0x20, delay=2 * SLOW)
        await ClockCycles(dut.aclk, 10)

        held_addr = base + 0x100
        held = start(env.write(held_addr, bytes(range(64)), awid=5, check=False))
        assert await until(env, lambda: "w_done" in (accepted(env, 5, held_addr) or {}), 100), \
            "held write not taken"
        assert not cfg.done() and published(env, 1, held_addr) is None, \
            "bench: the write was not held when the port started refusing"
        env.lenient[1] = True
        trigger = env.cycle
        env.set_contain(1, 1)
        await ClockCycles(dut.aclk, 5)

        # a later write to the refusing port is answered at once; one of the held id waits
        later_addr, same_addr = base + 0x200, base + 0x300
        later = start(env.write(later_addr, bytes(64), awid=7))
        await ClockCycles(dut.aclk, 5)
        same = start(env.write(same_addr, bytes(64), awid=5))
        await later
        answered = responses(env, 7)[-1][0]
        r_held = await held
        await same
        await cfg

        given = port_b(env, 0, 5)[-1]
        aw_later = accepted(env, 7, later_addr)
        assert answered - aw_later["offered"] <= 100 and answered < given, \
            f"write to the refusing port offered at {aw_later['offered']} answered at {answered}, " \
            f"port 0 B at {given}"
        assert int(r_held.resp) == expected, f"held write to a refusing port got {int(r_held.resp)}"
        b5 = responses(env, 5)[-3:]
        assert [r for _, r in b5] == [OKAY, expected, expected], b5
        assert given < b5[0][0] < b5[1][0] < b5[2][0], (given, b5)
        assert b5[1][0] - max(trigger, b5[0][0]) <= 2000
        assert published(env, 1, held_addr) is None, "held burst published to a refusing port"

        # release
        env.set_contain(1, 0)
        env.lenient[1] = False
        for queue in (env.exp_tag[(1, "read")], env.exp_tag[(1, "write")], env.exp_posted[1]):
            queue.clear()
        await ClockCycles(dut.aclk, 20)
    env.ports[1].err_okay = 0
    env.apply_cfg()
    await env.write(lo1 + 0x3000, bytes(range(96)), awid=5)
    check_w_wait(env)
    await finish(env)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def test_second_held_aw(dut):
    """While one AW is held, a contested AW of another id waits until the first is forwarded."""
    env = await setup(dut)
    cfg5 = await slow_cfg_write(env, 0, 5, 0x10)
    cfg6 = await slow_cfg_write(env, 0, 6, 0x14, delay=2 * SLOW)
    await ClockCycles(dut.aclk, 10)

    first_addr = window(env, 1) + 0x100 if env.n > 1 else UNMAPPED + 0x100
    first = start(env.write(first_addr, bytes(range(64)), awid=5))
    await ClockCycles(dut.aclk, 10)
    second_addr = ecam(env, env.host.root_bus, 0, 0, 0x3c)
    second = start(env.write(second_addr, b"\x66", size=0, awid=6))
    for t in (cfg5, cfg6, first, second):
        await t

    given5 = port_b(env, 0, 5)[0]
    given6 = port_b(env, 0, 6)[0]
    aw_first = accepted(env, 5, first_addr)
    check_prompt(aw_first, 2)
    aw_second = accepted(env, 6, second_addr)
    assert aw_second["offered"] < given5, "bench: the second AW came too late"
    assert given5 < aw_second["cycle"] < given6, \
        f"second held AW accepted at {aw_second['cycle']}: first held until {given5}, " \
        f"own id free at {given6}"
    sent = [c for c, req in env.root.log if req["id"] == 6]
    assert len(sent) == 1 and sent[0] > given6, (sent, given6)
    if env.n > 1:
        assert published(env, 1, first_addr) > given5
    b5 = responses(env, 5)
    b6 = responses(env, 6)
    first_resp = OKAY if env.n > 1 else DECERR
    assert [r for _, r in b5] == [OKAY, first_resp] and given5 < b5[0][0] < b5[1][0], b5
    assert [r for _, r in b6] == [OKAY, OKAY] and given6 < b6[0][0] < b6[1][0], b6
    check_w_wait(env)
    await finish(env)


def write_target(route):
    if route.kind == "mem":
        return "posted"
    if route.kind == "cfg_port":
        return ("port", route.port)
    return "root" if route.kind == "cfg_root" else "error"


def check_writes(env, writes):
    """The hold and order rules over every write of a run; returns how many were held."""
    # the cycle each write reached its target and the cycle the target answered it
    forward = {}
    answer = {}
    counts = defaultdict(int)
    cfg_reqs = {p: [c for c, _ in env.tags[p].requests] for p in range(env.n)}
    cfg_b = {p: [c for c, _ in env.tags[p].b_sent] for p in range(env.n)}
    root_reqs = [c for c, req in env.root.log if req["write"]]
    for k, aw in enumerate(env.aw_log):
        route = aw["route"]
        key = (route.kind, route.port if route.kind in ("mem", "cfg_port") else None)
        n = counts[key]
        counts[key] += 1
        if route.kind == "mem":
            forward[k] = answer[k] = env.queues[route.port].bursts[n][0]
        elif route.kind == "cfg_port":
            forward[k], answer[k] = cfg_reqs[route.port][n], cfg_b[route.port][n]
        elif route.kind == "cfg_root":
            forward[k], answer[k] = root_reqs[n], env.root.rsp_sent[n]

    # one B for each write, in acceptance order within an id
    by_id = defaultdict(list)
    for k, aw in enumerate(env.aw_log):
        by_id[aw["id"]].append(k)
    bs = defaultdict(list)
    for c, bid, resp in env.b_log:
        bs[bid].append((c, resp))
    assert len(env.b_log) == len(env.aw_log) == writes, (len(env.b_log), len(env.aw_log))
    for ident, accepted_k in by_id.items():
        assert len(bs[ident]) == len(accepted_k), \
            f"id {ident}: {len(bs[ident])} B, {len(accepted_k)} AW"
        for k, (c, resp) in zip(accepted_k, bs[ident]):
            aw = env.aw_log[k]
            route = aw["route"]
            assert resp == (route.resp if route.kind == "error" else OKAY), (ident, aw, resp)
            after = answer.get(k, aw["w_done"])
            assert c > after, f"id {ident}: B at {c} for the AW accepted at {aw['cycle']}, " \
                f"answered by its target at {after}"

    # a write reaches its target only after the responses its id owed other targets
    held = 0
    for ident, accepted_k in by_id.items():
        for j, k in enumerate(accepted_k):
            if k not in forward:
                continue
            target = write_target(env.aw_log[k]["route"])
            owed = [answer.get(i, env.aw_log[i]["w_done"]) for i in accepted_k[:j]
                    if write_target(env.aw_log[i]["route"]) != target]
            if owed and max(owed) > env.aw_log[k]["cycle"]:
                held += 1
            assert not owed or forward[k] > max(owed), \
                f"id {ident}: AW accepted at {env.aw_log[k]['cycle']} reached {target} at " \
                f"{forward[k]}, other targets answered until {max(owed)}"
    return held


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_held_random(dut):
    """Random writes of four ids to every target keep the hold, order and W rules."""
    env = await setup(dut)
    rng = random.Random(SEED + 21)
    for t in env.tags:
        t.delay = (1, rng.choice([100, 250, 400]))
    env.root.delay = (1, 60)
    serial = [0]

    async def op():
        serial[0] += 1
        ident = rng.randrange(4)
        choice = rng.random()
        if choice < 0.3:
            p = rng.randrange(env.n)
            bus = env.ports[p].secondary_bus + rng.choice([0, 0, 0, 2])
            addr = ecam(env, bus, 0, 0, rng.randrange(1024) * 4)
            await env.write(addr, serial[0].to_bytes(4, "little"), size=2, awid=ident)
            return
        if choice < 0.4:
            addr = ecam(env, env.host.root_bus, rng.randrange(env.n), 0, rng.randrange(1024) * 4)
            await env.write(addr, serial[0].to_bytes(4, "little"), size=2, awid=ident)
            return
        if choice < 0.5:
            addr = UNMAPPED + rng.randrange(1 << 20) * 32
        else:
            w = [w for w in env.host.windows if w.size() > 12][rng.randrange(7)]
            lo, hi = w.span()
            addr = lo + (rng.randrange(min(hi - lo, 1 << 24)) & ~0x1f)
        beats = rng.choice([1, 2, 4, 5, 8, 16])
        beats = min(beats, (0x1000 - (addr & 0xfff)) >> 5)
        await env.write(addr, bytes(rng.randrange(256) for _ in range(32 * beats)), awid=ident)

    running = []
    for _ in range(400):
        running.append(start(op()))
        if len(running) >= 12:
            await running.pop(0)
    for t in running:
        await t
    await finish(env)
    held = check_writes(env, serial[0])
    dut._log.info("writes %d, held at acceptance %d, longest W wait %d", serial[0], held,
                  env.w_wait_max)
    assert held > 20, f"only {held} writes were held"
    check_w_wait(env)
