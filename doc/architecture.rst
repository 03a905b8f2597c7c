Onyx-RC microarchitecture
=========================

Onyx-RC is built from shared host-side units and one ``onx_port`` per root port. ``onx_top`` holds the reset
synchronizers, the AXI slave, the AXI master, the completion builder, the MSI and interrupt logic, the
register block and the ports. Shared types (TLP header fields, descriptors, configuration and status
structs, error codes) are defined in ``onx_pkg``.

Each ``onx_port`` is split into a host half and a link half. ``onx_port_host`` runs on the host clock and
contains the tracker (``onx_tag``), the outbound queues, completion delivery and the inbound dispatcher.
``onx_port_link`` runs on the link clock and contains the data link layer, flow control, the outbound
arbiter with the PM message inserter, the receive filter and the inbound queues. A crossing is placed in
the half that writes it, so the outbound queues and the link configuration word sit in the host half, and
the inbound queues, the link status word and the outbound discard flag in the link half. ``onx_port`` joins
the halves and holds the units that span the clock domains: error handling and containment (``onx_err``),
power management (``onx_pm``) and the port's ten clock gates.

Block diagram
-------------

.. code-block:: text

                  host clock (533 MHz)              |  link clock (500 MHz), per port
                                                    |
   s_axi ──► onx_axi_slv ──► posted bursts ═════════╪══► onx_ord arbiter ──► onx_dll_tx ──► phy_tx
                 │  ▲      ► onx_tag ──► NP ═══════╪══►   ▲  (split, stamps,   (seq, LCRC,
                 │  └── R/B ◄─┘  ▲                  |      │   credits) ◄─ onx_fc   replay)
                 ▼               │ completions      |      │                  ▲
             onx_regs            └═════════════════╪══ onx_ord rx filter ◄── onx_dll_rx ◄── phy_rx
   apb ──►  (APB, Type 1                            |   (classify, check,    (LCRC, seq,
             headers)    m_axi ◄── onx_axi_mst ◄═══╪══  messages)            Ack/Nak)
                          msi ◄─── onx_msg          |
                                                    |  always-on (50 MHz): onx_pm substates,
                                                    |  CLKREQ#, PERST#, WAKE#

A double line is a crossing FIFO (``onx_async_fifo``).

Clock domains and crossings
---------------------------

Every reset is synchronized in its own domain by ``onx_reset_sync``. Each crossing goes through a wrapper
from ``rtl/lib``: ``onx_sync`` for levels, ``onx_pulse_sync`` for events, ``onx_cfg_sync`` for quasi-static
configuration words, ``onx_word_sync`` for a word sent with an event and ``onx_async_fifo`` for queues. Every
synchronizer takes its input straight from a flop of the source domain. A queue and the ordering state that belongs to it
restart empty together when either side is reset, so the two halves never disagree about what is pending.
A writer publishes a packet only when the whole packet is written, and a reader that is part-way through a
packet when the other side resets finishes or drops it at a boundary it controls.

Outbound path
-------------

``onx_axi_slv`` decodes each AXI request against ECAM and the eight windows and translates it, with the
64-bit add in a stage of its own. A write burst is accepted only when its port's outbound posted queue has
room reserved for all its data words and one header, so the W channel never waits on a link. W beats are
packed into 32-byte words aligned to the PCIe address, with their byte strobes, and written to the queue
ahead of a single burst header. B is returned once the header is committed.

The link side of ``onx_ord`` splits each burst into MWr TLPs at Max_Payload_Size boundaries and wherever the
strobes cannot be expressed by first and last byte enables. Splitting after the crossing keeps the queue to
one header per burst, which matters for sparse strobes: a 4 KiB burst with every other byte enabled becomes
hundreds of TLPs but needs only one header entry and 128 data words.

