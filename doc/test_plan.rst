Test plan
=========

Onyx-RC is verified in simulation with cocotb on Verilator, in two layers. Unit benches drive one block at
its own ports, and top-level tests drive ``onx_top`` at the ports the Onyx-RC interface specification
defines. Every expected value comes from a reference model written from that specification, or from an
independent implementation: cocotbext-pcie for TLP and DLLP encoding, the endpoint function and the Type 1
header, and cocotbext-axi for the AXI managers and memories. No expected value is read from the design. The
RTL carries concurrent assertions on its handshakes, FIFOs and invariants, and every simulation runs with
them enabled (Verilator ``--assert``).

A test names its cases as ``suite`` test name, where a suite is a folder of ``dv/unit``, or ``ord_ob`` and
``ord_ib`` for the two benches of its ordering folder, or the top-level pytest file in ``dv/top``.
``make test`` runs every suite. A failing case that is kept in the suite is marked as an expected failure
with its reason and listed under known issues in the README.

Reference models
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - What it checks
   * - Transaction-level model and scoreboard (``ref_model``, ``scoreboard``)
     - Replays every handshake on ``s_axi`` and ``apb``, and every TLP on the packet interfaces, in time
       order. It predicts the address decode, the split of bursts into TLPs and their headers, the AXI
       response and read data of every request, the APB register values, the root port configuration
       space, the outbound ordering rules and the tag rules (width, range, outstanding limit, slot order
       after reset, generations, the hold after a timeout). A request never answered, answered twice or
       answered differently is an error.
   * - Inbound model (``ref_inbound``)
     - Replays the TLPs each port accepted and predicts the bursts on ``m_axi`` (size, alignment, IDs,
       ``AxCACHE``, strobes), the completions the port must return (split at Max_Payload_Size and the
       64-byte RCB, byte count, lower address, status), MSI writes on the side port, ``irq_intx_o`` and the
       inbound ordering and retirement rules.
   * - Containment model (``ref_contain``)
     - Extends the scoreboard with the containment rules: the reasons each trigger sets, the responses a
       contained port gives and the 2,000-cycle bound from each trigger to the last owed response. Each
       test records the bound it measured.
   * - Power model (``ref_pm``)
     - LTR threshold decisions, the choice between L1.1 and L1.2 and the PME and wake status the registers
       must show.
   * - Physical-layer and endpoint model (``phy``, ``axi_mem``)
     - One PHY per port with its own data link layer and a cocotbext-pcie endpoint behind it. It checks the
       framing rules, the LCRC and DLLP CRC of every packet, sequence numbers (no gap, a replay equal to the
       first copy), the nullified TLP rules, flow control credits against the endpoint's advertisement,
       10-bit tags, and that nothing is sent in L1. It can drop, corrupt, duplicate, delay and nullify
       packets in either direction. When ``phy_link_disable_o`` rises it lets a TLP on the wire finish,
       for at most 64 link cycles, before it takes the link down, as an LTSSM leaves L0 only between
       packets. ``axi_mem`` is the host memory on ``m_axi`` (latency, jitter,
       reordering across IDs, error responses) and the MSI receiver.
   * - Unit models (``dma_model``, ``ord_model``, ``dispatch_model``, ``axi_slv_ref``, ``regs_map``,
       ``lcrc_ref``)
     - Block-level predictions for the unit benches, each written from the same specification sections.

The reference models have their own tests in the ``ref`` and ``phy`` suites, which check the models against
hand-built traffic, cocotbext-pcie's packing and the CRC check values.

Unit suites
-----------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Suite
     - Covers
   * - ``lib``
     - RAMs against a model, FIFOs and the skid buffer, synchronizers and clock gate, and the crossing FIFO
       with either side reset in mid-traffic.
   * - ``dll``
     - Sequence numbers, Ack and Nak, replay and the replay timer, replay rollover, a sequence-number wrap
       during replay, DLLP priority, link down, nullified TLPs and aborted TLPs, at ``REPLAY_BYTES`` 2, 8
       and 16 KiB.
   * - ``fc``
     - InitFC and UpdateFC, transmit gating, credits returned equal to credits consumed, protocol errors and
       the refund of a nullified TLP's credits.
   * - ``ord_ob``, ``ord_ib``
     - Outbound split, stamps and arbitration with credits withheld, the stall timer and containment,
       completions offered while the outbound discard outlasts its cause and a completion cut by a flush;
       receive classification, overflow, inbound ordering, each domain reset with a packet cut, and a
       second containment while the link is still down from the first.
   * - ``tag``
     - The tracker at 32 and 256 tags: random traffic at each tag width, width changes, timeouts and the
       race of a completion against its timeout, late completions to a reissued slot, CRS, containment,
       whole R bursts and reset in mid-traffic.
   * - ``axi_slv``
     - Windows and ECAM decode, read and write splitting, burst types, sparse strobes, reservation and owed
       beat limits, AWs that wait on the channel for posted space or configuration write slots, writes
       held for their ID (short, long, error, configuration, a second one, and one whose port starts
       refusing) with random traffic of four IDs, same-ID ordering and containment responses, at one and
       four ports.
   * - ``dma``, ``dispatch``
     - Inbound bursts and completions at each Max_Payload_Size, RCB splits with read data returned out of
       order, strict write mode, padding of an aborted burst, zero-length reads, UR and CA, and a write
       dropped by a flush while its payload still arrives, which must not complete before the payload is
       read; dispatch of inbound requests, MSI, IDO, Bus Master Enable and messages.
   * - ``err``
     - Error records and containment triggers, severity, event bursts without loss, both resets under
       traffic, the response bound past a waiting burst, and a containment of one host cycle, which must
       reach the link side at every clock phase.
   * - ``pm``
     - L0s, ASPM L1 accept and reject, software-directed L1, a Nak during an L1 request, the entry timeout
       when every PM_Request_Ack is lost, L1 substates and CLKREQ#, PME_Turn_Off, wake and an always-on
       reset in L1.2.
   * - ``regs``
     - The APB map, configuration space and error registers against the register map, at three builds, and
       PME Status and PME Pending when a PM_PME arrives around the software clear.
   * - ``phy``, ``ref``
     - The reference models themselves, including EDB framing of nullified TLPs.

