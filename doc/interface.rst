Onyx-RC interface specification
================================

Onyx-RC is a PCI Express 4.0 root complex with ``NUM_PORTS`` x4 root ports behind one AXI4 host bridge.
The SoC reaches it through a 256-bit AXI4 slave (outbound MMIO and ECAM configuration), a 256-bit AXI4
master (inbound DMA), a write-only AXI4 side port for MSI doorbells, an APB4 register port and level
interrupts. Each root port connects to a physical-layer model through a 128-bit packet interface that
carries whole TLPs and DLLPs. This document specifies what is seen at those ports and in the registers.
Everything needed to build a reference model of the block is given here, once.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_PORTS``
     - 1 to 4
     - 2
     - Root ports
   * - ``NUM_TAGS``
     - 32 to 256, power of two
     - 256
     - Outstanding non-posted requests per port
   * - ``REPLAY_BYTES``
     - 2048 to 16384, power of two
     - 8192
     - Replay buffer per port
   * - ``MAX_PAYLOAD_BYTES``
     - 128, 256 or 512
     - 512
     - Largest Max_Payload_Size supported (Device Capabilities)
   * - ``VENDOR_ID``, ``DEVICE_ID``, ``REVISION_ID``, ``CLASS_CODE``
     - 16, 16, 8, 24 bits
     - ``16'hffff``, ``16'h0000``, ``8'h00``, ``24'h060400``
     - Identification of every root port. The integrator must set ``VENDOR_ID``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset (active low, asynchronous)
     - Logic
   * - ``aclk_i``
     - 533 MHz
     - ``aresetn_i``
     - AXI slave, AXI master, MSI port, APB, host side of every port
   * - ``link_clk_i``
     - 500 MHz, shared by all ports
     - ``link_rst_ni``
     - Packet interfaces, data link layer, flow control and link power management of every port
   * - ``aon_clk_i``
     - 50 MHz
     - ``aon_rst_ni``
     - ``clkreq_n``, ``perst_n``, ``wake_n``, L1 substates, ``wake_o``

The clocks are unrelated. Each reset is asserted asynchronously and released synchronously inside the block.
Any reset may be asserted at any time, alone or together with the others.

While a domain is in reset, no port of that domain accepts a transfer: ``s_axi_awready_o``,
``s_axi_wready_o``, ``s_axi_arready_o``, ``apb_pready_o``, ``m_axi_*valid_o``, ``msi_*valid_o`` are low
during host reset, and ``phy_tx_valid_o`` is low during link reset. ``apb_pready_o`` stays low during host
reset, so an APB access waits.

A reset of one domain alone has these effects.

Host reset alone
  All host-side state is lost, including the registers, which return to their reset values. Each port sees
  the host side in reset and is contained with reason ``HOST_RESET``. The link is disabled and nothing is
  forwarded until software enables the port again.

Link reset alone
  All link-side state is lost. The host side treats each port's link side in reset as a containment trigger
  with reason ``LINK_RESET``. Every outstanding AXI request to the port is answered with an error response
  and new requests to the port are answered at once, as for any contained port.

Always-on reset alone
  ``perst_n_o`` is asserted (its reset value), ``clkreq_n_oe_o`` is released and the L1 substate controller
  returns to idle. The endpoint is therefore reset and the link goes down. Each port is contained with
  reason ``LINK_DOWN``.

A port leaves every reset contained, with link training disabled, until software clears its containment
status and sets ``PORT_CTRL.ENABLE``. Every crossing between two domains restarts empty when either domain
is reset. An inbound write burst that is open on ``m_axi`` when its port's link side is reset keeps the
beats whose data the host side already holds, and is completed with ``WSTRB`` zero beats up to ``WLAST``.

Ports
-----

Per-port signals are packed arrays with the port index as the outer dimension, for example
``phy_tx_data_o[NUM_PORTS-1:0][127:0]``.

Clocks, resets and test
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``aclk_i``, ``aresetn_i``
     - 1
     - in
     - Host clock and reset
   * - ``link_clk_i``, ``link_rst_ni``
     - 1
     - in
     - Link clock and reset
   * - ``aon_clk_i``, ``aon_rst_ni``
     - 1
     - in
     - Always-on clock and reset
   * - ``test_mode_i``
     - 1
     - in
     - Forces every clock gate open and bypasses the reset synchronizers. Tied low in operation, because
       the block does not operate normally while it is set.

AXI4 slave (host clock)
~~~~~~~~~~~~~~~~~~~~~~~

Standard AXI4 signals with prefix ``s_axi_`` and suffix ``_i`` or ``_o``: ``awid`` (8), ``awaddr`` (48),
``awlen`` (8), ``awsize`` (3), ``awburst`` (2), ``awlock`` (1), ``awcache`` (4), ``awprot`` (3), ``awqos``
(4), ``awvalid``, ``awready``, ``wdata`` (256), ``wstrb`` (32), ``wlast``, ``wvalid``, ``wready``, ``bid``
(8), ``bresp`` (2), ``bvalid``, ``bready``, and the same read channels ``ar*`` and ``rid`` (8), ``rdata``
(256), ``rresp`` (2), ``rlast``, ``rvalid``, ``rready``. ``awcache``, ``awprot``, ``awqos`` and their read
counterparts are ignored.

AXI4 master (host clock)
~~~~~~~~~~~~~~~~~~~~~~~~

Prefix ``m_axi_``: ``awid`` (6), ``awaddr`` (48), ``awlen`` (8), ``awsize`` (3, always 5), ``awburst``
(2, always INCR), ``awlock`` (0), ``awcache`` (4), ``awprot`` (3), ``awvalid``, ``awready``, ``wdata``
(256), ``wstrb`` (32), ``wlast``, ``wvalid``, ``wready``, ``bid`` (6), ``bresp`` (2), ``bvalid``,
``bready``, ``ar*`` as for ``aw*``, ``rid`` (6), ``rdata`` (256), ``rresp`` (2), ``rlast``, ``rvalid``,
``rready``.

MSI side port (host clock)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Write-only AXI4 with prefix ``msi_``: ``awid`` (2, the port), ``awaddr`` (48), ``awlen`` (0), ``awsize``
(2), ``awburst`` (INCR), ``awuser`` (18), ``awvalid``, ``awready``, ``wdata`` (32), ``wstrb`` (4),
``wlast``, ``wvalid``, ``wready``, ``bid`` (2), ``bresp`` (2), ``bvalid``, ``bready``. ``awuser`` is
{port[1:0], requester ID[15:0]}, the device ID the interrupt controller uses.

APB4 register port (host clock)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i`` (16), ``apb_pwdata_i`` (32),
``apb_pstrb_i`` (4), ``apb_pprot_i`` (3), ``apb_pready_o``, ``apb_prdata_o`` (32), ``apb_pslverr_o``.
Accesses are 32-bit and word aligned. ``apb_pslverr_o`` is asserted for an address that holds no register.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Clock
     - Meaning
   * - ``irq_intx_o``
     - 4
     - host
     - INTA to INTD after swizzle, level
   * - ``irq_err_o``
     - ``NUM_PORTS``
     - host
     - Port error interrupt, level
   * - ``irq_pme_o``
     - ``NUM_PORTS``
     - host
     - Port PME and link PM interrupt, level
   * - ``wake_o``
     - 1
     - always-on
     - High while any port's ``wake_n_i`` is asserted and its wake enable is set

