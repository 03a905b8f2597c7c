# Onyx-RC

Onyx-RC is a PCI Express 4.0 root complex IP in SystemVerilog: `NUM_PORTS` x4 root ports (two by default)
behind a 256-bit AXI4 host bridge, with up to 256 outstanding non-posted requests per port, downstream-port
containment, ASPM and L1 PM substates. Each root port meets a physical-layer model through a 128-bit packet
interface that carries whole TLPs and DLLPs. The host side runs at 533 MHz, the link side at 500 MHz and the
power controller at 50 MHz.

The ports, packet format, registers and every rule a reference model needs are in `doc/interface.rst`. The
microarchitecture is in `doc/architecture.rst`, the plan review in `doc/design_review.rst` and the test plan in
`doc/test_plan.rst`. Software sees the registers through `onx_regs.h`.

```text
                 host clock                         |  link clock, one per port (gated in L1)
  s_axi ─► onx_axi_slv ─► posted bursts ════════════╪═► onx_ord arbiter ─► onx_dll_tx ─► phy_tx
               │   ▲    ─► onx_tag ─► non-posted ═══╪═►   (split, order,    (sequence, LCRC,
               │   └─ R/B ◄─┘   ▲                   |     credits) ◄ onx_fc   replay)
               │                └─ completions ◄════╪══ onx_ord receive ◄─ onx_dll_rx ◄─ phy_rx
  m_axi ◄─ onx_axi_mst ◄─ dispatcher ◄═ requests ═══╪══   filter             (LCRC, Ack/Nak)
               └─► onx_cpl ═ completions ═══════════╪═► onx_ord arbiter
  msi, irq_intx ◄─ onx_msg ◄─ dispatcher            |  onx_err: error events and containment
  apb ─► onx_regs (APB, Type 1 headers)             |  onx_pm: ASPM, PM DLLPs, clock gates
                                                    |  always-on clock: L1.1/L1.2, CLKREQ#, PERST#, WAKE#
```

## Features

- Outbound MMIO reads and writes through eight translation windows to 32-bit and 64-bit PCIe addresses, and
  ECAM configuration as Type 0 and Type 1 requests by bus number.
- Each root port's Type 1 header with PM, PCI Express and L1 PM Substates capabilities on the root bus, and
  a proprietary APB block for windows, timers, containment, error logging with programmable severity, L1
  substates and LTR.
- The outbound tracker with 10-bit, 8-bit or 5-bit tags as the requester enables select, completion
  reassembly into in-order R beats, completion timeout and configuration retry status.
- Inbound DMA: writes and reads from endpoints on the AXI master in aligned bursts of up to 256 bytes, one
  write ID per port with an optional strict mode, completions split at MPS and the 64-byte RCB from a 16 KiB
  completion SRAM, zero-length read flushes, UR and CA completions, and IDO.
- MSI doorbells on the side port after the data they announce, and INTx virtual wires with the port swizzle.
- PCIe ordering in both directions with stamps, and flow control with InitFC, UpdateFC and infinite
  completion credits backed by preallocation.
- The data link layer with a pipelined 128-bit LCRC, replay buffer, Ack/Nak coalescing and DLLP CRC-16,
  model-checked with rumur together with L1 entry (`make model`). A TLP cut by a crossing restart is sent
  nullified (`phy_tx_nullify_o`, inverted LCRC) and its credits are returned. A nullified TLP from the
  endpoint (`phy_rx_nullify_i`) is dropped without a Nak, while a framing error still Naks.
- Containment from software, fatal errors, received ERR_FATAL and ERR_NONFATAL, surprise link down, the
  outbound stall timer and each domain reset, with every AXI request answered and the port held until
  software releases it. Link events reach the host without loss.
- ASPM L0s and L1, software-directed L1 and L2/L3 Ready, L1.1 and L1.2 through CLKREQ# with the LTR
  threshold and separate ASPM and PCI-PM enables, the L1.2 stay, T_POWER_ON and T_COMMONMODE on the
  always-on clock, PME, PME_Turn_Off behind every posted write queued before it, PME_TO_Ack with a timeout,
  WAKE#, and a clock gate on every link-clock unit of a port.