Top-level suites
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Suite
     - Covers
   * - ``test_top``
     - MMIO reads and writes through every window size, sparse strobes, same-ID ordering, backpressure and
       error responses; configuration requests and CRS; registers; the MMIO read latency; completion
       timeout and late completions; data link faults and a sequence-number wrap during replay; tag
       widths; a nullified TLP after a host reset; random traffic with two seeds; and the build matrix
       below.
   * - ``test_regs_top``
     - Every APB register and configuration space field against the model and against cocotbext-pcie's
       Type 1 header, and INTx with the port swizzle.
   * - ``test_dma_top``
     - Inbound writes and reads of every size and alignment, out-of-order memory, zero-length reads, UR
       and CA, tags and attributes, ordering against MMIO and interrupts, credits, a link reset during
       writes, random traffic and the throughput targets.
   * - ``test_contain``
     - Each containment trigger with the response bound, each domain reset alone in mid-traffic, fault
       floods, four busy ports with one contained, and the containment of one port while a write to the
       other waits for posted space or a write waits for its ID, with the W channel watched for a wait.
   * - ``test_pm_top``, ``test_pm_gate``, ``test_pm_residency``
     - ASPM and software-directed L1, L1 substates with LTR, PME_Turn_Off, wake, traffic that starts after
       long idle gaps, and the share of gated flops in L1.2.
   * - ``test_concurrency``
     - Requests that meet on one setting or resource: a window, ECAM and Max_Read_Request_Size changed
       right before a request, a completion that reaches the port around a containment trigger, a release
       of containment while error responses are still owed, writes that run into the MSI range,
       WAKE_ENABLE set while WAKE# is asserted, a containment trigger swept across a clear of
       ``CONTAIN_STATUS``, a PM_PME and the end of a retrain swept across the clear of their status bits,
       a port switched off by ``PORT_CTRL.ENABLE``, Link Disable or Secondary Bus Reset with reads owed
       and writes queued, the MSI range and Bus Master Enable changed under a stream of inbound TLPs, and
       retrain requests from software and a replay rollover merged into one.
   * - ``test_release_top``
     - A release of containment that reaches the port before the PHY has taken the link down, inbound
       writes waiting for B or WREADY across a trigger and a quick release, with the posted credits after
       the restart, a release while the endpoint finishes flow control initialisation first, host resets
       while a TLP crawls onto a slow PHY or at random moments of traffic, the link down after L2/L3
       Ready, which logs no error, a containment cleared one host cycle after a link-side trigger, swept
       across the clock phases, a trigger swept across the hand-over of an inbound write's payload to
       ``m_axi``, endpoint reads sent as soon as the data link returns after a release or a link
       restart, alone and beside traffic, whose completions must all arrive in address order, and MMIO
       and configuration requests taken around a release 3 to 32 host cycles after the trigger, with a
       link that never trains again or trains after up to 4 µs and traffic to port 1 beside them, on the
       default and the one-port build.
   * - ``test_rules_top``
     - A configuration write entering between the TLPs of a multi-TLP read, window bases with bits below
       ``SIZE`` set, received messages that the table does not name, a read after a release while the
       outbound discard lasts, a containment while reads wait for non-posted credits, a link reset in
       write traffic on four ports, ``STALL_LIMIT`` lowered below a head's wait, and completions with IDO
       against IDO Completion Enable.
   * - ``test_smoke``, ``test_dma_smoke``
     - Bring-up, one MMIO read and one DMA write and read.
   * - ``test_cover`` (in ``dv/cover``)
     - A completion timeout on one port while four AXI IDs stream posted writes to the other, for the
       cover point of that name.

Builds
------

The parameters each take the values of the Onyx-RC interface specification, section Parameters, at both
ends of their ranges and in the middle. Four builds cover them, and ``make lint elab`` lints and
elaborates the same four.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 12 12 34

   * - Build
     - ``NUM_PORTS``
     - ``NUM_TAGS``
     - ``REPLAY_BYTES``
     - ``MAX_PAYLOAD_BYTES``
     - Top-level tests
   * - default
     - 2
     - 256
     - 8192
     - 512
     - Every top-level test
   * - ``ports1_tags32_mps128``
     - 1
     - 32
     - 2048
     - 128
     - Build cases, test_tags
   * - ``ports3_tags64_mps256``
     - 3
     - 64
     - 16384
     - 256
     - Build cases
   * - ``ports4_mps256``
     - 4
     - 256
     - 8192
     - 256
     - Build cases, test_four_ports in ``test_regs_top`` and ``test_contain``

The build cases (``test_top`` test_builds) run on each non-default build: MMIO (tb_mmio test_window_sizes,
test_large_reads, test_many_outstanding), DMA writes and reads checked by the inbound model (tb_dma
test_mps_capped), and errors (tb_timeout test_timeout_read and test_late_completion_reissued_slot, tb_dll
test_dll_faults, tb_dma test_unsupported_requests, which logs unsupported requests and a poisoned write).
They were chosen because each exercises a parameter directly (port count in the decode and the read ID split,
tag count in the tracker and timeouts, replay size under data link faults, payload size in the split of MMIO
writes and DMA completions) and each takes seconds of simulation, because the whole test run should stay near
15 minutes on eight cores. The tag-width test also runs at 32 tags, where 5-bit tags use every slot.
Containment and INTx run at four ports because they depend on the port count in the bound and in the swizzle,
and the configuration header is checked there against cocotbext-pcie. The remaining suites run on the default
build only.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Tests
   * - Sequence-number wrap during replay
     - ``test_top`` test_dll (tb_dll test_seq_wrap_replay, where two Naks leave an unacknowledged range
       across 4095 to 0), ``dll`` test_seq_wrap_replay, ``phy`` test_loopback_faults_and_sequence_wrap
   * - A completion one cycle after its timeout, with the tag reissued
     - ``test_top`` test_timeout (tb_timeout test_late_completion_reissued_slot and test_timeout_race,
       which steps the completion across the timeout one host cycle at a time), ``tag``
       test_late_completion and test_timeout_race
   * - A Nak while an L1 request is outstanding
     - ``test_pm_top`` test_pm (tb_pm_aspm test_nak_during_pcipm_l1_request and
       test_nak_during_aspm_l1_request, seeds 1 and 2), ``pm`` test_nak_during_l1_request, and the rumur
       model of the data link layer with L1 entry (``make model``, outside CI)
   * - Link down with an AXI write's W beats half accepted
     - ``test_contain`` test_contain (tb_contain test_link_down_w_half_starved), ``axi_slv``
       test_contain_write
   * - RCB-split completions whose AXI read data returns out of order
     - ``test_dma_top`` test_dma (tb_dma test_read_out_of_order, which fails unless the memory returned
       reads out of order), ``dma`` test_rcb_split_out_of_order
   * - A TLP cut by a host reset alone
     - ``test_top`` test_nullify (tb_nullify test_host_reset_nullifies_cut_tlp), ``dll``
       test_nullify_replay, ``fc`` test_tx_nullify_refund, ``phy`` test_nullified_framing and
       test_nullified_discarded_silently. At the top level the host reset also contains the port, so the
       link goes down right after the nullified TLP and the reuse of its sequence number by the next TLP
       is checked only in the ``dll`` suite and the rumur pipeline model (``make model``, outside CI).