Packet interface (link clock, per port)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``phy_tx_valid_o``, ``phy_tx_ready_i``
     - 1
     - out, in
     - Transmit handshake. The PHY may hold ready low at any time. An offered beat stays offered and
       unchanged until it is taken or the link goes down or is flushed for containment, except a
       PM_Request_Ack DLLP, which is withdrawn (valid falls without ready) in the cycle after ready is low
       while ``phy_pm_req_o`` requests L1 or L2/L3 Ready.
   * - ``phy_tx_data_o``
     - 128
     - out
     - Four dword lanes, lane 0 in bits 31:0
   * - ``phy_tx_sop_o``, ``phy_tx_eop_o``
     - 1
     - out
     - First and last beat of a TLP. A DLLP beat has both set.
   * - ``phy_tx_dllp_o``
     - 1
     - out
     - The beat is a DLLP
   * - ``phy_tx_last_dws_o``
     - 3
     - out
     - Valid dwords in the last beat of a TLP, 1 to 4
   * - ``phy_tx_nullify_o``
     - 1
     - out
     - Meaningful only on a beat with ``phy_tx_valid_o`` and ``phy_tx_eop_o`` set and ``phy_tx_dllp_o``
       clear. When set, the TLP that ends on that beat is nullified and the PHY ends it with EDB instead of
       END (see Data link layer).
   * - ``phy_rx_valid_i``, ``phy_rx_data_i``, ``phy_rx_sop_i``, ``phy_rx_eop_i``, ``phy_rx_dllp_i``, ``phy_rx_last_dws_i``
     - as transmit
     - in
     - Receive beats. There is no ready: the block takes one beat every cycle. ``phy_rx_valid_i`` may be
       low between two beats of one packet.
   * - ``phy_rx_error_i``
     - 1
     - in
     - With the last beat: the packet had a framing error and is discarded
   * - ``phy_rx_nullify_i``
     - 1
     - in
     - Meaningful only on a beat with ``phy_rx_valid_i`` and ``phy_rx_eop_i`` set and ``phy_rx_dllp_i``
       clear. When set, the TLP that ends on that beat was ended with EDB instead of END (see Data link
       layer).
   * - ``phy_link_up_i``
     - 1
     - in
     - The LTSSM is in L0, L0s, L1 or Recovery with the link trained
   * - ``phy_link_state_i``
     - 4
     - in
     - LTSSM state, encoding ``link_state_e`` below
   * - ``phy_link_speed_i``, ``phy_link_width_i``
     - 3, 3
     - in
     - Negotiated speed (1 to 4 for 2.5 to 16 GT/s) and width (1, 2 or 4 lanes)
   * - ``phy_link_disable_o``
     - 1
     - out
     - Hold the link down (no training). High while the port is contained or not enabled, and while Link
       Disable or Secondary Bus Reset is set in its configuration space.
   * - ``phy_retrain_o``, ``phy_retrain_ack_i``
     - 1
     - out, in
     - Retrain request, held until acknowledged. The acknowledge is a one-cycle pulse given when the link
       returns to L0 from Recovery. A request made while one is held (``PORT_CTRL.RETRAIN``, Retrain Link
       or a replay rollover) is merged into it.
   * - ``phy_pm_req_o``
     - 2
     - out
     - Power state request: 0 none (L0), 1 L0s, 2 L1, 3 L2/L3 Ready. Returning to 0 requests exit.
   * - ``phy_pm_ack_i``
     - 1
     - in
     - The requested state was entered (transmitter in electrical idle)
   * - ``clkreq_n_i``, ``clkreq_n_oe_o``
     - 1
     - in, out
     - Open-drain CLKREQ#: the block pulls the line low while ``clkreq_n_oe_o`` is high. Always-on clock.
   * - ``perst_n_o``
     - 1
     - out
     - PERST#, always-on clock, low during always-on reset and while ``PORT_CTRL.PERST_RELEASE`` is clear
   * - ``wake_n_i``
     - 1
     - in
     - WAKE#, asynchronous

``link_state_e``: 0 Detect, 1 Polling, 2 Configuration, 3 L0, 4 Recovery, 5 L0s, 6 L1, 7 L2, 8 Disabled,
9 Hot Reset.

Packet format
-------------

Every dword on the packet interface is in wire byte order: the first byte on the wire is in bits 7:0 of its
lane. A packet starts in lane 0 of a beat and lanes are filled in order.

A TLP occupies consecutive beats from ``sop`` to ``eop``:

#. A sequence dword. Byte 0 is {4'b0000, sequence[11:8]}, byte 1 is sequence[7:0], bytes 2 and 3 are zero.
#. The TLP header and payload dwords, header byte 0 ({Fmt, Type}) in byte 0 of the first of them.
#. The LCRC dword, computed as PCI Express defines it over the two sequence bytes and every TLP byte, in
   wire order.

``last_dws`` gives the dwords of the last beat (1 to 4). ``phy_tx_valid_o`` may be low between two beats of
one TLP, so the PHY must not start a TLP on the wire before it holds enough of it. A TLP of N dwords (header plus payload) takes
ceil((N + 2) / 4) beats, so a 256-byte memory write with a 4-dword header takes 18 beats.

A DLLP occupies one beat with ``sop``, ``eop`` and ``dllp`` set: bytes 0 to 3 hold the DLLP and bytes 4 and 5
its CRC-16 as PCI Express defines them, in wire order. The other bytes are zero and ``last_dws`` is 2.

The block sends DLLPs only between TLPs and always gives Ack and Nak priority over InitFC and UpdateFC, and
those priority over PM DLLPs. Received beats may arrive back to back with no idle cycle between packets.

Outbound requests
-----------------

Address decode
~~~~~~~~~~~~~~

Each AXI request is decoded by its start address.

#. If ``ECAM_CTRL.ENABLE`` is set and the address is within the 256 MiB at ``ECAM_BASE``, it is a
   configuration access (see below).
#. Otherwise the lowest-numbered enabled window with ``AXI_BASE <= address < AXI_BASE + 2^SIZE`` takes it.
   The PCIe address is ``PCIE_BASE + (address - AXI_BASE)`` and the request goes to the window's port with
   the window's relaxed ordering (RO) and no snoop (NS) attributes. ``SIZE`` is at least 12, and the bits of
   ``AXI_BASE`` and ``PCIE_BASE`` below ``SIZE`` are ignored, so every window is aligned to ``2^SIZE``.
#. Otherwise the address is unmapped.

A burst is decoded by its start address only, so a burst that runs past the end of its window is forwarded
whole. Software must not issue such bursts.

Memory writes
~~~~~~~~~~~~~

A write burst to a window becomes memory write (MWr) TLPs on its port. The requester ID is {root bus, port
index, function 0}, the traffic class is 0, the tag is 0 and the attributes are the window's RO and NS. The
header has 3 dwords when every address of the TLP is below 4 GiB, otherwise 4 dwords.

The bytes written are the bytes whose ``WSTRB`` bits are set, at the addresses their beats select (narrow
bursts included). They are split into TLPs as follows, walking the dwords of the burst in address order:

* A dword with no byte enabled is not sent and ends the current TLP.
* A TLP never crosses an address that is a multiple of the port's Max_Payload_Size.
* A TLP of one dword carries any non-zero byte enable pattern.
* A TLP of two dwords that starts on an 8-byte boundary carries any non-zero first and last byte enables.
* In any other TLP the first dword's enabled bytes are contiguous and reach byte 3 (1000b, 1100b, 1110b or
  1111b), every middle dword is fully enabled, and the last dword's enabled bytes are contiguous from byte 0
  (0001b, 0011b, 0111b or 1111b). Where a dword breaks this rule, the current TLP ends before it and the
  dword starts the next TLP.
* Each TLP is as long as these rules allow.

The B response is OKAY and is given once every TLP of the burst is committed to the port's outbound posted
queue, which is before any of them is sent. Writes are posted, so an OKAY B says nothing about delivery.

Memory reads
~~~~~~~~~~~~

A read burst to a window becomes memory read (MRd) TLPs on its port, with the same requester ID, traffic
class and attributes as writes. The bytes read are the contiguous range covered by the burst's beats. The
range is split so that no TLP crosses an address that is a multiple of the port's Max_Read_Request_Size.
Byte enables select exactly the bytes of the range.

Each TLP's tag is unique among the port's outstanding requests (see Tags). The R beats of the burst return
the bytes in AXI order. In each beat only the bytes that the beat's address and size select are defined.

Configuration accesses
~~~~~~~~~~~~~~~~~~~~~~

In the ECAM region, address bits 27:20 give the bus, 19:15 the device, 14:12 the function and 11:2 the
dword register number. A configuration access must be a single INCR beat with ``AxSIZE`` at most 2 whose
bytes lie within one dword. Any other access to the ECAM region gets SLVERR, whatever its strobes. The
enabled bytes of a write are its ``WSTRB`` bits within the dword, and those of a read are the bytes its size
and address select.

.. list-table::
   :header-rows: 1

   * - Bus
     - Read
     - Write
   * - The root bus (``ECAM_CTRL.ROOT_BUS``)
     - Device d < ``NUM_PORTS``, function 0: port d's root port configuration space. Any other device or
       function: all-ones, OKAY.
     - Same target. Writes to any other device or function are dropped with OKAY.
   * - A port's secondary bus
     - Device 0: CfgRd0 to the port. Any other device: all-ones, OKAY.
     - Device 0: CfgWr0. Any other device: dropped, OKAY.
   * - Above a port's secondary bus, up to its subordinate bus
     - CfgRd1 to the port
     - CfgWr1 to the port
   * - Any other bus
     - All-ones, OKAY
     - Dropped, OKAY

Configuration writes are non-posted. The B response is given when the completion returns. A
configuration write whose byte enables are all zero sends no TLP and gets OKAY.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Read response
     - Write response
   * - Completed normally
     - OKAY with data
     - OKAY
   * - Unmapped address
     - DECERR, all-ones data
     - DECERR
   * - FIXED or WRAP burst to a window or the ECAM region
     - SLVERR, all-ones, nothing forwarded
     - SLVERR, nothing forwarded
   * - Exclusive access (``AxLOCK`` set)
     - Performed as a normal access, OKAY (an exclusive failure)
     - Performed as a normal access, OKAY
   * - Target port contained, not enabled, or its data link not active
     - SLVERR, all-ones, answered at once
     - W beats accepted and discarded, then SLVERR
   * - Completion with UR or CA status for a memory read
     - SLVERR, all-ones, on the beats of that MRd's bytes not yet returned. The burst's other MRd return
       their data.
     - (not applicable)
   * - Poisoned completion for a memory read
     - SLVERR, all-ones, on the beats its data covers
     - (not applicable)
   * - Completion with UR or CA status, or poisoned, for a configuration request
     - OKAY, all-ones
     - SLVERR
   * - Completion timeout
     - SLVERR, all-ones, for every beat of the burst not yet returned
     - SLVERR (configuration write)
   * - Configuration Request Retry Status
     - Reissued up to ``CRS_CTRL.LIMIT`` times, then OKAY with all-ones. A Vendor ID read (register 0 with
       bytes 0 and 1 enabled) when CRS Software Visibility is enabled in Root Control returns 0001h in bytes 0
       and 1 and all-ones in bytes 2 and 3, OKAY, without retry.
     - Reissued up to ``CRS_CTRL.LIMIT`` times, then SLVERR
   * - Containment while the request is outstanding
     - SLVERR, all-ones, for every beat not yet returned
     - SLVERR (a write whose W beats are partly accepted has the rest accepted and discarded first)