- Completions beyond what the port can hold for clearance (late completions after a timeout, repeated
  retry status) are dropped and logged as unexpected, and the request they belonged to ends by timeout.
- Clock gates on the host clock: the tracker of an idle port, the queues, completion delivery and
  dispatcher of a port whose link is in L1, and the AXI master, completion builder and MSI logic once every
  port's gate is closed. Every RAM is clocked only in the cycles it is written or read. Every clock gate and
  reset synchronizer takes `test_mode_i`.

## Build and test

| Command | What it does |
|---|---|
| `make ci` | The CI test command: `make lint elab coverage formal mutants` stage by stage, printing the time of each and stopping at the first that fails |
| `make lint`, `make elab` | Verilator -Wall and slang, and Yosys elaboration checks (no latch, loop, undriven or multiply driven net), on four builds that cover every parameter value, side by side |
| `make mutants` | Applies each planted fault in `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs its test, stopping at the test's first failing case. The unmutated runs share the builds of `make coverage`, and with ccache installed a mutant's build recompiles only the objects its change touched |
| `make formal` | The SymbiYosys proofs, side by side, each with its own time limit in its `.sby` file |
| `make test` | The unit and top-level tests without coverage |
| `make coverage` | The same tests with Verilator line, branch and cover-point coverage (`make test COVERAGE=1`), then `make coverage-report`, which merges the runs, takes out the functions listed with their reasons in `dv/cover/exclusions.tsv`, and fails under 90% of line or branch source lines or on a cover point never hit. CI runs it in place of `make test`, since it is the same tests with collection |
| `make model` | rumur model checks of the data link layer, outside CI |
| `make synth`, `make sta` | ASAP7 synthesis with the OpenROAD flow in `FLOW_HOME` and OpenSTA timing at the slow corner, outside CI |
| `make activity TEST="module [test]" [WINDOW=1]`, `make power ACTIVITY=file.saif` | A top-level test's switching activity as SAIF (with `WINDOW=1`, only between the test's window marks, as the difference of two identical runs stopped at each mark), and OpenSTA power of the synthesized netlist with it, outside CI |
| `make pnr [PIECE="name ..."]` | Layout of the block in pieces with the stock OpenROAD flow on ASAP7 from `syn/config.mk` and `syn/onx_top.sdc`, each piece checked by `syn/pnr_check.py` (every net routed, no DRC violation, no negative setup or hold slack at WC and BC, min and max delays on every port, a reason on every exception), outside CI. Pieces run side by side as the cores and memory allow, each into `build/pnr/name.log`, and the run fails if any piece fails. The pieces and sizes are listed in the test plan |
| `make gatesim` | Gate-level simulation of a reduced build (one port, 32 tags, a 2 KiB replay buffer and MPS 128, from `GATE_PARAMS`) in Icarus with the ASAP7 cell models, outside CI. The netlist is synthesized as by `make synth`, with the parameters passed as `SYNTH_PARAMS`, when it is missing from `BUILD/gatesim`. One test releases the resets from X and fails on any unknown control output. The other brings up port 0 and makes an MMIO write and reads to the endpoint model, failing on any unknown control output or read byte. It runs once from X, an expected failure (see Known issues), and once with the flops that have no reset starting at random values, as in the RTL tests |

The top-level suites run on the default build. Three more builds, with the default, take every parameter to
both ends of its range and its middle: one port with 32 tags, a 2 KiB replay buffer and MPS 128, three ports
with 64 tags, 16 KiB and MPS 256, and four ports with 256 tags, 8 KiB and MPS 256. Each runs MMIO cases, DMA
writes and reads, and error cases (completion timeouts, data link faults, unsupported requests and a poisoned
write). The four-port build also runs containment and INTx cases, and the 32-tag build the tag-width test.
The same four builds are linted and elaborated.

`.ci/run` installs ccache from Debian's packages when it is missing, creates a Python virtual environment
from `dv/requirements.txt` (cocotb 2.1.0, cocotbext-axi 0.1.28, cocotbext-apb 1.1.0, cocotbext-pcie 0.2.16)
and runs `make ci`. Verilator 5.052 with verilator_coverage, slang, Yosys with yosys-slang and SymbiYosys
with yices, bitwuzla and abc are expected on the path, and rumur (the Debian package) for `make model`.
Verilator builds split their C++ into pieces of 5,000 statements, and the top-level builds make public only
the ports and the gate enables that the tests read (`dv/top/onx_top_public.vlt`) in place of cocotb's
every-signal default, which together roughly halve the compile time. The four top-level models are built two
at a time before the tests start (`dv/top/build_top.py`), each compiling its split C++ in four groups, so no
test worker waits on another's build. The ports share one module in the simulator, as no port parameter
differs between them.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| 4-byte MMIO read latency added by the block, in 533 MHz cycles (host and link time) | at most 50 | 40 | `make test` (`dv/top` test_latency) |
| Inbound 256-byte writes, both ports, MPS 256, share of each link model's TLP capacity | at least 95% | 99.4% on each port, over a window of 200 writes | `make test` (`dv/top` test_perf, test_write_throughput) |
| 512-byte endpoint reads against 200-cycle memory, share of each link's transmit capacity | at least 90% | 95.4% with one port, 94.9% and 94.9% with both ports, 95.3% and 94.9% beside a port at x1 or stalled, each over a window of 200 completions | `make test` (`dv/top` test_perf, test_read_throughput and test_read_throughput_neighbour_slow) |
| Link-clock flops behind a closed gate in an L1.2 residency test | at least 95% | 97.2% of 21,886 flop bits (the flops of RAM arrays, on clocks of their own, are not counted) | `make test` (`dv/top` test_pm_residency) |
| Power in the L1.2 residency test against full traffic (OpenSTA report_power, slow corner) | at most 3% | 56.9 mW against 79.2 mW, 72% (missed, measured on an earlier netlist without the host-clock gates and with inbound writes alone as full traffic) | `make activity`, `make power` |
| Response bound after a containment trigger, worst case over the containment tests | at most 2,000 host cycles | 1,067 cycles, with 896 owed R beats and 896 owed W beats (the most the block accepts). The same-ID case waits for the other target first (see Known issues) | `make test` (`dv/top` test_contain) |
| Worst setup slack at the slow corner before placement: link clock, AXI clock, always-on clock | at least 0 | +367.7 ps (29 logic levels), +172.1 ps (33 levels), +13,775.2 ps, on the RTL before the release refusal | `make synth sta` |
| Cells and area of the default build | none | 1,120,394 cells, 182,020 µm² including the RAM macros | `make synth` |
| Layout pieces routed with no DRC violation and no negative slack at WC and BC | every piece | 26 of 33 pieces close (figures in the test plan). `ord_ib_queue`, `ord_ob_queue`, `tag_cpl` and `tag_ram` stop in clock tree synthesis at the flow's hold buffer limit with -362.4, -267.3, -41.1 and -277.1 ps left, and `axi_slv_track` misses WC setup by 106.7 ps (missed), and `cpl_port` and `tag_rbeat` did not finish | `make pnr` |
| Line and branch coverage of the RTL (source lines whose points are all covered), and test plan cover points | at least 90% each, every cover point hit | 99.6% of line source lines and 98.7% of branch source lines (99.6% and 99.0% of points), 15 of 15 cover points, over the coverage stage of the two-core CI run below (295 cases passed, 1 expected failure) | `make coverage` |
| Model checks | finish within 5 minutes with no error | message model 4,036,168 states in 137 s, pipeline model with one nullified TLP 346,235 states in 66 s (two checker threads), not rerun on the current RTL | `make model` |
| Formal proofs | none | 8 of 8 pass: FIFO order and progress, transmit credit, outbound order and the L1 entry rule unbounded; tag slot ownership bounded at 12 cycles, asynchronous FIFO at 40 global steps, containment answer at 22 cycles and data link delivery at 20 cycles | `make formal` |
| Mutants (deliberate test bugs in `dv/mutants/mutants.tsv`) | every one killed, proved equivalent or waived (at most two) | 42 rows: 30 killed in one `make mutants` of the two-core CI run below, 4 proved equivalent with eqy (M19, M25, M34 and M40, with `MUTANT_EQY=1`, on the current RTL of their modules), M13 and M27 waived, and the lines of M07, M11, M14, M22, M28 and M36 rewritten by later changes (36 live rows) | `make mutants` |
| `.ci/run` from a clean clone with an empty HOME on two cores (`taskset -c 0,1 bash .ci/run`) | at most 60 minutes | 79.0 minutes on the current RTL, beside four to six layouts on the other cores: setup 19 s, lint 31 s, elab 172 s, coverage 3,758 s, formal 220 s, mutants 542 s. On an otherwise idle machine it took 48.5 minutes at the previous RTL, which differs only in the ASAP7 RAM macro wrappers that a single unit test builds | `make ci` |

The activity of the power figures now comes from each test's own steady window (`make activity WINDOW=1`):
20 µs of L1.2 residency in `tb_pm_residency`, and 10 µs of `tb_power` test_full_traffic, which runs inbound
writes, reads and MSI with outbound MMIO writes and reads on both ports at once and keeps each link direction
at least 80% busy (94% to 95% measured). Both windows were recorded, but `make power` was not run on the
new netlist, so the power figure above is still the earlier one. The model checks ran with two checker threads
(`MODEL_THREADS=2 make model`) on a shared machine.

## Known issues

One case of `make test` is kept as an expected failure, the Verilator twin `pm_free` of the link power
manager proof (see the first weakness below).

Targets and features not met or not built:

- L1 residency power is 72% of the full-traffic figure against a target of at most 3%, after two attempts
  (figures above, measured on a netlist without the host-clock gates). Of the 56.9 mW, 24.0 mW is leakage,
  21.9 mW of it in the ASAP7 RAM macro models, which have no power-down or retention mode. That alone is 30%
  of the full-traffic figure, so the target cannot be met without powering the RAMs down. The third
  measurement, on a netlist with the host-clock gates and over the activity windows described above, was
  not made, because `make power` was not run on the new netlist, so there is no breakdown by macro and cell
  leakage, internal, switching and clock-network power either.
- `make pnr` fails. `ord_ib_queue`, `ord_ob_queue`, `tag_cpl` and `tag_ram` stop in clock tree synthesis,
  where hold repair reaches the flow's buffer limit with -362.4, -267.3, -41.1 and -277.1 ps left at the pins
  of their RAM macros. Their inputs feed RAM pins with no register between, and a piece launches its inputs at
  the ideal clock edge plus 5% of the period while its RAMs are clocked through the piece's own tree, about
  200 ps deep at the fast corner (the test plan gives the measured need). Two attempts were made on the
  queues: a clock gate per macro in place of one per row of macros, which took up to 200 ps off the macros'
  clock but left the queues at -362.4 and -267.3 ps (-322.1 and -290.3 ps before), and clock trees built with
  level balancing, larger sink clusters or no clustering, which left the need the same. Registering the queue
  inputs was not tried: in `ord_ib_queue` the flops that input ports feed today already need 142 ps of hold
  delay on average, and registers on its 929 input bits would need the same. Referencing the inputs' minimum
  delay to the piece's own clock tree would ease the port delay and was not done. `axi_slv_track` routes with
  no DRC violation but misses WC setup by 106.7 ps on a path from an input to an output (`check_id_i` to
  `blocked_o`), a lookup of its 256-entry ID table that the 30% input and 30% output budgets leave 40% of the
  period for. The path was not traced in the full build's timing, and no register was added to close the
  piece. `cpl_port` was still in detailed routing when these figures were taken, after a first run that
  the machine stopped for memory with three pieces routing at once, and the detailed routing of `tag_rbeat`
  was stopped for memory twice, so neither layout is known.
- Layouts not run again after the last change: `dll_tx` was laid out before the clock gate per macro and holds
  two macros. `pm`, `fc`, `ord_rx_filter`, `ord_ob_arb`, `err`, `ord_ib_dispatch`, `axi_mst` and `regs` hold
  no macro, and their RTL has not changed since their layouts. The pieces laid out before the SDC gained its
  cross-clock endpoint and synchronizer input checks (`dll_tx`, `fc`, `ord_rx_filter`, `ord_ob_arb` and
  `regs`) were read again with the SDC of that time in OpenSTA on their synthesized netlists, without error.
- No piece holds the glue of the three units laid out by submodule (the beat routing registers of `onx_cpl`,
  the wiring and idle flag of `onx_tag`, and the skid buffers, owed-beat counters and accept flags of
  `onx_axi_slv`) or the port and top levels, which only `make synth` and `make sta` cover. Paths between
  submodules are timed in no layout, only against the 30% port budgets of each piece.
- The slack figures above are before placement, from `make synth sta` on the RTL before the release
  refusal, which adds a gate or two per port between the containment state and the AXI slave. The worst
  AXI-clock path is 33 levels from the tracker's timeout scan into the slot table's release fields, and the
  worst link-clock path 29 levels from the link power state into a read gate of the completion data RAM.
  `make sta` was not run on the current netlist. `make synth` of the current RTL took 157 minutes beside
  the layouts, 110 in Yosys and 44 while the flow read the SDC, whose crossing checks walk the netlist and
  passed on the full build (312 synchronizers, 12 configuration and 2 word crossings and 10 two-clock RAMs
  built from flops bounded). The unbuffered reset nets show slew violations before placement.
- A unit laid out alone launches its inputs 5% of a period after the ideal clock edge, while its
  capturing flops sit behind the unit's own propagated tree, so most of the hold repair on its inputs is
  skew that the top's shared tree does not have. `err` needs over 3,300 hold buffers for it and is repaired
  to no hold margin, where the other pieces keep 20 ps, and so is `msg`, which stopped at the flow's
  buffer limit of 360 hold buffers with the margin. Its first layout stopped at the flow's buffer limit
  with the margin, and its second failed BC hold by 6.8 ps on a path into a synchronizer, which the SDC now
  leaves without a hold check. The pieces closed before that change were checked with the hold check on
  those paths.
- From X, the MMIO test on the gate-level netlist is kept as an expected failure of `make gatesim`. The
  AXI slave's decode stages and the RAM macro wrappers' read flag, which let X reach the posted-write
  reservation counter, are now reset, but the reduced build was not synthesized again from the current RTL,
  so the test has not been run on such a netlist.
- The tag slot-table proof is bounded at 12 cycles. k-induction with the harness's list invariants did not
  close with smtbmc (yices, boolector, bitwuzla) or abc pdr within 10 to 16 minutes each, so those
  invariants are checked only in the simulation twin. The asynchronous FIFO proof is bounded at 40 steps of
  the global clock and reaches neither a full FIFO nor a pointer wrap, and leaves out a reset of one side.
  The containment answer proof is bounded at 22 cycles with the trigger by cycle 8, at most two reads and
  two writes open, and storage that starts at zero. The data link delivery proof is bounded at 20 cycles
  from reset, where no replayed TLP reaches the receiver, so replays and the progress bound are checked only
  by its Verilator twin (200,000 cycles). It starts unreset registers and RAM at zero and flips only LCRC
  bits, so payload corruption is not covered.
- The rumur pipeline model allows one nullified TLP per run and the message model none, because larger runs
  do not finish within 5 minutes. Neither was rerun on the current RTL.
- The extended capabilities that a 16 GT/s port carries (Secondary PCI Express, Physical Layer 16.0 GT/s,
  Lane Margining, Data Link Feature) and the Link Status 2 equalization bits are not implemented, because
  the physical-layer model has no equalization.
- L2/L3 Ready is left only when the link goes down.

Weaknesses found by tests, proofs or reasoning:

- `onx_pm_link` enters L1 when the PHY reports entry in the same cycle that a TLP becomes unacknowledged or
  an Ack becomes owed, which its own check `pm_l1_only_quiet` does not allow. A partner in the L1 handshake
  sends no TLP, so this needs a non-compliant partner. The `pm` proof holds with the drop rule exempted once
  the PHY has reported entry, and the twin `pm_free` is kept as an expected failure.
- The PME_Turn_Off record is taken when the link side offers the message, so a request made in L1 also
  waits for the writes accepted before the link has left L1, and every earlier write is in the record only
  because its burst pointer leaves the host side at least three host cycles before the request does. The
  top-level test of the message after a Nak became owed reaches the fault it covers through the depth of
  the data link layer's transmit queue, which the specification does not give, so it tries 0 to 3 queued
  reads. The stream test takes its bound from the writes whose B came before the APB write, which is
  stricter than the specification when a write is accepted while the request crosses to the link side.
- Completion clearance holds 512 entries. A completion that is not yet clear when they are full is dropped
  and logged as unexpected, and its request ends by timeout. Intake waits once 16,384 completions are taken
  ahead of their clearance, so a longer flood behind a held posted write ends in a receiver overflow and
  containment. Completions that arrive just after the held write retires, before the waiting list drains,
  can still be dropped, because the host side learns of the clearance a few cycles late.
- The inbound unit testbench's default build uses a 12-bit clearance count and 256 waiting entries, not the
  shipped 16 bits and 512.
- Two TLPs of one class start at least three cycles apart, because the transmit commit is registered in
  `onx_fc`. The measured throughput does not change.
- Root Status keeps one pending PME. A third PM_PME that arrives before software clears PME Status replaces
  the pending requester ID, so the second is lost from the register.
- The containment bound is met only from the later of the trigger and the last response owed by the same
  AXI ID to another target, because AXI keeps same-ID responses in order.
- Credits freed while the link is in L1 are returned only after the next exit, as the specification says,
  so an endpoint that waits for them must leave L1 itself.
- Every TLP is followed by one idle link cycle, which caps a stream of 512-byte completions near 97% of the
  link.
- The rule that an Ack, Nak or UpdateFC that becomes owed during the L1 handshake makes the port drop its
  request and start again is tested at the top for UpdateFC only (test_l1_request_restarts_when_dllp_owed),
  because the endpoint sends no TLP once it has asked for L1. The `pm` proof covers all three.
- The reuse of a nullified TLP's sequence number by the next TLP is checked only in the data link layer's
  unit tests and the rumur pipeline model, because the host reset that cuts a TLP at the top level also
  contains the port.
- Memory Space Enable and the memory base and limit registers do not gate MMIO forwarding (the windows
  decide), D3hot has no effect on forwarding, and the port's own errors never reach Root Error Status.
- The IDO check compares a read against every unretired posted TLP of the port, including messages.
- Relaxed-ordering completions can pass only the eight posted bursts that the outbound arbiter tracks.
- The SDC counts the crossing wrappers in the hierarchy file that the flow's synthesis writes
  (`1_1_yosys_canonicalize.rtlil`) and relies on synthesis naming each wrapper's module after its instance,
  so `make sta` and `make power` need that file beside the netlist. The idle-gap tests find the host clock
  gates by instance name, so renaming them makes those tests fail at start.
- The host-clock gates of a port close only while its link is in L1, because the link side fills and
  drains the port's queues, and the shared gate only while every port's gate is closed. An idle port in L0
  keeps its host units clocked.
- The inbound reference models take the MSI range and Bus Master Enable in force at a TLP's first beat,
  stricter than the specification, which lets a TLP in flight at the change see either value. The
  top-level case of that rule saw only the new range in use, so its other outcome is not reached.
- The scoreboard's rule that posted writes queued at a link-down are discarded is used by the port-off
  case alone. Other link-down tests check containment's discard through their own expectations.
- The AXI memory model sleeps while it has nothing pending and counts the skipped host cycles from the
  time, so it assumes a host clock of steady period, as every bench drives it.
- The receive credit counters do not count a credit consumed in the cycle of a flush. The receive filter
  never consumes during a crossing restart, so it does not happen today.
- Mutants M13 and M27 are waived as equivalent by argument without a proof, and M27's line has since been
  rewritten. The eqy proofs of M19, M25, M34 and M40 take 12 s to 3 minutes each, so `make mutants` does
  not rerun them unless `MUTANT_EQY=1`, and without it a row whose line is gone, as M28's now is, is still
  reported as equivalent.
- A request accepted after a containment release waits at the outbound queue inputs until the link side
  has answered the containment and the discard of what the containment left there has ended, and at least
  8 host cycles after that answer, in which the discard flag crosses back through a synchronizer of the
  same depth. A held write stops later writes to every port in the AXI slave's shared posted stage until
  the hold ends. With a queue full of sparse writes behind withheld credits, the hold lasted 1,060 host
  cycles after the data link was active again and held port 1's writes for up to 1,017 cycles
  (`tb_release_link_disable`). The specification gives no bound for this wait.
- After a release the port refuses until the host has seen its data link go down and become active again.
  A containment always takes the data link down, so it is always seen, but should the status crossing miss
  it the refusal ends only with the hold. No test makes the crossing miss it.
- The reference model has no notion of a port that refuses after a release, so the release cases with a
  dead or returning link (`tb_release_dead_link`, `tb_release_sweep`, `tb_release_link_disable`) check
  their responses against their own rules from the specification rather than the scoreboard.
- The AXI slave decodes one AW at a time before it accepts it, so the AW channel takes at most one AW every
  six host cycles. An AW that waits for posted space or a configuration write slot holds every AW behind
  it on the channel, to any port. With `STALL_LIMIT` 0 and an endpoint that never returns credits, AWs to
  every port stop until software contains that port. A write held for its ID is parked only when it has at
  most four beats or goes to the error responder and no other write is parked. A longer one, or a second
  contested AW, waits on the channel for its ID's responses, and the AWs behind it wait with it.
- Completions are held at the outbound queue input while the discard outlasts its cause. The hold reaches
  the host side before the completion of any read taken after the data link became active only because
  such a read crosses the inbound queue first, through synchronizers of the same depth. No assertion checks
  this. After a data link restart without containment, completions of reads taken before it that are built
  while the discard lasts are now held and sent on the new link, where before they were discarded. Telling
  them apart would need a flush at a link down without containment.
- The outbound queue accepts a withdrawn offer on its inputs, because it does not see containment. The rule
  that an offer is withdrawn only while the port refuses or the queue restarts is checked in the AXI slave
  and the tracker that make the offers.
- The inbound discard after a containment ends on a restart that the link side marks as owed at each
  containment it sees. That the mark is paid only by a real link down rests on the link side keeping the
  data link inactive until the PHY has dropped and retrained, which no proof covers. A second containment
  while the link is still down from the first is tested in the inbound unit bench only.
- The release cases check less than the specification allows in places. The case of a containment cleared
  one host cycle after its trigger cannot tell the scoreboard the cycle the trigger sets `CONTAIN_STATUS`,
  so its final inbound check tolerates missing writes and the case checks the writes itself. It meets the
  clock phase that the old crossing missed by aiming at it from `irq_err_o`, and fails if 40 aimed points
  do not meet it. The case of a trigger during the hand-over of a write's payload reaches its fault only
  with B 4 host cycles after the last W (with B after 30 the older write's owed B keeps the order), and
  sees the early credit return only through the design's assertion. The inbound model pairs a request
  received before a trigger only with bursts and completions begun within 200 ns of the trigger, a bound
  the specification does not give, and takes an error beat given after a trigger as the containment's
  response, exempt from the rule that read data waits for the B of earlier writes. It does not report a
  write from before a trigger whose bursts were issued but never got a B, because a host reset may lose
  that B.
- The case of a link down soon after link up (`test_link_down_while_link_down`) cannot see the port's
  data link state. From 7 link cycles after link up until the endpoint model's data link is active, it
  accepts a containment or none.
- The SDC's checks of cross-clock endpoints and synchronizer inputs ran on the pieces of `make pnr`, where
  `pm` and `err` contain crossings, and on the netlist of the full build (`make synth sta`), all without
  error. The skew test of the always-on crossing (`dv/unit/pm` test_aon_crossing_skew) makes two
  synchronized bits resolve a cycle apart, but cannot make the combinational glitch that the SDC check now
  excludes.
- Two top-level cases reach their fault only with a physical-layer model set up for them: the release with
  B owed (`test_release_while_b_owed`) needs an endpoint that repeats its InitFC every 2,000 link cycles,
  and the read after a release (`test_read_after_release_while_discarding`) a link that trains in 24 link
  cycles.