Power management
----------------

The power-management cases run in ``test_pm_top`` (modules tb_pm_aspm, tb_pm_l1ss and tb_pm_events),
``test_pm_gate`` (module tb_pm_gate) and ``test_pm_residency`` on the default build. Their expected values
come from the power model and the physical-layer model.

The tb_pm_gate cases are aimed at the clock gates of idle units. Before each request a port is left
without traffic for 40 to 4,000 host cycles, or in ASPM L1 or L1.2 for 1 to 20 microseconds, so every
gate has closed when the traffic starts. test_gate_close_race instead starts requests in the first 60 host
cycles of L1, while the gates are closing. Data and order are checked by the transaction-level model, the
inbound model and the scoreboard. Each case ends with nothing outstanding on either AXI interface or at
either endpoint, every port reporting outbound idle in ``PORT_STATUS``, every posted write delivered
exactly once, every received TLP matched by exactly its AXI bursts or MSI write, every credit the
endpoints used returned, and ``ERR_STATUS`` holding only the errors the case caused. Each case also samples
each port's host-clock gate at the end of its idle gaps and L1 stays and fails unless the gate was seen
closed at least once.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case
     - Test
   * - A Nak while an ASPM L1 request is outstanding
     - tb_pm_aspm test_nak_during_aspm_l1_request, seeds 1 and 2
   * - The same with software-directed L1 (PM_Enter_L1)
     - tb_pm_aspm test_nak_during_pcipm_l1_request, seeds 1 and 2
   * - L0s entry and exit under sparse traffic
     - tb_pm_aspm test_l0s_sparse_traffic
   * - ASPM L1 accepted, with exits by CLKREQ# and MMIO
     - tb_pm_aspm test_aspm_l1_accepted
   * - ASPM L1 rejected (disabled, TLP waiting, TLP unacknowledged)
     - tb_pm_aspm test_aspm_l1_rejected, test_aspm_l1_rejected_tlp_waiting, test_nak_during_aspm_l1_request
   * - A PM_Request_Ack that reaches the endpoint late, and its withdrawal at L1 entry
     - tb_pm_aspm test_aspm_l1_request_ack_late
   * - Credits freed during and after the L1 handshake
     - tb_pm_aspm test_aspm_l1_credits_freed_late
   * - An UpdateFC that becomes owed during the L1 handshake drops the request and restarts the wait
     - tb_pm_aspm test_l1_request_restarts_when_dllp_owed
   * - L1.2 entry with LTR absent, below and above the threshold and with the requirement bit clear (review
       row S6)
     - tb_pm_l1ss test_pcipm_l12_ltr, test_aspm_l1ss_ltr
   * - Substate enables by entry mode
     - tb_pm_l1ss test_substate_enables_by_entry
   * - L1.2 exit by CLKREQ#, outbound MMIO and inbound DMA, with nothing lost or duplicated
     - tb_pm_l1ss test_l12_exits
   * - PME_Turn_Off with PME_TO_Ack behind queued DMA writes (review row S4)
     - tb_pm_events test_pme_turn_off_behind_dma
   * - PM_Enter_L23 conditions
     - tb_pm_events test_enter_l23_conditions
   * - WAKE# with the link down
     - tb_pm_events test_wake_link_down
   * - A reset of the always-on domain alone with a port in L1.2
     - tb_pm_events test_aon_reset_in_l12
   * - MMIO writes and reads and configuration reads, alone and in bursts, to a port idle in L0, L1 or
       L1.2 while the other port streams MMIO traffic
     - tb_pm_gate test_outbound_after_idle
   * - DMA writes and reads, MSI, INTx, PM_PME and LTR from an endpoint idle in L0, or sent by an endpoint
       that leaves ASPM L1 or L1.2 for them
     - tb_pm_gate test_inbound_after_idle
   * - Traffic from either side on one port while every port is idle in L1 or L1.2, so the gate of the
       host units the ports share is closed too
     - tb_pm_gate test_all_ports_idle
   * - An MMIO read completed 2,000 to 10,000 link cycles late, in pieces, with the link in L0, L1 or L1.2
       meanwhile, and a completion timeout on a port idle in L0 or L1.2 followed by the late completion
     - tb_pm_gate test_late_completion
   * - Host requests that reach a port within a random skew of the endpoint waking the link from L0, L1
       or L1.2
     - tb_pm_gate test_wake_race, seeds 1 to 3
   * - Host requests and endpoint requests 0 to 60 host cycles after L1 entry, across the cycles in which
       the gates close
     - tb_pm_gate test_gate_close_race
   * - Software and surprise link down containment of a port idle in L0 or L1.2, then release and traffic
       both ways
     - tb_pm_gate test_contain_idle
   * - A host reset alone with one port idle in L1.2 and the other in L1
     - tb_pm_gate test_host_reset_in_l1
   * - Share of link-clock flops behind a closed gate in L1.2
     - test_pm_residency
   * - Guard time after PM_Active_State_Nak, and a Nak during the PM_Request_Ack sequence (message model
       counterexamples)
     - tb_pm_aspm test_nak_during_aspm_l1_request
   * - L1 never entered with a TLP unacknowledged, or an Ack, Nak or UpdateFC owed
     - The physical-layer model at every PM_Request_Ack and L1 entry of the tests above