When ``PORT_CTRL.ERR_OKAY`` is set for the target port, every SLVERR in this table for that port becomes OKAY
with all-ones read data. DECERR is never changed.

Ordering and limits
~~~~~~~~~~~~~~~~~~~

* Responses with the same ID return in the order the requests were accepted. R bursts of different IDs may
  return in any order, but the beats of one burst are never interleaved with another.
* An AR or AW whose ID still has responses owed by a different target is held inside the block, and its
  request is not forwarded to its target until those responses have been given. The targets are each port,
  the root-bus configuration space and the error responder. A held AR may be accepted on the AXI channel
  before then. A held AW is accepted, and its W beats are taken, when its burst has at most four beats or
  goes to the error responder and no other AW is held. Otherwise it is accepted once its ID is free.
* While an AW is held, a later AW of the same ID is not accepted, and neither is a later AW to the same
  queue: a memory write to the same port, a configuration write to the same port, or a root-bus
  configuration write.
* An AR is accepted only while the R beats owed for all accepted reads stay at or below 1,024 after it.
* An AW is accepted only while the W beats owed for all accepted writes stay at or below 1,024 after it, only
  when its port's outbound posted queue has space reserved for the whole burst, and, for a configuration
  write, only while its port has fewer than four configuration writes whose B has not been given. The
  block decodes an AW before it accepts it, one AW at a time, so the W beats of an accepted AW never wait on
  a link or on another target's response. Up to two W beats may be taken before their AW is accepted.
* At most ``NUM_TAGS`` non-posted requests per port are outstanding on the link, and at most 32 with 5-bit
  tags (see Tags and completion timeout).
* Error responses have strict priority over normal responses on R and B. A normal B already presented and
  one queued behind it, or an R burst already started, may still go first.

Outbound TLPs of one port leave in this order:

* Posted writes leave in the order their AWs were accepted.
* A memory read or configuration request accepted after the B of a write to the same port leaves after every
  TLP of that write. Requests accepted before that B are unordered with the write.
* Non-posted requests of one AXI channel to one port leave in the order they were accepted, while a read
  and a configuration write are unordered.
* Completions to inbound reads never pass earlier outbound posted writes unless the completion has RO set.
* Posted writes may pass non-posted requests and completions that are blocked.
* PME_Turn_Off leaves after every TLP of every write whose B was given before the ``PME_CTRL.TURN_OFF``
  write (see PME_Turn_Off and PME_TO_Ack). Its order with later requests is free.

Two AXI requests to one address with different IDs are unordered unless the second was issued after the
first's response. Two requests to different ports are never ordered.

Settings and requests in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request accepted on ``s_axi`` after the APB write that changes a window, an ECAM register or a port's
``PORT_CTRL``, ``CPL_TIMEOUT`` or ``CRS_CTRL`` has completed is handled with the new value. The same holds for
a request accepted after the B of a configuration write that changes a field of the root port's configuration
space, such as Max_Payload_Size, Max_Read_Request_Size, the Device Control enables, Completion Timeout Value
or Link Disable. A request accepted before that point may be handled with either value, and each of its TLPs
with either. A request that is outstanding while its completion timeout changes times out no earlier than the
smaller of the two values allows and no later than the larger allows.

When software clears ``PORT_CTRL.ENABLE``, or sets Link Disable or Secondary Bus Reset, while requests to
the port are outstanding, each of them still gets exactly one response. A non-posted request gets its
completion if one arrives first and otherwise the completion timeout response. Posted writes that are still
queued when the link goes down are discarded, because the endpoint behind the link is being reset or
disabled.

Inbound requests
----------------

A TLP received on a port is handled by type.

.. list-table::
   :header-rows: 1

   * - Received
     - Action
   * - MWr, address below 2^48, with no byte in the MSI range
     - Written to ``m_axi``
   * - MWr in the MSI range (``MSI_BASE`` to ``MSI_LIMIT``, inclusive) of exactly one dword, while
       ``MSI_CTRL.ENABLE`` is set
     - Forwarded on the MSI side port. Any other write with a byte in the range, of another size or
       starting below ``MSI_BASE``, is an unsupported request: dropped and logged.
   * - MRd, address below 2^48, length at least one byte
     - Read from ``m_axi`` and returned as completions
   * - MRd of length 1 dword with byte enables zero (zero-length read)
     - No AXI read. A completion with one dword of undefined data (byte count 1) is returned once every
       earlier posted write from the port has its B response.
   * - MWr or MRd at or above 2^48 or with an AT field other than 00b, IO, configuration, atomic, locked
       or any other request
     - Posted: dropped and logged as unsupported. Non-posted: a completion with UR status.
   * - Poisoned MWr
     - Dropped and logged (advisory)
   * - Completion
     - Matched against the port's outstanding requests
   * - Message
     - See Messages

The port must have ``Bus Master Enable`` set in its Command register for any inbound request to be
forwarded. While it is clear, posted requests are dropped and non-posted requests get UR.

A TLP whose first beat arrives after the APB write that changes the MSI range has completed, or after the B
of the configuration write that changes Bus Master Enable, is handled with the new value. A TLP that was in
flight at that point may be handled with either value.

Memory writes and reads on the AXI master
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each inbound request is split into AXI bursts that are 32-byte aligned in size (``AxSIZE`` 5), at most 256
bytes long and never cross a 256-byte boundary (so never a 4 KiB boundary). ``WSTRB`` selects exactly the
bytes of the TLP. ``AxCACHE`` is 0011b when the No Snoop attribute is clear and 0000b when it is set;
``AxPROT`` is 010b.

Read bursts use IDs 0 to 63, each owned by one burst until its last R beat; the IDs are split evenly
between ports (with ``NUM_PORTS`` = 2, port 0 uses 0 to 31 and port 1 uses 32 to 63). Every posted write of
port p uses AWID p. At most 64 read bursts and 32 write bursts are outstanding. When ``PORT_CTRL.STRICT_WRITE``
is set, an AW of that port is issued only after every earlier inbound write request of the port has its B
responses. The bursts of one request may overlap.

Completions are returned to the requester with completer ID {root bus, port, 0}, the request's tag (all 10
bits), traffic class, RO and NS, and IDO while IDO Completion Enable is set. Completion data is split so that
no completion carries more than Max_Payload_Size bytes and every completion but the last ends on a 64-byte
boundary of the address. The split is otherwise free (consecutive pieces may be merged up to
Max_Payload_Size).

A read burst with ``RRESP`` other than OKAY ends the request with a completion with CA status for the
remaining bytes. A write burst with ``BRESP`` other than OKAY is logged as an error of the port.

Messages
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Message
     - Action
   * - Assert_INTx and Deassert_INTx
     - Set and clear the port's virtual wire for pin x. The wire for pin n of port p drives
       ``irq_intx_o[(n + p) mod 4]``; each output is the OR of its wires. Applied only after every earlier
       posted request from the port has completed on ``m_axi``. Every wire of a port is deasserted while its
       data link is down or the port is contained.
   * - PM_PME
     - Sets ``PME_STATUS.PME`` and records the requester ID, after earlier posted requests complete
   * - PME_TO_Ack
     - Sets ``PME_STATUS.TO_ACK``, after earlier posted requests complete
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL
     - Set the matching bit of ``ROOT_ERR_STATUS`` and record the requester ID
   * - LTR
     - Records the snoop and no-snoop latency values and their requirement bits in ``LTR_STATUS``
   * - Any other message
     - Dropped silently (vendor type 1 and unlock) or logged as unsupported (among them Vendor_Defined
       Type 0, Set_Slot_Power_Limit and PM_Active_State_Nak)

Ordering of inbound traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Posted writes of one port are written on ``m_axi`` in the order received and, because they share one
  AWID, the SoC observes them in that order.
* A memory read is issued on ``m_axi`` only after every earlier posted write of the port has its B
  response, unless the read has the IDO attribute and a requester ID different from each pending write.
* An MSI write, a message and a zero-length-read completion wait in the same way (without the IDO
  exception).
* Read data from a completion to an MMIO read is returned on ``s_axi`` only after every posted write that
  the port received before that completion has its B response, unless the completion has RO set, or has
  IDO set and a completer ID different from every pending write's requester ID.
* Requests of different ports are unordered on ``m_axi`` and on the MSI side port, also when they write
  one address. Each port has its own read IDs and its own share of the completion buffer, so a port whose
  link is slow or stalled does not hold back the other ports' reads, and every port's writes and MSI
  writes keep moving while another port streams.