AR and AW each pass a register slice and a three-stage decode. The first stage compares the address with
the eight windows, whose size-aligned limits and translation offsets are precomputed from the registers,
with the ECAM range and with the bus numbers of every port. The second picks the lowest-numbered hit or
classifies the ECAM access and routes the request to a port, the root-bus target or the error responder.
The third adds the 64-bit window offset. A dispatch stage then checks port readiness, space at the
destination, and a table per channel that holds the outstanding count and owning target of each ID. A
read whose ID is still owed by another target waits there.

The AW pipeline decodes a copy of the AW on the channel without accepting it, one AW at a time, and the
channel handshake follows a cycle after the AW leaves dispatch. Everything a write can wait for at
dispatch (posted space, one of the port's four configuration write slots, a root-bus slot, the ID) is
therefore waited for before the AW is accepted, and its space is reserved as it goes. The cost is one AW
every six host cycles. A write whose ID is owed by another target is not made to wait when it has at most
four beats or goes to the error responder. It goes to a one-entry park beside the W stage, which takes
its beats as they come (an error write's are dropped), so the writes behind it keep the W channel moving.
When the ID has drained, the dispatcher claims the ID for the parked write in the table and the W stage
replays it between two bursts, as if its beats came again. While a write is parked, an AW of the same
ID, another contested AW, or an AW to the parked write's own queue waits at dispatch, so each queue keeps
its order.

Reads go to a four-entry queue per port, whose splitter issues one MRRS-aligned request a cycle to the port's
``onx_tag``. A configuration write to the port waits for the last request of a read in progress, so each
read reaches the tracker whole. The tracker allocates a tag and reassembly space, builds the header and writes the outbound
non-posted queue. Writes go to a command queue that the W stage follows in AW order. If the port is
contained while a burst is part-way through, the remaining beats are discarded and the burst gets an error
B, and its header is never published. R and B are merged by round-robin arbiters in which the error
responder and any contained port go first. The R arbiter holds its grant from a burst's first beat to its
RLAST, so bursts are never interleaved. Each port keeps its configuration writes in a small queue in W
order, and that port's B path follows it. A configuration write whose byte enables are all zero is not
sent to the tracker and gets an OKAY B when it reaches the head of the queue, so it keeps its place in
the ID's response order.

.. list-table:: Outbound latency without backpressure (host cycles)
   :header-rows: 1

   * - Path
     - Cycles
   * - AR accepted to the request at ``onx_tag``
     - 6
   * - AW offered to its acceptance
     - 5
   * - AW offered to the first posted data word (W present), header one cycle after the last word
     - 6
   * - R from ``onx_tag`` to ``s_axi``
     - 2

Outbound queues and arbiter
---------------------------

The outbound posted queue holds burst headers and 32-byte words in separate crossings, with data and strobes
in two FIFOs written in step. The queue takes each word or header into a stage register and writes it to the
crossings in the next cycle, behind one held word, so the last word goes in with its header. Its ready is
registered and counts the held and staged entries as written, with and without the transfer of the current
cycle, so every staged entry has room when it is written and the host still transfers every cycle. On the link
side a segmenter reads the strobes ahead of the data and cuts each burst into MWr descriptors, one TLP per
cycle. The strobe words enter the segmenter through a two-entry stage that also holds, for each lane the
segmenter can resume at, the first enabled lane, whether it pairs with the next and where its chain of full
dwords ends. The queue then sees a registered ready and the segmenter only selects among flops by its lane.
The formatter builds 128-bit beats from two 128-bit halves, rotated by a fixed amount for each TLP, and gives
``onx_dll_tx`` the TLP's dword count with its first beat. The arbiter registers each head's eligibility and
credit need, picks among eligible heads round-robin from those flops, and commits a TLP's credits to
``onx_fc`` when it starts. Containment, a restart and the settling cycle after a commit gate the commit but
not the pick. ``onx_fc`` registers the commit before its counters and shows no header credit for the class
while the commit waits, so two TLPs of one class start at least three cycles apart. If a crossing restarts
while a TLP is being sent, the arbiter marks its last beat aborted and ``onx_dll_tx`` sends it nullified
(inverted LCRC and ``phy_tx_nullify_o``). The TLP takes a sequence number and replay buffer space at its first
beat and gives both back at its last, so the next TLP reuses them, and ``onx_dll_tx`` passes its header dword
to ``onx_fc``, which returns the credits committed for it.

Ordering
--------

Posted TLPs may always pass non-posted requests and completions, and a blocked non-posted request or
completion may wait indefinitely while they pass. No ordering check may therefore compare two counters whose
distance grows with posted traffic. Each posted entry carries the non-posted and completion enqueue counts at
the time it was enqueued, which is when the host handed it over, and keeps a sticky bit per class that is set
once that class has dequeued up to the stamp. A non-posted or completion head is clear when the oldest pending
posted entry was enqueued after it. Relaxed-ordering completions can dequeue past a blocked posted entry
without limit, so the sticky bits, not a modulo comparison, decide whether a later strict completion is older
or newer than that entry.

Bursts taken by the segmenter sit in a tracker of eight entries with one sticky bit per class. A
non-posted head, or a completion without relaxed ordering, goes only when the oldest tracked burst has not
reached it. When nothing is tracked, it goes once every burst enqueued before it has been taken, which is
known from the taken count or from an ahead flag. No compared distance then exceeds a queue depth plus one,
however much traffic passes. Relaxed-ordering completions pass only bursts already in the tracker.

Inbound, the link side keeps a ring of the stamps of unretired posted TLPs. From the oldest unretired
entry it derives how many non-posted and completion entries are clear and sends the increases to the host
side. Completions are delivered to ``onx_tag`` at once with their clearance state, and those that were not
yet clear receive one clearance pulse each, in arrival order. The oldest of them waits in a holding
register whose clearance is compared a cycle ahead, so a pulse can come a cycle late but never early.
Containment drops the clearance still owed, because ``onx_tag`` closes every slot then. The increments are
registered before they are sent, so the link side sends at most one record every two cycles, each of up to
15 entries per class. The host side keeps the compares of its non-posted head against the clear counts in
flops, worked out a cycle ahead for the head after a dequeue as well as for the current one.

Inbound, posted writes of one port share one AXI write ID and retire in order on their B responses. The
dispatcher decides each posted TLP at its head and records the decision in its retire ring a cycle later, and
an MSI or message waits while a decision is still to be recorded. Reads, MSI writes, INTx and PME messages and
zero-length-read completions wait until every earlier posted TLP of the port has retired. Completions to MMIO
reads are written into ``onx_tag``'s reassembly RAM as they arrive, because the link cannot be stalled, and
their R beats are released once they are clear.

Outbound tracker
----------------

``onx_tag`` takes a request through an input register and an issue stage. The issue stage takes the oldest
slot from a FIFO of freed slots, writes the request's fixed facts to a slot RAM and, on the first request
of a read burst, reserves the whole burst's completion space in an 8 KiB reassembly ring of 32-byte
granules, allocated and freed in request order. The generation of a slot advances whenever the slot
closes. The tag width in use changes only while every slot is free. The change reloads the free list and
the generations as at reset, and with 5-bit tags only slots 0 to 31 circulate. Live flag, generation, bytes received, released end and issue time are kept in flops per slot.

Completions pass through decode, slot read and a match stage that checks tag, requester ID, byte count,
lower address and length. The slot read stage also takes the live flag, generation and retry count of the
slot for the match stage, updated with any close of that slot in the same cycle, so the match does not read
across every slot. A retire from the response side is applied to the slot table a cycle later, and the
slot reads busy until then. A write stage rotates the payload to its lower-address dword offset and writes
whole granules. Data is released when a completion's last granule is written and the completion is clear,
or has RO set. The response side walks bursts in request order and sends one R beat a cycle straight from
the ring, which keeps the AXI lane of every byte. A second walk of the response order runs ahead of the
beats and lets a burst start only when every request in it is complete or answered, so the R arbiter's hold
from first beat to RLAST never waits on a link. A three-stage scanner visits one slot a host cycle and expires a slot once its age in microseconds
exceeds ``CPL_TIMEOUT``, so a request never times out early. The expiry is recorded in the slot's own stamp,
which starts a hold of more than one further timeout period before the slot is freed. A completion at the match stage takes precedence over the scanner in the same cycle. Containment
closes every open slot, advances every generation and drops incoming completions, and requests that
arrive while contained are answered with errors at one beat a cycle.

Flow control
------------

Completion space is preallocated: ``onx_tag`` reserves reassembly space for the whole completion of a read
before the request may leave, so completion credits can be advertised as infinite. Posted and non-posted
header credits and posted data credits are finite and match the inbound queue sizes. Credits are returned
TLP by TLP in the amount each TLP consumed when it arrived: header credits when the host retires the TLP,
data credits when its payload has been read. ``onx_fc`` keeps available counts in registers. A receive
consume arrives late from the filter's admission check, so the counter forms the next count with and
without the TLP's credits and the admission selects one. A transmit commit is registered before it is
applied, as described above. The UpdateFC policy compares the freed counts a cycle ahead and skips the
cycle after a send, and a flush of the inbound queues hands the credits still held back to the
allocation a cycle later. InitFC waits until no receive credit is still held by queued TLPs.

Data link layer
---------------

``onx_dll_tx`` takes TLP beats through a register slice. At the first beat it checks replay-buffer room, the
2,048-TLP limit and that no replay is pending, then assigns ``NEXT_TRANSMIT_SEQ``. The LCRC is computed in two
stages of parallel XOR networks: the first forms the data terms for one to four dwords and the state after
the two sequence bytes, and the second advances the running state. A framer shifts the TLP one lane behind
the sequence dword and appends the LCRC, adding a tail beat when the last beat is full. Framed beats go to
the one-port replay RAM and to an eight-entry transmit queue reserved by credits, so PHY backpressure never
stalls the LCRC pipeline directly. A TLP's first beat reaches the PHY four cycles after it is accepted.

Each stored TLP starts a new RAM word. The upper two bytes of the stored sequence dword, which are zero on
the wire, hold the last-beat count and the word count, so a replay can frame itself, and they are zeroed
on the way out. An end-address table indexed by sequence number gives the purge pointer for each Ack.
Replays start only after the TLP in progress has left the pipeline and walk the RAM by address, skipping
TLPs that were acknowledged meanwhile at each TLP boundary. A Nak during a replay restarts it from the
oldest unacknowledged TLP after the current one ends. DLLPs are built with their CRC-16 as they enter the
transmit queue, one slot per TLP boundary.

``onx_dll_rx`` registers each PHY beat, drops the sequence dword by taking lanes 3 to 1 of one beat and lane
0 of the next, and runs the same LCRC engine. It checks LCRC and sequence two cycles after the realigned
last beat and marks the drop flag on that beat, four or five cycles after the last PHY beat. Ack
coalescing, Nak scheduling, DLLP decode and the data link state are also in ``onx_dll_rx``.

Model checking
~~~~~~~~~~~~~~

The Ack/Nak protocol and L1 entry were checked with rumur before this RTL was written, by two Murphi models
that ``make model`` runs. The message model has a root port and an endpoint that both send TLPs, each with
``NEXT_TRANSMIT_SEQ``, ``ACKD_SEQ``, a replay buffer, a replay timer that may expire whenever a TLP is
unacknowledged and ``REPLAY_NUM`` with a retrain on rollover. Each receiver has ``NEXT_RCV_SEQ``,
``NAK_SCHEDULED`` and a coalescing Ack latency timer. Each direction is a FIFO channel that can lose, corrupt
or duplicate one packet per run, and any packet a state does not expect is an error. It checks delivery
exactly once and in order, that no Ack names an unsent TLP, freedom from deadlock, eventual delivery, and
that L1 is never entered with a TLP, Ack, Nak or UpdateFC owed. It has no nullified TLP, because at that
level a nullified TLP holds nothing, and the partner either drops it or answers it with the Nak that a
corrupted TLP gets. A run with one nullified TLP from either side passed once, but took 12,392,063 states
and 480 s.

The pipeline model runs cycle by cycle through admission, two LCRC stages, the replay RAM, the TLP table and
the replay pointer, and the receiver's sequence check, with PHY stalls, corrupted TLPs and lost DLLPs. One
TLP in a run can be aborted on its last beat and sent nullified. It takes a sequence number, a table entry,
replay space and one credit at its first beat and gives them back at its last, and its later beats may be
written into space that the next TLP has already taken. The receiver drops it without a Nak and without
advancing ``NEXT_RCV_SEQ``, unless it was also corrupted, which makes it a bad TLP. The model checks that a
replay resends exactly the unacknowledged TLPs in order and never a nullified one, that the buffer is never
overrun or read and written in one cycle, and that no accepted TLP is left without an Ack owed. It also
checks that the next TLP reuses the nullified sequence number, that no Ack or Nak names that number before
the reusing TLP is accepted, and that the credits consumed equal the TLPs received once all are delivered.

.. list-table:: Model sizes and runs (``make model``)
   :header-rows: 1

   * - Model
     - Size
     - States
   * - Message
     - sequence modulus 4, two unacknowledged TLPs, two port TLPs and one endpoint TLP, channels of two, one
       fault
     - 4,036,168
   * - Pipeline
     - sequence modulus 4 starting at 3 (wraps during replay), four TLPs of two or three beats, five-word
       buffer, three faults, one nullified TLP
     - 346,235

The models leave out credit values (an UpdateFC is a token), L0s, software-directed L1, L2/L3 Ready, L1
substates, sharing of the transmit wire between DLLPs and TLPs, and TLPs longer than three beats.
``REPLAY_NUM`` and retraining are in the message model only. Larger message-model sizes were tried: three
port TLPs with two faults passed 76 million states without finishing in five minutes. A pipeline run with
two nullified TLPs passed once (743,352 states in 195 s), which is too close to that limit for ``make
model``. Credits are counted but never limit a TLP, and a one-beat TLP, which takes nothing when it is
nullified, is not modeled.

The models fixed these rules, which the RTL follows:

* A sequence number and the buffer space are assigned at the first beat, before the LCRC stages.
* An Ack or Nak is checked against the number of TLPs fully sent, not against ``NEXT_TRANSMIT_SEQ`` - 1.
* A replay waits until the LCRC pipeline has drained and finishes the TLP it is replaying even if that TLP
  is acknowledged meanwhile.
* ``NEXT_RCV_SEQ`` is read and written only in the check stage.
* An Ack owed that is set in the same cycle it is cleared stays set.
* After PM_Active_State_Nak the port ignores L1 requests for a guard time longer than a round trip and
  shorter than the endpoint's 10 us wait.

Inbound datapath
----------------

``onx_axi_mst``, ``onx_cpl`` and ``onx_msg`` are shared by the ports and placed in ``onx_top``, with a
register slice on each port's write and read request path, because the master's ready comes from the
arbiter between ports. The master has a write splitter, a read splitter and a data aligner per port.
Each splitter cuts its request at 256-byte boundaries into one burst a cycle. Reads take a slot from a free bitmap, and the ARID is the port's base
plus the slot. AW and AR each leave from one register fed by a per-burst round-robin arbiter. A
per-port retire FIFO turns B responses and the bursts dropped by containment into write completions in
request order, and a burst retires only after the data aligner has consumed its payload. The completion
builder keeps a bank of the completion SRAM per port, so one port's stalled output never holds another's reads. A
planner per port issues one step a cycle and starts a burst once all its data is in, ends a completion at
a Max_Payload_Size boundary or at the end of a burst, and merges the next burst of the same request when
it has already finished.

Register block
--------------

``onx_regs`` answers APB with one wait state. Each register group forms its read word from the address in
the first cycle, and the words are merged into a registered PRDATA and PSLVERR in the second. Writes take
effect on the completing edge and honour PSTRB. Each port has its own APB registers, error status and log,
counters and interrupt outputs, and a configuration space with its Type 1 header and PM and PCI Express
capabilities. Root-bus configuration requests from the AXI slave pass a skid buffer and are answered one a
cycle, in order. The port outputs combine APB fields with configuration-space fields, with
Max_Payload_Size capped at the supported size.

Crossing library
----------------

The RAM wrappers hold a plain array with no reset and a registered output that keeps the last word read.
The array's write clock and the read register's clock each pass through a clock gate enabled by the
access. In the ASAP7 build every macro has its own pair of gates, opened when its row is accessed, because
a macro model draws its clock power on every edge whether or not it is enabled. A gate per macro sits beside
it, where a gate per row would drive a clock net spread over the row's macros and put their clock far
behind the flops that feed them. Like every other clock gate in the block, they are held open by
``test_mode_i``.
``onx_pulse_sync`` uses a four-phase handshake and, after a source reset, first completes a handshake on a
separate flush line so a request from before the reset cannot merge with a new one. ``onx_cfg_sync`` sends a
held word through it and sends again after either reset.

``onx_async_fifo`` stores data and a last flag in an ``onx_ram_2c``. The writer sends the reader a Gray count
of whole packets, so a packet is visible only when it is complete, and the reader sends back a Gray count of
entries taken, from which the writer derives a conservative free count. An abort returns the write pointer
to the last published position. Each side has a restart state machine whose reset is asserted by either
side's reset. After release, each side raises *alive* and waits for the peer's, clears its pointers for one
cycle, then raises *up* and waits for the peer's before it runs again. The Gray counts have no reset, so a
reset of one side never changes a value the other side is sampling, and they are cleared only while both
sides are stopped. Entries accepted in the two cycles before a side stops are discarded by the restart.

Containment
-----------

A trigger stops forwarding in both directions, disables the link and flushes the port's outbound queues and
replay buffer. ``onx_tag`` answers every outstanding request with an error. Two limits keep the 2,000-cycle
response bound: the AXI slave accepts a read only while the R beats owed stay at or below 1,024 and a write
only while the W beats owed (counted from ``AWLEN``, so narrow bursts count fully) stay at or below 1,024.
An outbound queue head that waits longer than ``STALL_LIMIT`` also triggers containment, so a card that
keeps its link up but stops returning credits cannot hold CPU loads forever. Each class has its own
prescaler, restarted with the wait, so the limit is never reached early.

The outbound arbiter flushes its queues by draining every head without sending it, through the usual
ordering and stamp logic and without spending credits. It drains both on containment and whenever the data
link is not active, so writes queued when software takes the link down (Link Disable, Secondary Bus Reset
or a cleared ``PORT_CTRL.ENABLE``) never reach the endpoint after it comes back. Non-posted requests drained
this way stay open in ``onx_tag`` and end by completion timeout. Requests that reach the port once its data
link is active again after a release are held at the queue inputs until that drain has ended, so they are
neither refused nor drained with the old entries. The hold lasts until the link side has answered the containment and 8 host cycles more, which
covers the drain flag that crosses back beside the answer. Before that, a containment always takes the data
link down, but the host sees that a few cycles late, and the AXI slave routes a request a few cycles after
taking it. So from the release until the host has seen the data link go down and become active again, the
port refuses as a contained port does: the slave drops its posted bursts with an error response, and
``onx_tag`` and the completion deliverer take the refusal as their containment, so the tracker answers the
port's non-posted requests with one. No held write stops the slave's posted stage, which every port shares,
and a link that never trains again holds no request. A completion is held the same way once the drain
outlasts the containment and the data link down that caused it, because it may answer a read taken on the
new link. On containment the completion builder drops whole every completion it planned before and starts
none until they are gone, and the queue aborts the one it was taking, so a completion of an earlier read
never reaches the new link.

Containment reaches the link side through a four-phase handshake in ``onx_err``. The host raises its
request with the containment and keeps it up until the link side has answered, so a containment that
software clears after a single host cycle still contains the link side for the whole round trip and
disables the link. A containment that starts while the previous answer is still falling is raised once
that answer has fallen. The release hold above and the inbound discard below both wait for the answer.

A release does not end the link disable until the PHY has dropped the link, so the data link layer
restarts only with the physical link. The inbound side discards every request taken before the trigger,
including those still waiting for ``m_axi`` at the release, until the data link has been established
again and the queue holds nothing from before. Each link-side containment marks a restart as owed, and
the owed restart is paid once the data link has been down, is up again and the queue has let go of every
TLP taken before. The host asks only after the link side has answered the containment, so the owed mark
is already set, and the link side answers once nothing is owed. Containments that meet while the link is
down share one restart.

``onx_err`` carries link-side events to the host without loss. Containment causes cross as sticky pending
bits with one handshake each. Bad TLP, bad DLLP and replay counts and received error messages with their
requester IDs cross as merged link-side counts, one summary word at a time through ``onx_word_sync``. Full error records cross through an eight-entry FIFO fed by
a two-entry buffer per source, so records from the receive filter and ``onx_fc`` in one cycle are both
kept. A record that finds its buffer full keeps its code and is logged without its header. The fatal cause
follows ``ERR_SEVERITY`` on both sides of the crossing. Completion clearance holds 512 entries, one per
reassembly granule with data and one per slot without. A completion that would need one more is passed to
``onx_tag`` as clear and marked to be dropped, and the tracker treats it as unexpected. Completions taken
ahead of their clearance are limited to a quarter of the 16-bit clearance count range, so no clearance
compare wraps however many completions are dropped.

Power
-----

Each port's link domain is split into a small ungated shell (the link PM state machine, PHY status
synchronizers and wake detection) and gated regions behind ``onx_clk_gate``, one enable per unit, driven by
the port's power manager. The substate enables are taken from the PCI-PM or the ASPM pair by how L1 was
entered, which the link shell passes to the always-on controller with its L1 flag. L1.2 is selected for
software-directed L1 whenever PCI-PM L1.2 is enabled, and for ASPM L1 when the last LTR meets the
threshold, with a clear requirement bit counting as no limit.
``onx_pm`` is split into a link-clock state machine in the ungated shell, a message inserter that places
PM_Active_State_Nak and PME_Turn_Off between the arbiter's TLPs, and the always-on substate controller,
joined by pulse and configuration crossings. Before it asks the PHY for L1, the shell waits for
``onx_dll_tx`` to report every TLP acknowledged and its transmit path empty, and for ``onx_fc`` to report no
UpdateFC owed after a flush of every freed credit. It then holds DLLPs off the PHY until L1 is left. A
PM_Request_Ack repeat needs a few cycles to reach the PHY, so the PHY can stop taking beats for its L1 entry
while one is queued. ``onx_dll_tx`` then drops it from the head of its transmit queue on the shell's
request, because a beat left offered would take the link out of L1 again. The shell arms L2/L3 Ready from the receive filter's commit of a PME_TO_Ack into the inbound posted queue
rather than from the host-side event, because that event waits for every earlier posted write to retire
and a slow memory would otherwise turn the endpoint's PM_Enter_L23 into L1. The retirement needs no link
clock, so it completes with the link in L2/L3 Ready and its gates closed. Eight clock gates cover the
port's link units. The flop count per gated region comes from ``syn/flops.py``.

The shell offers PM_Active_State_Nak and PME_Turn_Off to the inserter as two requests. The inserter
takes one at a time, the Nak first, and reports the code of the message it takes. The shell books the
message by that code at its done, because a Nak can become owed while the data link layer still holds the
PME_Turn_Off beat. A turn-off request that arrives after its message was taken waits for a message of its
own, and one that arrives before is merged into it.

PME_Turn_Off is placed by a count of posted bursts. The outbound posted queue sends its count of published
bursts to the link side as a Gray count, written in the cycle the burst is published, and the arbiter counts
the bursts it retires at the commit of their last TLP. When a turn-off request reaches the shell it is
marked to the inserter, which loads the difference of the two counts and counts it down with each retire.
A write whose B response came before the ``PME_CTRL`` write is in that difference without any handshake,
because its burst leaves the host side at least three host cycles before the turn-off pulse does and both
cross through two-flop synchronizers into the same clock. A request made in L1 is marked once the link
has left L1 and the gated regions run again. A merged request marks the message again, and a queue restart
clears the count, because the bursts it covered are discarded.

When the count is zero the message is the next posted TLP. The inserter then masks the posted head in the
arbiter's eligibility register, so later posted TLPs can take neither the slot nor the credit, while
non-posted requests and completions go on. Once a posted header credit is shown it holds the whole arbiter
for four cycles, which lets the TLP committed before the hold leave first, and sends the message between
TLPs. From the later of the last awaited retire and the credit, the message waits at most for the TLPs
committed before the hold, one TLP of ``MAX_PAYLOAD_BYTES`` and two beats of the one before it, which is
36 beats for 512 bytes. With the request crossing, the credit update and the transmit path of
``onx_dll_tx`` the first beat reaches ``phy_tx`` about 70 link cycles after the latest of the events the
specification names, in the worst case worked out by hand.

The shell times the PME_TO_Ack from the cycle the inserter hands the message to the data link layer, in
units of 50,000 link cycles, and sends an expiry over a pulse crossing to ``PME_STATUS``. The same expiry
clears the record of the message sent, which is what keeps a late PME_TO_Ack from arming L2/L3 Ready.

The always-on controller holds L1.2 for 300 always-on cycles before its own exit may assert CLKREQ#,
which covers T_POWER_OFF and T_L1.2 without a separate entry state. On any exit from L1.2 it stays in its
power-on state for T_POWER_ON plus T_COMMONMODE, counted in microseconds of the always-on clock, before it
acknowledges the link shell's wake request, and the shell lowers ``phy_pm_req_o`` only after that
acknowledgement. Both times are clamped below at the port's own 10 microseconds, so a register left at
zero cannot shorten them. An endpoint's CLKREQ# assertion skips the stay. A link that leaves L1 without
an exit, because it went down, ends L1.2 at once with neither time, because there is no PHY exit left to
hold back and the substate would otherwise outlive the link.

Two gates on the host clock complete the port. The tracker gate is open while ``onx_tag`` holds work or a
request or completion is offered to it. The port gate covers the outbound queues, the host side of the
inbound queues, completion delivery and the inbound dispatcher. It is open while the link clocks run,
because the link side fills the inbound queues and drains the outbound ones and the host side learns of
that only through synchronized pointers and restart flags, so in practice it closes only in L1. It is
also open while a valid is offered to any of these units, a queue restart, a containment or a link reset
is in progress, the inbound queues hold an entry or owe the link side an event, completion delivery holds
a completion, or the dispatcher holds a request or still awaits the completion pulse of a write or MSI.
Both gates stay open for ``HOST_HOLD`` (16) host cycles after the last of these, and a valid opens either
gate in the cycle it is offered, so no handshake is delayed. A pulse into a stopped unit would be lost, so
no unit behind a host gate takes a pulse while it can be closed. The link configuration word, the status
word, containment and the power manager's own host logic stay on the free-running host clock, because
they follow register writes or are read by software.

The shared host units in ``onx_top`` (the AXI master, the completion builder, the MSI and interrupt logic
and the request slices in front of the AXI master) sit behind one more gate. Their requests come only from
the ports' dispatchers and their completion pulses go back to them, so the gate is open while any port gate
is open, while any of these units holds a request, a burst or a completion slot, owes a write response or an
event, or has a virtual wire to clear, and for ``HOST_HOLD`` host cycles after. It therefore closes only
when every port is idle in L1. The AXI slave and the register block stay on the free-running host clock,
because they face the host's AXI and APB masters.