Invariants
----------

The checkers below run in every top-level test, so every test covers them. The tests named are the ones
aimed at each.

.. list-table::
   :header-rows: 1
   :widths: 35 25 40

   * - Invariant
     - Checked by
     - Aimed at by
   * - Every AXI request is answered exactly once, with the response and data the specification gives
     - Scoreboard
     - ``test_top`` test_mmio and test_random
   * - Every AXI request to a contained port is answered within 2,000 host cycles of the trigger
     - Containment model
     - ``test_contain`` (every case records its bound)
   * - Outbound ordering: no TLP of a write leaves before its B, no non-posted request passes an earlier one
       or a write whose B was given
     - Scoreboard
     - ``test_top`` test_mmio (test_same_id_ordering), ``test_dma_top`` test_dma (test_read_after_write)
   * - Inbound ordering and retirement, completions split at MPS and RCB
     - Inbound model
     - ``test_dma_top`` test_dma and test_dma_random
   * - A tag is never reused while outstanding, fits the width the enables select, no more requests are
       outstanding than the width allows, and a completion matches only the request whose whole tag it
       echoes
     - Scoreboard tag tracker, PHY model (Tag[9:8])
     - ``test_top`` test_tags, test_mmio (test_many_outstanding), test_timeout
   * - The block never sends a TLP without the partner's credits, and returns every credit it consumed
     - PHY model, and the end of every DMA test
     - ``test_dma_top`` test_dma (test_posted_credits_filled), ``test_contain`` test_fault
   * - Sequence numbers have no gap, a replay equals its first copy, every LCRC and CRC is correct and a
       nullified TLP carries the inverted LCRC
     - PHY model
     - ``test_top`` test_dll and test_nullify
   * - No port of a domain accepts or offers a transfer while the domain is in reset
     - tb_reset guard
     - ``test_contain`` test_reset
   * - AXI sources on ``m_axi`` and ``msi`` hold VALID until READY and keep the payload stable
     - Inbound monitor
     - ``test_dma_top`` test_dma (test_both_ports_backpressure)
   * - Nothing is sent in L1, and nothing is owed when PM_Request_Ack is sent
     - PHY model
     - ``test_pm_top`` test_pm

Formal proofs
-------------

SymbiYosys proves, at small parameter values, the properties that random simulation reaches least often.
Each harness in ``dv/formal`` instantiates one unit unchanged, derives the unit's inputs from free inputs so
that they keep the unit's interface rules, and keeps its own reference: an occupancy count and one tracked
entry for a queue, a partner's receive buffer for flow control, the owner of each slot for the tag table,
the posted bursts each non-posted request must wait for in the outbound order, written and read counts for
the two-clock queue, a history of the port's status for the power manager, and the responses owed per ID
for the AXI slave. The proofs read the RTL with ``read_slang`` and ``-D ONX_NO_ASSERT``, because the units' assertion
macros use implications and ``$stable``, which the proof flow does not take. Each harness therefore states
its properties twice: as immediate assertions for the proof, and as concurrent SVA for Verilator.
``make formal`` runs every proof, and ``make test`` runs each harness in Verilator for 200,000 cycles of
random stimulus (seed 5, with a reset about every 20,000 cycles) with the units' own assertions enabled. An undecided
proof or one that reaches its time limit (600 seconds for the unbounded proofs, 1,200 for the bounded ones)
fails the target.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Property
     - Unit and sizes
     - Engine
     - Result
   * - Order, loss and duplication: a freely chosen entry leaves after exactly the entries ahead of it and
       with its own data, and the count equals a reference count
     - ``onx_fifo``, flops at DEPTH 3 and RAM at DEPTH 4, WIDTH 4, with clears, the RAM replaced by a
       model of its ports
     - ``abc pdr``
     - Unbounded
   * - No overflow or underflow, and a waiting head keeps its data
     - Same
     - ``abc pdr``
     - Unbounded
   * - Progress: an entry leaves within 3 (flops, DEPTH 3) or 4 (RAM, DEPTH 4) cycles in which the output
       is ready
     - Same
     - ``abc pdr``
     - Unbounded. Both bounds are tight, one less fails.
   * - Transmit credit is never overdrawn: the credit shown, plus credits on the link, plus the partner's
       occupancy never exceed the partner's buffer, the buffer never overflows, and a partner that keeps
       the rules is never reported
     - ``onx_fc_tx`` (one class), partner buffer of 3 headers and 6 data credits, stale UpdateFC values,
       nullified TLPs, infinite credits, link down
     - ``smtbmc`` yices, k-induction
     - Unbounded (induction depth 4)
   * - Slot ownership: a slot is never offered or handed out while in use, only a slot in use is put back,
       every free slot is listed exactly once, and the tag width changes only with every slot free
     - ``onx_tag_table``, NUM_TAGS 32, the three tag widths, containment, completion timeouts, a retire
       applied a cycle late
     - ``smtbmc`` bitwuzla
     - Bounded, 12 cycles from reset
   * - Outbound order: a non-posted request never leaves before every posted burst enqueued ahead of it
       has been sent, and is released as soon as they have
     - ``onx_ord_ob_order``, STAMP_W 3, two tracked bursts, two queued requests and bursts, restarts
     - ``abc pdr``
     - Unbounded
   * - Order, loss and duplication across two unrelated clocks: a freely chosen write comes out at its own
       read index with its data and last flag, only entries of whole published packets are read, at most
       DEPTH + 1 entries are held (RAM and read register), the free count never exceeds the room left, and
       a waiting output keeps its data
     - ``onx_async_fifo`` with ``onx_ram_2c`` and its clock gates and ``onx_cdc_restart``, DEPTH 4, WIDTH 1,
       SYNC_STAGES 2, packets of any length, aborts, both clocks free, one reset for both sides at any time
     - ``smtbmc`` yices, ``multiclock on``
     - Bounded, 40 steps of the global clock from reset, 75 to 160 s
   * - Containment answer: 12 cycles after ``contain_i`` rises no response is owed on R or B, and no
       response is given that was not owed, one per request
     - ``onx_axi_slv``, NUM_PORTS 1, two IDs, single-beat reads and one- or two-beat writes of 32 bytes, at
       most two reads and two writes open, a posted queue of 3 words and 2 headers that never drains
     - ``abc bmc3``
     - Bounded, 22 cycles from reset (trigger by cycle 8), 130 to 180 s
   * - L1 entry: ``phy_pm_req_o`` rises to L1 or L2/L3 Ready only after QUIET_CYCLES cycles in which
       every TLP was acknowledged, the transmit path was empty and no Ack, Nak or UpdateFC was owed. An
       unacknowledged TLP or an owed Ack, Nak or UpdateFC while the request is up, before the PHY reports
       entry, withdraws it two cycles later. No TLP is offered while it is up, the requested state does not
       change, and PM_Request_Ack goes out only on settled status
     - ``onx_pm_link``, QUIET_CYCLES 2, ENTRY_TIMEOUT 8, GUARD_CYCLES 3, ACK_GAP 2, every input free
       (``free``) or no Ack or Nak owed while the PHY reports entry (``partner``)
     - ``abc pdr``
     - Unbounded, 4 to 7 s for each task