Flow control
------------

Each port advertises these receive credits in InitFC1 and InitFC2.

.. list-table::
   :header-rows: 1

   * - Class
     - Header credits
     - Data credits
   * - Posted
     - 32
     - 256 (4 KiB)
   * - Non-posted
     - 32
     - infinite (0)
   * - Completion
     - infinite (0)
     - infinite (0)

A received TLP that exceeds the credits advertised and not yet returned is a receiver overflow: it is
dropped and logged as fatal. Credits are returned in UpdateFC DLLPs in the amount each TLP consumed, once
its space is freed on the host side. An UpdateFC for a class is sent when the credits freed since the last
one reach 8 headers or 64 data credits, when credits return to a class that had none left at the partner,
and every 8,192 link cycles. Transmit credits are those the partner advertised, and the block never starts
a TLP without all the header and data credits it needs.

Data link layer
---------------

Sequence numbers, Ack and Nak, replay, the replay timer and ``REPLAY_NUM`` follow PCI Express. The replay
timer limit is ``REPLAY_TIMEOUT`` link cycles and the Ack latency limit is ``ACK_LATENCY`` link cycles. After
four replays of one TLP the port requests a retrain on ``phy_retrain_o``. A new TLP waits while the replay
buffer lacks room for it or 2,048 TLPs are unacknowledged.

A TLP whose host-side source restarts while the TLP is being sent (a restart of the outbound crossing) is
ended early and nullified, as PCI Express allows a transmitter to do. It keeps the length its header gives,
and the payload after the point of the restart is zero filler. The port sends it as follows.

* ``phy_tx_nullify_o`` is set on its last beat, and the PHY ends it with EDB instead of END.
* Its LCRC field holds the bitwise inverse of the LCRC computed over its sequence bytes and every TLP byte
  sent.
* It carries the sequence number that the next TLP will also carry, because it consumes none.
* It is not kept in the replay buffer, so no replay resends it, and it neither starts nor restarts the
  replay timer.

The link partner discards a nullified TLP silently. It sends no Nak, counts no bad TLP and does not
advance NEXT_RCV_SEQ. A nullified TLP also consumes no credits at the receiver (CREDITS_RECEIVED is not
advanced), so the port returns to its own transmit credits the header credit and the data credits it
committed for the TLP. CREDITS_CONSUMED of the TLP's class drops by that amount, which is one header credit
and, for a TLP with data, ceil(Length / 4) data credits, with a Length field of 0 meaning 1,024 dwords. The
returned credits can be used by the next TLP.

A received TLP is checked on its last beat as follows, in this order.

.. list-table::
   :header-rows: 1

   * - Last beat and LCRC
     - Action
   * - ``phy_rx_error_i`` set (framing error), whatever ``phy_rx_nullify_i`` gives
     - Discarded and a Nak is scheduled. No error is logged, because the PHY reports its own receiver
       errors.
   * - ``phy_rx_nullify_i`` set and the LCRC field is the bitwise inverse of the computed LCRC
     - Nullified: discarded silently
   * - ``phy_rx_nullify_i`` set and any other LCRC field
     - Bad TLP: discarded, a Nak is scheduled and a bad TLP is counted (code 8 and ``ERR_COUNT``)
   * - ``phy_rx_nullify_i`` clear and a wrong LCRC, or a TLP of one beat
     - Bad TLP, as above
   * - Good LCRC and the sequence number is NEXT_RCV_SEQ
     - Passed to the transaction layer, NEXT_RCV_SEQ advances and an Ack becomes owed
   * - Good LCRC and a sequence number of an earlier TLP (duplicate)
     - Discarded and an Ack is scheduled at once
   * - Good LCRC and any other sequence number
     - Bad TLP, as above

A nullified TLP is dropped before its sequence number is looked at. It sends no Ack or Nak, counts no
error and leaves NEXT_RCV_SEQ and any scheduled Nak as they were, so the link partner never replays
because of it. Like every TLP the receiver discards, it consumes no receive credits.

Tags and completion timeout
---------------------------

Every non-posted request takes a slot of its port's tracker when it is queued for the link. The slot is
freed once every completion of the request has arrived and its response is queued for ``s_axi``, shortly
before it is given. A slot whose request timed out or was outstanding when the port was contained is held
for longer (see below). The tag width follows the requester enables of the root port's PCI Express
capability.

.. list-table::
   :header-rows: 1

   * - Tag width
     - Enables
     - Tag
     - Requests outstanding at most
   * - 10 bits
     - 10-Bit Tag Requester Enable set
     - {generation, slot}, Tag[9:8] never 00b
     - ``NUM_TAGS``
   * - 8 bits
     - Extended Tag Field Enable set, 10-Bit Tag Requester Enable clear
     - Slot, below ``NUM_TAGS``
     - ``NUM_TAGS``
   * - 5 bits
     - Both clear, as after reset
     - Slot, below 32
     - 32

The slot is log2(``NUM_TAGS``) bits. With 10-bit tags the generation fills the rest of the 10 bits, and
generations that make Tag[9:8] equal 00b are never used. With 8-bit and 5-bit tags the tag is the slot
number, so Tag[9:8] is 00b, and 5-bit tags use slots 0 to 31 only. A slot's generation advances each time
the slot closes, and freed slots are reused in the order they were freed. After reset the slots are taken in
order from slot 0, each at the lowest generation, so the first 10-bit tags are 100h, 101h and so on. With
10-bit tags a slot's tag repeats only after 768 / ``NUM_TAGS`` reissues.

A change of the enables takes effect only when no slot is in use, that is when no request is outstanding and
no slot is held. Until then requests keep the old width. While a change waits, no read burst or
configuration request starts, but the remaining requests of a read burst whose first request has already
been issued are issued with the old width. When the change takes effect the slot order and the generations
restart as after reset, and the waiting requests are issued with the new width. A change that is reversed
before it takes effect has no effect. A read or configuration access accepted on ``s_axi`` after the B
response of the configuration write that changed the enables is therefore issued with the new width. The
PCI Express Base Specification leaves a change with requests outstanding undefined, and an operating system
sets the enables before the port carries traffic.

A request times out when no completion has finished it ``CPL_TIMEOUT`` microseconds after it was queued
for the link. The timeout is declared after that time and at most one microsecond (``TICK`` host cycles)
plus ``NUM_TAGS`` host cycles later. A timed-out slot is not reused until more than one further timeout
period has passed. A slot whose request was outstanding when the port was contained is not reused until
more than one timeout period after containment began. A completion and the timeout of its request never
both take effect: whichever reaches the tracker first decides the response. A completion that arrives after
its request timed out is dropped and logged as unexpected unless its slot has since been reissued with the
same tag, which the hold and, with 10-bit tags, the generation prevent for the times given above.

A completion is unexpected when no outstanding request has its tag (all 10 bits are compared, whatever the
width), when its requester ID is not the root port's, or when its byte count, lower address or length do not
fit the request. Unexpected completions are dropped and logged (advisory).

A completion that arrives while a posted TLP that the port received before it has not yet retired must wait
for that TLP before its data is returned (see Ordering of inbound traffic). Each port keeps up to 512 such
completions waiting for clearance, whatever their status, attributes or tag. The completions that the port's
outstanding requests call for stay within this limit, but repeated Configuration Request Retry Status and
completions that arrive after their request timed out can exceed it. A completion that is not yet clear when
512 completions of its port are already waiting is dropped whole and logged as an unexpected completion
(advisory, with its header), even when it belongs to an outstanding request. Its data is not written, so no
other request's data changes. A request whose completion was dropped this way gets the completion timeout
response, so a CPU load is always answered. Completion intake does not stop at this limit, so a dropped
completion is never reported as a receiver overflow and does not contain the port unless code 5 is made fatal
in ``ERR_SEVERITY``. The count falls as waiting completions become clear, and containment empties it.

Completions that were taken before they were clear, whether waiting or dropped, also count against a second
limit of 16,384 until they become clear. A completion that is not yet clear when that many are counted stays
in the inbound completion queue until one of them becomes clear. Completions behind it back up into the queue,
and one that arrives while the queue is full is a receiver overflow, which contains the port.

Errors and containment
----------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Default severity
   * - Malformed TLP, receiver overflow, flow control protocol error
     - Drop, log header
     - fatal
   * - Unsupported non-posted request
     - UR completion, log
     - non-fatal
   * - Unsupported posted request
     - Drop, log
     - non-fatal
   * - Poisoned write received
     - Drop, log
     - advisory
   * - Poisoned, UR or CA completion for an MMIO read
     - Error response (see Responses), log
     - non-fatal
   * - Completion timeout
     - Error response, log
     - non-fatal
   * - Unexpected completion, or a completion over the clearance limit
     - Drop, log
     - advisory
   * - Bad TLP, bad DLLP, replay rollover, replay timeout
     - Nak or drop, count
     - correctable
   * - ERR_COR, ERR_NONFATAL, ERR_FATAL received
     - ``ROOT_ERR_STATUS``, interrupt
     - as received
   * - Link down while enabled and not caused by software (Link Disable or Secondary Bus Reset) or after a
       PME_Turn_Off was sent through the port
     - Containment
     - fatal
   * - An outbound queue head waits longer than ``STALL_LIMIT``
     - Containment
     - fatal