The credit harness commits a TLP only within the credit shown, which is the outbound arbiter's rule, and
the tag harness takes requests that keep the slot table's rules (the head of the free list is taken, a
completion closes a live slot, a result follows the close, the response side retires a closed busy slot,
the scanner times out a live slot and frees a held one), which are the allocator's and the completion
side's obligations. Neither obligation is proved. The slot proof checks the list count for one slot, chosen
freely and then held, which covers every slot, while the Verilator run checks every slot each cycle. Each
proof was checked to fail on a one-line fault in a copy of the unit.

Ten cycles from reset reach a slot handed out, answered, retired and put back into the wrapped list, a
containment edge and a width change, but not a second hand-out of the same slot, which needs 33 allocations
after reset, nor an empty free list. An unbounded proof of the slot table by induction, with the list held as
a permutation of the free slots, did not finish (yices for six minutes, bitwuzla, boolector and ``abc pdr``
for two to four) and is not part of ``make formal``.

In the asynchronous FIFO proof both clocks are free inputs, so they run at any ratio, and a step is one tick
of the proof's global clock, in which either clock may or may not change. The restart handshake after reset
takes most of the 40 steps: the first tracked entry can be read at step 34, a full FIFO is first reached at
step 43, and no pointer wraps, so the proof covers only the first entries after a reset. yices needs over
seven minutes for 42 steps, and ``abc pdr`` did not finish in 15 minutes, also with the reset held after its
release, nor in ten minutes for the count properties alone. A reset of one side alone is left out, because the restart then discards the entries accepted in
the two cycles before that side stops, which the harness counts do not model. The Verilator run toggles each
clock on a random subset of the edges of its clock, at rates that change now and then.

The containment harness plays the manager and the port's neighbours. The manager holds every valid until
ready, keeps R and B ready, supplies the W beats of each accepted AW in order and without a gap once the port
is contained, and sends nothing new while it is contained. Addresses go to the port's window or to an
unmapped page, and ECAM is off. Before the trigger the link answers nothing: the posted queue fills and the
tag tracker takes requests but returns no beat. From the trigger on the tracker takes every request and
answers each with one error beat in order, which is its containment rule and is not proved here. The owed
limits of 1,024 beats are package constants, so the harness keeps at most two reads and two writes open
instead. Storage without reset (FIFO entries, data registers) starts at zero in this proof, because the
constant data and the unused ID bits then drop out of the model, so a read of a never-written entry would not
be seen. The proof reaches only triggers in the first eight cycles, and the Verilator run, where the trigger
comes at any time and software clears it after the bound, checks the same bound over 200,000 cycles.
The three proofs were also checked against one-line faults in a copy of the unit. A contained port's posted
words sent to its queue instead of dropped are not caught, because the harness discards the queue while the
port is contained, so those writes still get a response (OKAY) within the bound.

The power harness leaves the status that the data link layer and flow control report free, with no
assumption, because the entry rule must hold for any such status. The drop rule is exempt once the PHY has
raised ``phy_pm_ack_i`` after it was low since the last L0s request, which is when the specification lets the
PHY complete its entry. With free status, the Verilator run of the ``free`` task fails the unit's own check
``pm_l1_only_quiet``: when the PHY raises ``phy_pm_ack_i`` in the cycle a TLP becomes unacknowledged or an
Ack becomes owed, the port enters L1 with it outstanding, where its check expects the request to be
withdrawn. That run is kept as an expected failure. The ``partner`` task keeps the owed flags low
while the PHY reports entry, because no TLP crosses a link in electrical idle, and passes in both flows.

The order harness enqueues bursts and requests and feeds the tracker the stamps the outbound queues would
give, without the clock crossing between them, and completions are not enqueued, so the completion rules
(``cpl_clear_o``, ``cpl_visible_o``) are not proved. Also not proved: the asynchronous FIFO beyond its first entries after reset, the clock gates inside the
single-clock RAM wrappers (the library's unit tests simulate them), the replay buffer and sequence numbers of the data link layer, the generations and
timeout timers of the tag table, and the units at their default sizes.

Coverage
--------

``make test COVERAGE=1`` builds every bench with Verilator line and branch coverage (``--coverage-line``)
and with the cover points below (``--coverage-user``), in object folders of their own, and every
simulation writes its own data file. ``make coverage-report`` merges the files with ``verilator_coverage``
and fails when line or branch coverage of the RTL is under 90% or a cover point was never hit. ``make
coverage`` runs both, and CI runs it in place of ``make test``. A source point counts as covered when any
simulation reaches it, in any bench or build, so the unit benches and the top-level tests add up. Branch
coverage is judged both by its points and by the source lines whose points are all covered. Testbench code
is not measured and toggle coverage is not collected.

Exclusions are made by function, in ``dv/cover/exclusions.tsv``, each with its reason. The report finds
each function in the current RTL, takes the points of its lines out of the merged data and lists the lines,
and it fails when a named function is missing. Two kinds are excluded: functions that run only at
elaboration, for a local parameter, and functions whose arms end in ``return``, because Verilator 5.052
places the counter of such an arm after the return, so it never counts.

The cover points are SVA cover properties in ``dv/cover``, bound into the units, so the RTL carries none
of them. The register block's own cover properties (``back_to_back_c``, ``write_cover_c``,
``error_cover_c``, ``log_cover_c``, ``count_saturate_c``, ``pending_cover_c`` and
``t_power_on_saturated_c``) are checked in the same way. The register block's unit test ``events`` hits
``count_saturate_c`` by holding a counted error for 300 cycles and ``pending_cover_c`` by clearing PME
Status while a second PM_PME waits, and ``pme_around_clear`` hits ``pending_cover_c`` on every port.

.. list-table::
   :header-rows: 1
   :widths: 28 14 33 25

   * - Cover point
     - Bound into
     - Hit when
     - Aimed at by
   * - ``cp_both_ports_l12``
     - ``onx_top``
     - Two ports report L1.2 in the same host cycle
     - ``test_pm_residency``
   * - ``cp_timeout_other_port_streams``
     - ``onx_top``
     - A port records a completion timeout while write data moved on another port within the last 64
       host cycles
     - ``test_cover`` test_timeout_while_other_port_streams
   * - ``cp_nak_during_l1_request``
     - ``onx_port``
     - A Nak is received while the port waits to send, or is sending, PM_Request_Ack
     - ``test_pm_top`` test_pm (tb_pm_aspm test_nak_during_aspm_l1_request)
   * - ``cp_replay_full_stall``
     - ``onx_dll_tx``
     - A TLP waits at its first beat only because the replay buffer has no room
     - ``dll`` test_replay_buffer_full
   * - ``cp_nullified_tlp``
     - ``onx_dll_tx``
     - The last beat of a nullified TLP is sent
     - ``test_top`` test_nullify, ``dll``
   * - ``cp_contain_owed_r_and_w``
     - ``onx_axi_slv``
     - A port is contained while R beats and W beats are owed
     - ``test_contain``
   * - ``cp_tag_width_change_waits``
     - ``onx_tag_table``
     - A tag-width change waits for busy or held slots
     - ``tag`` test_width_change, the four-port build cases
   * - ``cp_tag_width_leaves_ten``
     - ``onx_tag_table``
     - The tag width changes away from 10-bit tags
     - ``test_top`` test_tags, ``tag`` test_width_change

Gate-level simulation and layout
--------------------------------

``make gatesim`` runs two tests on the synthesized netlist of a reduced build (one port, 32 tags, a 2 KiB
replay buffer and MPS 128) in Icarus, with the ASAP7 cell models and the project's own models of the RAM
macros. Every flop starts at X. One test releases the resets and fails on any unknown control output, the
other brings up port 0 and makes an MMIO read, write and read-back, failing on any unknown control output
in any cycle or unknown byte in the lanes a read covers. The MMIO test runs a second time with the flops
that have no reset starting at random values. Control state is reset. The flops left without reset hold
data whose use is qualified by a valid that is reset, such as stage words, payload and address registers,
RAM contents and read registers. The Gray counts of ``onx_async_fifo`` are an exception on purpose, because a
reset of one side must not change what the other side samples. The restart of the crossing clears them
while both sides are stopped.

``make pnr`` lays the block out with the OpenROAD flow on ASAP7 from ``syn/config.mk`` and
``syn/onx_top.sdc``, the same files ``make synth`` uses. The default build is about 1.1 million cells after
synthesis, so it is laid out in pieces, each a unit of the block at its default parameters or a reduced build
of one. ``cpl``, ``axi_slv`` and ``tag`` are past 40,000 cells at every size (``tag`` has 114,447 at 32 tags,
where its small RAMs are built from flops), so they are laid out unit by unit, one piece for each submodule
but the skid buffers of ``onx_axi_slv``. A piece over 40,000 cells after synthesis is refused before
placement. ``make pnr`` runs the pieces side by side, as many at once as the cores and memory allow (a piece
of 30,000 cells takes about 10 GB in detailed routing), each into ``build/pnr/name`` and
``build/pnr/name.log``, and fails if any piece fails. ``make pnr PIECE="name ..."`` runs some of them.

The glue of the three units laid out by submodule is in no piece: in ``onx_cpl`` the registers that route AXI
read beats to a port, in ``onx_tag`` the wiring between submodules and an idle flag, and in ``onx_axi_slv``
the skid buffers in front of its merges, the owed-beat counters and the accept flags. The paths between
submodules are therefore timed in no layout, only against each piece's port budgets. The reassembly RAM of
``onx_tag`` is a piece of its own (``tag_ram``). The port and top levels (``onx_port``, ``onx_port_host``,
``onx_port_link`` and ``onx_top``) are covered by ``make synth`` and ``make sta`` only.

The pieces are listed below with the cells each has after synthesis and the figures of its layout
(``make pnr``). Slack is the worst of every path group, in picoseconds. The flow repairs hold to a margin of
20 ps, which the paths into the RAM macros need at the fast corner. ``err`` and ``msg`` hold no RAM macro and
are repaired to no margin, because their inputs need more hold buffers than the flow allows with the margin
(over 3,300 in ``err``, and ``msg`` stopped at the limit of 360 buffers with the margin). Every RAM macro has
its own clock gates beside it. The pieces laid out before that change are marked (``dll_tx``, which holds two
macros).