Containment of a port is triggered by a fatal error, by a received ERR_FATAL or ERR_NONFATAL when enabled in
``CONTAIN_CTRL``, by link down (a fall of ``phy_link_up_i`` while the port's data link is active), by an
outbound stall, by a reset of another domain, or by software. A link that drops before its data link has
become active is trained again and contains nothing. The first link down after a PME_Turn_Off was sent through
the port still contains the port (``CONTAIN_STATUS[3]``) but logs no error. On a trigger the port disables the
link, stops forwarding in both directions, discards its outbound queues and replay buffer and every inbound
posted TLP not yet issued on ``m_axi``. The port may begin TLPs from its queues until ``phy_link_disable_o``
rises, and sends every TLP it has begun whole. Nothing received on the link after the trigger is forwarded,
also after a release that comes before the link goes down. Inbound requests received before the trigger are
discarded until the data link has been established again, however soon the port is released, and the
non-posted ones among them get no completion. Bursts already issued on ``m_axi`` complete normally and their
read data is dropped.

Every AXI request to a contained port is answered within 2,000 host cycles of the trigger, provided the
manager accepts responses and supplies W beats. For a request accepted after the trigger the bound counts
from its acceptance. An AW on the channel is not yet a request, and it may wait there behind an earlier
AW that waits for posted space or configuration write slots (see Ordering and limits). While a port
refuses, its AWs go to the error responder, so a held AW's queue no longer holds them back. A link-side trigger counts from the PHY event that causes it
(the fall of ``phy_link_up_i``, or the last beat of the TLP). Because AXI returns same-ID responses in order,
a request whose ID still has a response owed by another target is answered within 2,000 cycles of the later of
the trigger and that response. A posted write whose last W beat was accepted before the trigger may get OKAY
(it was committed to the outbound queue) or SLVERR, and either outcome is correct. A read gets its error
response from its first beat not yet returned. A read whose completions all reached the port before the
trigger may instead be answered whole with its data, because its beats may already be on their way to
``s_axi``. The port stays contained until software writes ones to clear every set bit of ``CONTAIN_STATUS``.
Link training is then allowed again if ``PORT_CTRL.ENABLE`` is set, but a release before the link has gone
down keeps ``phy_link_disable_o`` high until ``phy_link_up_i`` falls, because the data link layer restarts
only with the link. Tag generations advance on a trigger, so a late completion never matches a later request.

Software may clear ``CONTAIN_STATUS`` before every owed response has been given. Each request that was
outstanding at the trigger is still answered exactly once, as above, and requests accepted after the clear,
once the link is up again, are forwarded as on any enabled port. A containment always takes the data
link down, so from the release until the data link is active again the port answers every request that
reaches it, also one taken while the port was still contained, as a port whose data link is not active
(see the table above). A request taken between the clear and the link going down is therefore answered even
if the link never trains again, and holds up no request to another port. A request that reaches the port
once its data link is active again, while the port still discards what the containment left in its
outbound queues, is held until that discard has ended, and then forwarded.

Power management
----------------

ASPM L0s is entered by the transmitter after ``L0S_IDLE`` link cycles with nothing to send when enabled in
Link Control. ASPM L1 is requested by the endpoint. The port accepts it when ASPM L1 is enabled, no TLP has
been waiting for ``L1_IDLE`` link cycles and every TLP it sent is acknowledged; otherwise it answers
PM_Active_State_Nak and ignores further L1 requests for 2,048 link cycles. On acceptance the port blocks new
TLPs, sends any owed Ack and every freed credit in UpdateFC, then repeats PM_Request_Ack at most every 32
link cycles, and only into an empty transmit path, until the PHY reports electrical idle on
``phy_pm_ack_i``. While ``phy_pm_req_o`` requests L1 the port offers no TLP, and an Ack, Nak or UpdateFC
that becomes owed makes it return ``phy_pm_req_o`` to 0 and restart the wait. Once the PHY reports L1,
``phy_tx_valid_o`` stays low until ``phy_pm_req_o`` has returned to 0. A PM_Request_Ack that the PHY has
not taken when it lowers ready during the request is withdrawn (see Packet interface), so the PHY may start
its L1 entry at any point of the repeats. A Nak received during this sequence is replayed first and the
wait restarts. The handshake is abandoned after 16,384 link cycles
without L1, or when the PHY enters L1 and leaves it again while the port still waits.

Software-directed L1 (PM_Enter_L1 after the device is put in D1 to D3hot) follows the same rule.
PM_Enter_L23 gives L2/L3 Ready (``phy_pm_req_o`` = 3) when ``PME_CTRL[2]`` is set and the port has received
a PME_TO_Ack in time (see PME_Turn_Off and PME_TO_Ack) since it last sent PME_Turn_Off. Otherwise it is
handled as PM_Enter_L1. The PME_TO_Ack counts
from the cycle it passes the receive checks into the inbound posted queue, without waiting for the posted
requests ahead of it, whereas ``PME_STATUS.TO_ACK`` and its interrupt still wait for them (see Messages).
The next ``PME_CTRL.TURN_OFF`` write clears the receipt, and so does the data link going down or the port
being contained. The request that starts the handshake decides between L1 and L2/L3 Ready, but because the
endpoint repeats its request, a PM_Enter_L23 that meets the condition while ``phy_pm_req_o`` is still 0
also gives L2/L3 Ready. Inbound requests queued when the link enters L1 or L2/L3 Ready still complete on
``m_axi`` and take effect with the link in that state. L2/L3 Ready is left only when the link goes down.

L1 exits when either side has a TLP or DLLP to send (a DLLP that becomes due in L1 counts), when
``clkreq_n_i`` is asserted by the endpoint, on a retrain request, or on any host request that the port forwards to its link. A
configuration access to the root port's own header is answered by the register block and does not wake the link.
Credits that the host side frees while the link is in L1 need not cause an exit. The UpdateFC rules of Flow
control apply in L0 and L0s, so those credits are returned under them after the next exit. Nothing queued
is lost across L1.

L1 PM substates follow the ``L1SS_CTRL`` enables of the way L1 was entered: the PCI-PM enables after
PM_Enter_L1 and the ASPM enables after an accepted ASPM request. L2/L3 Ready has no substates. L1.1 is
allowed when its enable is set. L1.2 is allowed when its enable is set and, after ASPM entry only, the
latest LTR meets ``LTR_THRESHOLD``. An LTR meets the threshold when its snoop and no-snoop latencies each
meet it, and a latency whose requirement bit is clear meets every threshold. No LTR received counts as both
requirement bits clear, and the stored LTR is cleared when the link goes down. In L1 the port releases
``clkreq_n_oe_o`` when L1.1 or L1.2 is allowed. When the line is high (released by both sides) it enters
L1.2 if allowed, otherwise L1.1. A high shorter than one always-on cycle also counts, because the endpoint
may already have taken it as the entry. Exit is by either side asserting CLKREQ#, then the L1.2 exit times
below (after L1.2 only), then the PHY's return to L0. The port drives CLKREQ# again before it returns
``phy_pm_req_o`` to L0.

``PME_STATUS[2]`` (link PM event) is set once per assertion of WAKE# while wake is enabled. An assertion
that is already under way when ``PORT_CTRL.WAKE_ENABLE`` is set counts as one.

L1.2 timing
~~~~~~~~~~~

The always-on controller times L1.2 in cycles of the 50 MHz always-on clock (20 ns), following the L1 PM
Substates timing rules of the PCI Express Base Specification (section L1 PM Substates). Each programmed
time is used only when it is at least the port's own value in L1 PM Substates Capabilities.

.. list-table::
   :header-rows: 1

   * - Time
     - Value used
     - Always-on cycles
   * - Stay in L1.2 (T_POWER_OFF 2 us plus T_L1.2 4 us)
     - 6 us
     - 300
   * - T_POWER_ON
     - The larger of ``L1SS_CTRL.T_POWER_ON`` (also loaded from L1 PM Substates Control 2) and Port
       T_POWER_ON (10 us)
     - 50 per microsecond
   * - T_COMMONMODE
     - The larger of Common_Mode_Restore_Time in L1 PM Substates Control 1 and Port
       Common_Mode_Restore_Time (10 us)
     - 50 per microsecond

The port enters L1.2 in the always-on cycle in which it samples the CLKREQ# line high with L1.2 allowed,
two to four always-on cycles after the line rises. A host request that the port forwards to its link is an
exit cause at most 8 always-on cycles after its handshake on ``s_axi``. The times are measured on the pins as
follows, and the PHY model checks each of them.

* Stay. Once the line has been high for 4 always-on cycles, ``clkreq_n_oe_o`` does not rise (the port does
  not assert CLKREQ#) earlier than 300 always-on cycles after the line rose, whatever exit cause of its own
  arrives in that time. When an exit cause is already present, ``clkreq_n_oe_o`` rises at most 310 always-on
  cycles after the line rose. An exit cause that arrives before the port has sampled the line high makes it
  assert CLKREQ# at once, within 4 always-on cycles of the rise, and the link has then not entered L1.2.
  The link going down ends L1.2 at once.
* Endpoint exit. An endpoint that asserts CLKREQ# in L1.2 is followed at any time: ``clkreq_n_oe_o`` rises
  at most 5 always-on cycles after the line falls.
* Exit. ``phy_pm_req_o`` returns to 0 (the PHY is allowed to leave L1) no earlier than (T_POWER_ON +
  T_COMMONMODE) x 50 always-on cycles after the CLKREQ# line fell at the end of L1.2, and at most 8
  always-on cycles after that time. The line falls when either side asserts CLKREQ#, so for an exit of
  the port's own it falls with the rise of ``clkreq_n_oe_o``.

L1.1 has none of these times. After L1.1 ``phy_pm_req_o`` returns to 0 at most 12 always-on cycles after
the CLKREQ# line falls.

PME_Turn_Off and PME_TO_Ack
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write of one to ``PME_CTRL.TURN_OFF`` asks the port for one PME_Turn_Off (a broadcast message with the
root port's requester ID, no data). A write made while an earlier request still waits is merged into it.
A request made while
the data link is down, or still waiting when the data link goes down or the port is contained, is dropped.
A request made while the link is in L1 first takes the link out of L1.

PME_Turn_Off is a posted request. It leaves after every TLP of every memory write whose B handshake on
``s_axi`` came before the APB write of ``PME_CTRL.TURN_OFF`` completed, however long the endpoint withholds
posted credits. When the request reaches the link side, the port records the end of its outbound posted
queue, and the message is sent once every posted TLP up to that point has been handed to the data link
layer and the port holds a posted header credit for the message. The record can also take in writes
accepted in the few host cycles while the request crosses, and for a request made in L1 the writes
accepted before the link has left L1. Non-posted requests, completions and every other request accepted
after the write do not hold it, and their order against the message is free. A PM_Active_State_Nak that
becomes owed while PME_Turn_Off waits or is being sent is also sent exactly once, and the order of the two
messages is free.

With ``phy_tx_ready_i`` high and no replay under way, the first beat of PME_Turn_Off is on ``phy_tx`` at
most 128 link cycles after the latest of three events: the first link clock edge after the APB write
completed, the last beat on ``phy_tx`` of the last posted TLP it waits for, and the receipt of the UpdateFC
(or InitFC) that gives the posted header credit it needs. A steady stream of later requests does not
stretch this bound.

After PME_Turn_Off has been sent, the port waits ``PME_CTRL.TO_TIMEOUT`` x 100 microseconds for the
PME_TO_Ack. A value of 0 (the reset value) selects 10 ms. The time is counted in link cycles, 50,000 to
100 microseconds, from the cycle the message enters the data link layer. The PME_TO_Ack counts when it
passes the receive checks into the inbound posted queue, as for L2/L3 Ready, before the time is up. Both
latencies are short: the message enters the data link layer at most 64 link cycles before its first beat
is taken on ``phy_tx`` (while ``phy_tx_ready_i`` stays high), and the PME_TO_Ack is committed at most 64 link
cycles after its last beat on ``phy_rx``. With T the timeout in link cycles and F the cycle of the first
beat of PME_Turn_Off on ``phy_tx``, a PME_TO_Ack whose last beat arrives before F + T - 128 is always in
time, and one whose last beat arrives at or after F + T is always late.

When the time is up without a PME_TO_Ack, ``PME_STATUS.TO_TIMEOUT`` is set, which raises ``irq_pme_o`` while
``PME_CTRL[1]`` is set, and the turn-off ends. A PME_TO_Ack that arrives later still sets
``PME_STATUS.TO_ACK`` but no longer allows L2/L3 Ready, so a later PM_Enter_L23 is handled as PM_Enter_L1
until a new PME_Turn_Off is sent and answered in time. Software then goes on with the power-down as it would
after L2/L3 Ready (it asserts PERST# and removes power), or sends PME_Turn_Off again. The timer stops
without an event when the PME_TO_Ack arrives, when the data link goes down or the port is contained, and
when a new ``PME_CTRL.TURN_OFF`` write arrives, which starts it again when its own message is sent.

Target measurement
------------------

The link model transmits at the Gen4 x4 wire rate of 16 GT/s on four lanes with 128b/130b encoding (7.877
GB/s, 15.754 bytes per link cycle). A TLP occupies 4 framing bytes, 2 sequence bytes, its header and payload
and 4 LCRC bytes on the wire, and a DLLP 8 bytes. A link's TLP capacity for a stream of equal TLPs is the
number that the wire rate carries in the measured interval. Throughput is the number of such TLPs that cross
the link in the interval divided by that capacity.

MMIO read latency is measured at the block's ports as the time from the AR handshake on ``s_axi`` to the
first beat of the MRd on ``phy_tx``, plus the time from the last beat of the completion on ``phy_rx`` to the
R beat on ``s_axi``. It is reported in cycles of the 533 MHz host clock, which counts every link cycle as
1.066 cycles and so is never lower than the sum of host and link cycles.

Registers
---------

APB register map
~~~~~~~~~~~~~~~~

Registers are 32 bits wide. Reserved bits read zero and ignore writes. Access types: RW read/write, RO read
only, W1C write one to clear, W1S write one to set (reads zero), WO write only (reads zero). The global
registers start at 0x0000, window w at 0x0100 + 0x20 w and port p at 0x1000 + 0x400 p. An access to any
other address, or to a port at or above ``NUM_PORTS``, gets ``apb_pslverr_o``.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4f4e5801
     - Block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [2:0] ``NUM_PORTS``, [11:8] log2(``NUM_TAGS``), [20:16] ``REPLAY_BYTES`` / 1024, [26:24] Max_Payload_Size
       code of ``MAX_PAYLOAD_BYTES``
   * - 0x010
     - ``ECAM_BASE_LO``
     - RW
     - 0
     - [31:28] address bits 31:28 (the region is 256 MiB aligned)
   * - 0x014
     - ``ECAM_BASE_HI``
     - RW
     - 0
     - [15:0] address bits 47:32
   * - 0x018
     - ``ECAM_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [15:8] ``ROOT_BUS``
   * - 0x020
     - ``MSI_BASE_LO``
     - RW
     - 0
     - [31:2] address bits 31:2
   * - 0x024
     - ``MSI_BASE_HI``
     - RW
     - 0
     - [15:0] address bits 47:32
   * - 0x028
     - ``MSI_LIMIT_LO``
     - RW
     - 0
     - [31:2] address bits 31:2 of the last dword of the range
   * - 0x02c
     - ``MSI_LIMIT_HI``
     - RW
     - 0
     - [15:0] address bits 47:32
   * - 0x030
     - ``MSI_CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` (clear: the range is ordinary memory)
   * - 0x040
     - ``TICK``
     - RW
     - 533
     - [9:0] host cycles per microsecond

.. list-table:: Window registers (w = 0 to 7, base 0x100 + 0x20 w)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``WIN_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``, [1] ``RO``, [2] ``NS``, [5:4] ``PORT``, [13:8] ``SIZE`` (log2 bytes, 12 to 47)
   * - 0x04
     - ``WIN_AXI_LO``
     - RW
     - 0
     - [31:12] AXI base bits 31:12
   * - 0x08
     - ``WIN_AXI_HI``
     - RW
     - 0
     - [15:0] AXI base bits 47:32
   * - 0x0c
     - ``WIN_PCIE_LO``
     - RW
     - 0
     - [31:12] PCIe base bits 31:12
   * - 0x10
     - ``WIN_PCIE_HI``
     - RW
     - 0
     - [31:0] PCIe base bits 63:32

A window whose ``SIZE`` is below 12 behaves as ``SIZE`` 12. A window whose ``PORT`` is at or above
``NUM_PORTS`` makes its requests unmapped. Bits of a base below ``SIZE`` are ignored. A window's ``RO`` and
``NS`` are sent only while Enable Relaxed Ordering and Enable No Snoop are set in Device Control of the
window's port. ``WIN_CTRL`` reads back the bits as written.

.. list-table:: Port registers (p = 0 to ``NUM_PORTS`` - 1, base 0x1000 + 0x400 p)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``PORT_CTRL``
     - RW
     - 0
     - [0] ``ENABLE`` (link training allowed), [1] ``PERST_RELEASE`` (deassert PERST#), [2] ``ERR_OKAY``,
       [3] ``STRICT_WRITE``, [4] ``WAKE_ENABLE``, [8] ``RETRAIN`` (W1S, a pulse)
   * - 0x004
     - ``PORT_STATUS``
     - RO
     - 0x0010_0004
     - [0] link up, [1] data link active, [2] contained, [7:4] link state, [10:8] speed, [14:12] width,
       [17:16] L1 substate (0 L1.0 or not in L1, 1 L1.1, 2 L1.2), [18] in L1, [19] in L0s, [20] outbound
       idle (no request outstanding, queues empty and the transmit path idle, so it also drops while a
       DLLP is sent)
   * - 0x008
     - ``CONTAIN_STATUS``
     - W1C
     - 0x0000_0010
     - One bit per trigger: [0] software, [1] fatal error, [2] received ERR_NONFATAL, [3] link down,
       [4] host reset, [5] link reset, [6] outbound stall, [7] received ERR_FATAL. The port is contained while
       any bit is set. After a power-up, bits 3 and 5 may also be set.
   * - 0x00c
     - ``CONTAIN_CTRL``
     - RW
     - 0x0000_0080
     - [0] ``TRIGGER`` (W1S: software trigger), [1] trigger on received ERR_NONFATAL, [7] trigger on received
       ERR_FATAL
   * - 0x010
     - ``CPL_TIMEOUT``
     - RW
     - 10000
     - [15:0] completion timeout in microseconds (0 behaves as 1), used while Completion Timeout Value in
       Device Control 2 is 0000b
   * - 0x014
     - ``CRS_CTRL``
     - RW
     - 4
     - [3:0] ``LIMIT``, reissues of a configuration request answered with CRS
   * - 0x018
     - ``ACK_LATENCY``
     - RW
     - 256
     - [15:0] Ack latency limit, link cycles
   * - 0x01c
     - ``REPLAY_TIMEOUT``
     - RW
     - 768
     - [15:0] replay timer limit, link cycles
   * - 0x020
     - ``L0S_IDLE``
     - RW
     - 256
     - [15:0] idle link cycles before L0s entry
   * - 0x024
     - ``L1_IDLE``
     - RW
     - 4096
     - [15:0] idle link cycles before the port allows ASPM L1
   * - 0x028
     - ``STALL_LIMIT``
     - RW
     - 0
     - [15:0] outbound stall limit in units of 1,024 link cycles (0 disables). A new value applies to a
       head already waiting, within one unit.
   * - 0x030
     - ``ERR_STATUS``
     - W1C
     - 0
     - One bit per error code e at bit e (``err_code_e`` below)
   * - 0x034
     - ``ERR_IRQ_MASK``
     - RW
     - 0
     - One bit per error code: 1 masks it from ``irq_err_o``
   * - 0x038
     - ``ERR_LOG_CODE``
     - RO
     - 0
     - [4:0] code of the first error logged since ``ERR_STATUS`` was last all zero, [30] its header was not
       captured (the header registers read zero), [31] valid. Codes 8 to 11 and 13 to 15 set their
       ``ERR_STATUS`` bit but are never logged here.
   * - 0x03c
     - ``ERR_SEVERITY``
     - RW
     - 0x0001_10c2
     - One bit per uncorrectable error code (1 to 7, 12, 16 to 18): 1 fatal, 0 non-fatal. Other bits read
       zero.
   * - 0x040 to 0x04c
     - ``ERR_LOG_HDR0`` to ``ERR_LOG_HDR3``
     - RO
     - 0
     - Header dwords 0 to 3 of that error, in specification bit order
   * - 0x050
     - ``ROOT_ERR_STATUS``
     - W1C
     - 0
     - [0] ERR_COR received, [1] ERR_NONFATAL received, [2] ERR_FATAL received, [3] multiple ERR_COR,
       [4] multiple uncorrectable
   * - 0x054
     - ``ROOT_ERR_SOURCE``
     - RO
     - 0
     - [15:0] requester ID of the last ERR_COR, [31:16] of the last ERR_NONFATAL or ERR_FATAL
   * - 0x058
     - ``ERR_COUNT``
     - W1C
     - 0
     - [7:0] bad TLPs, [15:8] bad DLLPs, [23:16] replay timeouts, [31:24] replay rollovers, each saturating;
       writing any one clears all
   * - 0x060
     - ``L1SS_CTRL``
     - RW
     - 0
     - [0] ASPM L1.1 enable, [1] ASPM L1.2 enable, [2] PCI-PM L1.1 enable, [3] PCI-PM L1.2 enable,
       [15:8] ``T_POWER_ON`` in microseconds. Bits 3:0 are the enables of L1 PM Substates Control 1.
   * - 0x064
     - ``LTR_THRESHOLD``
     - RW
     - 0
     - [9:0] value, [12:10] scale (as in an LTR message), the LTR_L1.2_THRESHOLD fields of L1 PM Substates
       Control 1
   * - 0x068
     - ``LTR_STATUS``
     - RO
     - 0
     - [15:0] snoop latency field and [31:16] no-snoop latency field of the last LTR message. Kept when
       the link goes down; only the LTR that decides L1.2 is cleared.
   * - 0x06c
     - ``L12_RESIDENCY``
     - W1C
     - 0
     - Always-on cycles spent in L1.2, saturating; writing any one clears it
   * - 0x070
     - ``PME_STATUS``
     - W1C
     - 0
     - [0] ``PME`` (PM_PME received), [1] ``TO_ACK`` (PME_TO_Ack received), [2] link PM event,
       [3] ``TO_TIMEOUT`` (no PME_TO_Ack in time after PME_Turn_Off), [31:16] requester ID of the last
       PM_PME
   * - 0x074
     - ``PME_CTRL``
     - RW
     - 0
     - [0] ``TURN_OFF`` (W1S: send PME_Turn_Off), [1] PME interrupt enable, [2] enter L2/L3 Ready after
       PME_TO_Ack, [23:16] ``TO_TIMEOUT``, PME_TO_Ack timeout in units of 100 microseconds (0 is 10 ms)
   * - 0x078
     - ``INTX_STATUS``
     - RO
     - 0
     - [3:0] the port's virtual wires for INTA to INTD, before swizzle
   * - 0x07c
     - ``IRQ_CTRL``
     - RW
     - 0
     - [0] error interrupt enable, [1] containment interrupt enable

``irq_err_o[p]`` is high while (``ERR_STATUS`` has an unmasked bit set and ``IRQ_CTRL[0]``) or (the port is
contained and ``IRQ_CTRL[1]``) or (``ROOT_ERR_STATUS`` is non-zero and the matching reporting enable in Root
Control is set). ``irq_pme_o[p]`` is high while (``PME_STATUS`` bits 0 to 3 are non-zero and ``PME_CTRL[1]``
is set) or (PME Status in Root Status and PME Interrupt Enable in Root Control are set) or a Link Status
bandwidth status bit (30 or 31) is set together with its interrupt enable in Link Control (10 or 11).

``err_code_e``: 1 malformed, 2 unsupported request, 3 poisoned, 4 completion timeout, 5 unexpected completion,
6 receiver overflow, 7 flow control protocol, 8 bad TLP, 9 bad DLLP, 10 replay rollover, 11 replay timeout,
12 surprise down, 13 ERR_COR received, 14 ERR_NONFATAL received, 15 ERR_FATAL received, 16 DLL protocol,
17 completer abort completion, 18 UR completion.

Codes 8 to 11 are correctable. The uncorrectable codes take their severity from ``ERR_SEVERITY``, whose
reset value makes codes 1, 6, 7, 12 and 16 fatal. Codes 3 and 5 are advisory, so they are reported as
correctable while they are non-fatal. A fatal code contains the port (``CONTAIN_STATUS[1]``). Codes 13 to 15
have the severity of the message received and set no Device Status bit. The severity decides
which error detected bit of Device Status is set, and a fatal or non-fatal code sets Signaled System Error in
Status while SERR# Enable is set.

An event that arrives in the cycle of a write that clears a W1C register or field, in the APB map or in the
configuration space, is applied after the clear, so no event is lost to a clear. Such an error record is
therefore logged as the first error when the write leaves no other ``ERR_STATUS`` bit set, and such a
counted error leaves its counter at 1. A containment trigger that meets a clear of ``CONTAIN_STATUS`` keeps
its bit set, so the port stays contained. When two error records reach the log in the same cycle, either may
be logged as the first error, and both set their ``ERR_STATUS`` bits. ``L12_RESIDENCY`` restarts from zero
when it is cleared and goes on counting while the port stays in L1.2.

A PM_PME that arrives while PME Status in Root Status is set sets PME Pending and is kept, and a later one
replaces its requester ID. When software clears PME Status while PME Pending is set, PME Status is set again
at once with the kept requester ID and PME Pending is cleared.

The L1 substate enables and the LTR_L1.2_THRESHOLD are one state seen through ``L1SS_CTRL``,
``LTR_THRESHOLD`` and L1 PM Substates Control 1. When an APB write and a configuration write change it in the
same cycle, the configuration write takes effect last. A write of byte 0 of L1 PM Substates Control 2 loads
``T_POWER_ON`` one cycle later with T_POWER_ON Value times its scale (2, 10 or 100 microseconds, 11b as 100),
saturated at 255. An APB write of ``T_POWER_ON`` leaves Control 2 as it was.

Root port configuration space
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has a Type 1 configuration header, a PCI Power Management capability at 0x40, a PCI Express
capability (version 2, device/port type Root Port) at 0x48 and an L1 PM Substates extended capability at
0x100, reached through ECAM on the root bus with device number equal to the port index. The capability
pointer is 0x40. The rest of the extended configuration space (0x110 to 0xfff) reads zero. Fields not listed
read zero and ignore writes. The link is the secondary side of the port, so errors seen on the link set
Secondary Status.

.. list-table:: Type 1 header
   :header-rows: 1

   * - Offset
     - Register
     - Access and reset
   * - 0x00
     - Vendor ID, Device ID
     - RO, parameters
   * - 0x04
     - Command, Status
     - Command [1] Memory Space Enable, [2] Bus Master Enable, [6] Parity Error Response, [8] SERR# Enable
       RW, reset 0. Status [4] Capabilities List RO 1, [8] Master Data Parity Error, [11] Signaled Target
       Abort, [12] Received Target Abort, [13] Received Master Abort, [14] Signaled System Error, [15] Detected
       Parity Error W1C
   * - 0x08
     - Revision ID, Class Code
     - RO, parameters
   * - 0x0c
     - Cache Line Size, Latency Timer, Header Type, BIST
     - Cache Line Size RW reset 0, Header Type RO 0x01, others 0
   * - 0x10, 0x14
     - BAR0, BAR1
     - Not implemented, read zero
   * - 0x18
     - Primary, Secondary, Subordinate Bus Number, Secondary Latency Timer
     - Bus numbers RW reset 0
   * - 0x1c
     - I/O Base and Limit, Secondary Status
     - I/O not implemented (zero). Secondary Status W1C: [8] Master Data Parity Error (a poisoned completion
       received while Bridge Control Parity Error Response Enable is set), [12] Received Target Abort (code
       17), [13] Received Master Abort (code 18), [14] Received System Error (ERR_NONFATAL or ERR_FATAL
       received), [15] Detected Parity Error (code 3)
   * - 0x20
     - Memory Base and Limit
     - [15:4] and [31:20] RW reset 0
   * - 0x24 to 0x2c
     - Prefetchable Memory Base and Limit and upper 32 bits
     - [15:4] and [31:20] RW, [3:0] and [19:16] RO 0001b (64-bit), upper registers RW, reset 0
   * - 0x34
     - Capabilities Pointer
     - RO 0x40
   * - 0x3c
     - Interrupt Line, Interrupt Pin, Bridge Control
     - Interrupt Line RW reset 0, Interrupt Pin RO 0, Bridge Control [0] Parity Error Response Enable,
       [1] SERR# Enable, [6] Secondary Bus Reset RW reset 0. The packet interface has no hot reset
       request, so Secondary Bus Reset holds the link disabled like Link Disable, which also resets the
       endpoint

.. list-table:: Power Management capability (0x40)
   :header-rows: 1

   * - Offset
     - Register
     - Access and reset
   * - 0x40
     - Capability ID 0x01, next 0x48, PMC
     - RO. PMC: version 3, PME support from D0 and D3hot (bits 27 and 30)
   * - 0x44
     - PMCSR
     - [1:0] PowerState RW reset 0 (a write of D1 or D2 is discarded), [3] No_Soft_Reset RO 1, [8] PME_En
       RW, [15] PME_Status W1C

.. list-table:: PCI Express capability (0x48)
   :header-rows: 1

   * - Offset
     - Register
     - Access and reset
   * - 0x48
     - Capability ID 0x10, next 0x00, PCI Express Capabilities
     - RO, version 2, device/port type 0100b (Root Port), Slot Implemented 0
   * - 0x4c
     - Device Capabilities
     - RO: Max_Payload_Size Supported from ``MAX_PAYLOAD_BYTES``, Extended Tag Field Supported 1,
       Role-Based Error Reporting 1
   * - 0x50
     - Device Control, Device Status
     - Control RW reset 0x2810: [0] to [3] error reporting enables, [4] Enable Relaxed Ordering (reset 1),
       [7:5] Max_Payload_Size (writes above the supported value are kept but the supported value is used),
       [8] Extended Tag Field Enable, [11] Enable No Snoop (reset 1), [14:12] Max_Read_Request_Size (reset
       010b). Status [0] to [3] error detected W1C, [5] Transactions Pending RO
   * - 0x54
     - Link Capabilities
     - RO: Max Link Speed 4 (16 GT/s), Max Link Width 4, ASPM Support 11b, L0s Exit Latency 110b,
       L1 Exit Latency 110b, Clock Power Management 1, Surprise Down Error Reporting 1, Data Link Layer Link
       Active Reporting 1, Link Bandwidth Notification 1, ASPM Optionality Compliance 1, Port Number = port
       index
   * - 0x58
     - Link Control, Link Status
     - Control RW reset 0: [1:0] ASPM Control, [3] Read Completion Boundary (RO 0, 64 bytes), [4] Link Disable,
       [5] Retrain Link (reads 0), [6] Common Clock Configuration, [7] Extended Synch (no effect), [8] Enable
       Clock Power Management, [10] Link Bandwidth Management Interrupt Enable, [11] Link Autonomous
       Bandwidth Interrupt Enable. Status RO: [19:16] Current Link Speed, [25:20] Negotiated Link Width,
       [27] Link Training, [28] Slot Clock Configuration 1, [29] Data Link Layer Link Active. Status W1C:
       [30] Link Bandwidth Management Status, [31] Link Autonomous Bandwidth Status
   * - 0x5c
     - Slot Capabilities
     - Read zero (no slot)
   * - 0x60
     - Slot Control, Slot Status
     - Read zero except Presence Detect State [22] RO 1, as for a port without a slot
   * - 0x64
     - Root Control, Root Capabilities
     - Control [0] System Error on Correctable Error Enable, [1] on Non-Fatal, [2] on Fatal, [3] PME Interrupt
       Enable, [4] CRS Software Visibility Enable RW reset 0. Capabilities [0] CRS Software Visibility RO 1
   * - 0x68
     - Root Status
     - [15:0] PME Requester ID RO, [16] PME Status W1C, [17] PME Pending RO
   * - 0x6c
     - Device Capabilities 2
     - RO: Completion Timeout Ranges Supported 0001b (range A), Completion Timeout Disable Supported 0, LTR
       Mechanism Supported 1, 10-Bit Tag Completer Supported 1, 10-Bit Tag Requester Supported 1
   * - 0x70
     - Device Control 2, Device Status 2
     - Control RW reset 0: [3:0] Completion Timeout Value, [8] IDO Request Enable, [9] IDO Completion
       Enable, [10] LTR Mechanism Enable (cleared when Data Link Layer Link Active falls), [12] 10-Bit Tag
       Requester Enable. [4] Completion Timeout Disable is RO 0, so a CPU load always gets an answer
   * - 0x74
     - Link Capabilities 2
     - RO: Supported Link Speeds Vector 01111b (bits 5:1)
   * - 0x78
     - Link Control 2, Link Status 2
     - Control RW: [3:0] Target Link Speed reset 4, [4] Enter Compliance, [5] Hardware Autonomous Speed
       Disable, [9:7] Transmit Margin, [10] Enter Modified Compliance, [11] Compliance SOS, [15:12]
       Compliance Preset/De-emphasis, reset 0. None of them acts on the PHY model. Status reads zero
   * - 0x7c, 0x80
     - Slot Capabilities 2, Slot Control 2 and Slot Status 2
     - Read zero

The packet interface does not say why the negotiated speed or width changed, so a change while Data Link
Layer Link Active stays set is classed by its direction. A higher speed sets Link Autonomous Bandwidth Status.
A lower speed or any change of width sets Link Bandwidth Management Status, as does the end of every retrain
(``phy_retrain_ack_i``).

Completion Timeout Value 0001b (range A, 50 to 100 microseconds) gives a completion timeout of 90
microseconds, 0010b (1 to 10 ms) gives 9,000 microseconds, and any other value uses ``CPL_TIMEOUT``.

.. list-table:: L1 PM Substates extended capability (0x100)
   :header-rows: 1

   * - Offset
     - Register
     - Access and reset
   * - 0x100
     - Extended capability header
     - RO 0x0001_001e: ID 0x001e, version 1, next 0x000
   * - 0x104
     - L1 PM Substates Capabilities
     - RO 0x0009_0a1f: [0] PCI-PM L1.2, [1] PCI-PM L1.1, [2] ASPM L1.2, [3] ASPM L1.1 and [4] L1 PM
       Substates supported, [15:8] Port Common_Mode_Restore_Time 10 us, [17:16] Port T_POWER_ON Scale 01b
       (10 us), [23:19] Port T_POWER_ON Value 1
   * - 0x108
     - L1 PM Substates Control 1
     - RW reset 0: [0] PCI-PM L1.2 Enable, [1] PCI-PM L1.1 Enable, [2] ASPM L1.2 Enable, [3] ASPM L1.1
       Enable, [15:8] Common_Mode_Restore_Time (T_COMMONMODE in microseconds, see L1.2 timing),
       [25:16] LTR_L1.2_THRESHOLD_Value,
       [31:29] LTR_L1.2_THRESHOLD_Scale
   * - 0x10c
     - L1 PM Substates Control 2
     - RW reset 0: [1:0] T_POWER_ON Scale, [7:3] T_POWER_ON Value

Port ``ENABLE``, ``ERR_OKAY`` and the timers are in the APB block because an integrator's firmware owns them.
Software-visible fields that the PCI Express capability also defines (Max_Payload_Size, Max_Read_Request_Size,
10-Bit Tag Requester Enable, IDO enables, ASPM Control, Link Disable, Retrain Link, CRS Software Visibility)
take effect from the configuration space.