.. list-table::
   :header-rows: 1
   :widths: 16 26 10 48

   * - Piece
     - Top module and parameters
     - Cells
     - Layout
   * - ``msg``
     - ``onx_msg``, hold margin 0
     - 1,206
     - Routed with no DRC violation. WC setup +494.6, WC hold +2.2, BC setup +606.2, BC hold +14.8
   * - ``ord_cpl_deliver``
     - ``onx_ord_cpl_deliver``
     - 2,637
     - Routed with no DRC violation. WC setup +36.0, WC hold +26.5, BC setup +366.3, BC hold +15.5
   * - ``pm``
     - ``onx_pm``
     - 2,909
     - Routed with no DRC violation (3,465 cells in this run) and the check passes, with CLKREQ# and WAKE# bounded into their synchronizer and every synchronizer fed from a flop. WC setup +476.8, WC hold +33.4, BC setup +596.5, BC hold +13.3
   * - ``fc``
     - ``onx_fc``
     - 4,987
     - Routed with no DRC violation (5,242 cells in this run). WC setup +481.1, WC hold +31.3, BC setup +961.3, BC hold +21.3
   * - ``dll_rx``
     - ``onx_dll_rx``, link clock
     - 7,868
     - Routed with no DRC violation (7,853 cells in this run). WC setup +915.3, WC hold +45.4, BC setup +1158.2, BC hold +20.3
   * - ``ord_rx_filter``
     - ``onx_ord_rx_filter``
     - 9,305
     - Routed with no DRC violation (9,084 cells in this run). WC setup +366.5, WC hold +47.2, BC setup +571.9, BC hold +19.1
   * - ``ord_ob_arb``
     - ``onx_ord_ob_arb``
     - 9,436
     - Routed with no DRC violation (10,357 cells in this run). WC setup +44.6, WC hold +47.3, BC setup +431.0, BC hold +18.4
   * - ``err``
     - ``onx_err``, hold margin 0
     - 15,424
     - Routed with no DRC violation. WC setup +157.6, WC hold +17.8, BC setup +416.8, BC hold +4.4
   * - ``ord_ib_dispatch``
     - ``onx_ord_ib_dispatch``
     - 18,536
     - Routed with no DRC violation. WC setup +59.9, WC hold +69.2, BC setup +409.3, BC hold +19.8
   * - ``ord_ob_queue``
     - ``onx_ord_ob_queue``
     - 28,066
     - Stopped in clock tree synthesis: hold repair reached the flow's buffer limit at 6,630 buffers with -267.3 ps left at the write data pins of the RAM macros (-290.3 ps with a gate per macro row)
   * - ``ord_ib_queue``
     - ``onx_ord_ib_queue``
     - 27,912
     - Stopped in clock tree synthesis: hold repair reached the flow's buffer limit at 6,757 buffers with -362.4 ps left at the write data pins of the RAM macros (-322.1 ps with a gate per macro row)
   * - ``axi_mst``
     - ``onx_axi_mst``
     - 29,014
     - Routed with no DRC violation. WC setup +27.8, WC hold +69.5, BC setup +389.5, BC hold +19.8
   * - ``dll_tx``
     - ``onx_dll_tx``, link clock
     - 30,733
     - Laid out before the macro gate change. Routed with no DRC violation (30,656 cells in this run). WC setup +248.3, WC hold +71.8, BC setup +519.5, BC hold +16.5
   * - ``regs``
     - ``onx_regs``
     - 16,296
     - Routed with no DRC violation. WC setup +182.1, WC hold +53.5, BC setup +457.5, BC hold +18.9
   * - ``tag_ram``
     - ``onx_ram_1r1w`` (of ``tag``), 257 bits by 256
     - 1,440
     - Stopped in clock tree synthesis: hold repair reached the flow's buffer limit at 709 buffers with -277.1 ps left at the read address pins of the macros, which the piece's inputs feed directly
   * - ``cpl_port``
     - ``onx_cpl_port`` (of ``cpl``)
     - 31,118
     - Not finished: the run was still in detailed routing when these figures were taken. Its first run was stopped in detailed routing when the machine ran out of memory with three pieces routing at once
   * - ``tag_table``
     - ``onx_tag_table`` (of ``tag``), ``NUM_TAGS`` 32
     - 16,295
     - Routed with no DRC violation. WC setup +588.2, WC hold +47.6, BC setup +966.6, BC hold +18.0
   * - ``tag_alloc``
     - ``onx_tag_alloc`` (of ``tag``), ``NUM_TAGS`` 32
     - 4,937
     - Routed with no DRC violation. WC setup +83.1, WC hold +31.7, BC setup +414.4, BC hold +18.4
   * - ``tag_cpl``
     - ``onx_tag_cpl`` (of ``tag``), ``NUM_TAGS`` 64, 24% utilization
     - 22,987
     - Stopped in clock tree synthesis: hold repair reached the flow's buffer limit at 5,903 buffers with -41.1 ps left at the write data pins of the slot information RAM macros, which the piece's inputs feed directly. At 32 tags this RAM and the retry FIFO are flops and the piece has 48,966 cells
   * - ``tag_rbeat``
     - ``onx_tag_rbeat`` (of ``tag``), ``NUM_TAGS`` 32
     - 33,399
     - Not laid out: detailed routing was stopped twice when the machine ran out of memory with three pieces routing at once
   * - ``tag_timeout``
     - ``onx_tag_timeout`` (of ``tag``), ``NUM_TAGS`` 32, 30% utilization, pins on M4 to M7
     - 2,910
     - Routed with no DRC violation. WC setup +16.5, WC hold +55.1, BC setup +383.3, BC hold +20.9
   * - ``tag_err``
     - ``onx_tag_err`` (of ``tag``)
     - 2,626
     - Routed with no DRC violation. WC setup +480.9, WC hold +28.1, BC setup +892.6, BC hold +31.6
   * - ``axi_slv_cfg``
     - ``onx_axi_slv_cfg`` (of ``axi_slv``)
     - 10,111
     - Routed with no DRC violation. WC setup +340.9, WC hold +38.8, BC setup +848.6, BC hold +40.5
   * - ``axi_slv_decode``
     - ``onx_axi_slv_decode`` (of ``axi_slv``), one of two
     - 5,409
     - Routed with no DRC violation. WC setup +581.9, WC hold +29.9, BC setup +645.5, BC hold +18.5
   * - ``axi_slv_track``
     - ``onx_axi_slv_id_track`` (of ``axi_slv``), one of two
     - 17,593
     - Routed with no DRC violation but fails WC setup by 106.7 ps on a path from an input to an output (``check_id_i`` to ``blocked_o``), a lookup of the 256-entry ID table within the 40% of the period that the port budgets leave. WC hold +62.2, BC setup +288.7, BC hold +26.5
   * - ``axi_slv_rd_path``
     - ``onx_axi_slv_rd_path`` (of ``axi_slv``)
     - 5,297
     - Routed with no DRC violation. WC setup +27.0, WC hold +30.6, BC setup +392.2, BC hold +28.2
   * - ``axi_slv_wr_disp``
     - ``onx_axi_slv_wr_disp`` (of ``axi_slv``)
     - 3,533
     - Routed with no DRC violation. WC setup +45.0, WC hold +28.0, BC setup +391.0, BC hold +30.3
   * - ``axi_slv_wr_data``
     - ``onx_axi_slv_wr_data`` (of ``axi_slv``)
     - 13,983
     - Routed with no DRC violation. WC setup +114.3, WC hold +42.0, BC setup +412.1, BC hold +18.8
   * - ``axi_slv_root``
     - ``onx_axi_slv_root`` (of ``axi_slv``)
     - 2,831
     - Routed with no DRC violation. WC setup +623.9, WC hold +27.0, BC setup +965.1, BC hold +21.3
   * - ``axi_slv_err``
     - ``onx_axi_slv_err`` (of ``axi_slv``)
     - 981
     - Routed with no DRC violation. WC setup +496.7, WC hold +29.1, BC setup +918.3, BC hold +29.6
   * - ``axi_slv_merge_req``
     - ``onx_axi_slv_merge`` (of ``axi_slv``), 2 sources of 148 bits, one of two
     - 1,550
     - Routed with no DRC violation. WC setup +345.3, WC hold +24.2, BC setup +531.0, BC hold +37.0
   * - ``axi_slv_merge_r``
     - ``onx_axi_slv_merge`` (of ``axi_slv``), 4 sources of 267 bits
     - 5,488
     - Routed with no DRC violation. WC setup +190.2, WC hold +31.8, BC setup +465.7, BC hold +19.3
   * - ``axi_slv_merge_b``
     - ``onx_axi_slv_merge`` (of ``axi_slv``), 5 sources of 10 bits
     - 243
     - Routed with no DRC violation. WC setup +236.5, WC hold +30.0, BC setup +491.9, BC hold +25.8

The queues, the completion intake and the reassembly RAM fail for one cause. Their inputs feed the pins of RAM
macros, and of RAMs built from flops, with no register between. An input is launched at the ideal clock edge
plus its minimum delay of 5% of the period, while the RAMs are clocked through the piece's own propagated
tree, about 200 ps deep at the fast corner, and the macros hold for 50 ps. In ``ord_ib_queue`` 1,356 macro
pins need 201 ps more delay on average and 3,184 flop inputs 142 ps, nearly all on paths from input ports, far
more than hold repair can insert. Inside the block those inputs come from flops on the same tree. Trees built
with level balancing, larger sink clusters or no clustering left the need the same (worst hold -413 to -430 ps
before repair in every case).

The SDC finds the clocks of a piece by port name (``aclk_i``, ``link_clk_i`` and ``link_gclk_i``,
``aon_clk_i``). A unit whose clock port is a plain ``clk_i`` gets its domain from ``ONX_CLOCK_DOMAIN``,
which the piece list sets. Every other port has a maximum delay of 30% and a minimum delay of 5% of the
period, at the top against the clock of its domain and in a unit with several domains against every one of
its clocks. Each timing exception carries its reason as a ``-comment``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Exception
     - Reason
   * - asynchronous reset
     - Resets, and a unit's reset-seen inputs, are asserted asynchronously and released through reset
       synchronizers.
   * - asynchronous input
     - CLKREQ# and WAKE# are board signals that go straight to a synchronizer. The path from either pin
       to the synchronizer's first flop has a maximum delay of one always-on period, 20,000 ps with the
       board's 30% included. The path from CLKREQ# to the asynchronous reset of the stage that catches a
       short high on the line is false.
   * - unrelated clocks
     - The three clocks are unrelated, so a path from one domain to another is false unless it ends in a
       crossing wrapper. A register of one domain that takes a path from another stops the SDC with an
       error unless it is a crossing wrapper's register or is listed in the SDC with its reason. None is
       listed.
   * - crossing wrapper
     - A path into the first flop of a synchronizer, the word of an ``onx_cfg_sync`` or ``onx_word_sync``
       or the read register of a two-clock RAM built from flops is bounded by the shorter of the two
       periods instead, and has no hold check, because an edge of one clock may fall anywhere against
       the other. A two-clock RAM macro is timed against its write clock on its write pins and against
       its read clock on the others.

The SDC counts the crossing wrappers in the hierarchy that synthesis elaborated, not by instance name,
and bounds the paths into the registers of each one listed below. A wrapper that is still in the netlist
but has none of its registers stops the SDC with an error that names it, so ``make pnr`` and ``make sta``
fail instead of leaving the crossing unbounded. A wrapper that synthesis removed whole is counted as
removed. The SDC prints the counts, and ``make sta`` lists the bounded paths as the ``path delay`` group.
It also stops with an error on a synchronizer flop whose data input is not driven by exactly one flop or
input pin through inverters and buffers alone, because logic in front of a synchronizer can glitch and
bits decoded from one state can be resolved apart.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Wrapper
     - Bounded registers
   * - ``onx_sync``
     - ``stage_q``, every stage but the last, which synthesis names ``q_o``
   * - ``onx_cfg_sync``
     - ``dst_data_q``, or ``dst_data_o`` as synthesis names it
   * - ``onx_word_sync``
     - ``dst_data_q``, or ``dst_data_o`` as synthesis names it
   * - ``onx_ram_2c`` with two clocks, built from flops
     - ``rdata_q``, or ``rdata_o`` as synthesis names it

``syn/pnr_check.py`` then reads the flow's reports and fails on a missing report or section and on any line
of the sign-off report it cannot read. It requires every signal net to be routed, no violation left by the
detailed router, no negative setup or hold slack at the WC and BC corners, a minimum and a maximum input
or output delay on every port but the clocks in the final SDC, nothing reported by ``check_setup`` and a
reason on every exception.

What is not covered
-------------------

Coverage is not collected in the formal harness runs of ``dv/formal``. The rumur
models of the data link layer and the mutant runs are outside the top-level suites (``make model`` and
``make mutants``). Throughput targets are measured on the default build only, and the L1 residency power
figure comes from synthesis, not from these tests.
