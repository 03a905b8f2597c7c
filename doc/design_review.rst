Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. Each finding
below was shown with a failing case, and the plan was changed before the RTL was written. A second review of
the plan added the S rows, and a review of the landed RTL against the containment invariant added the T rows,
each fixed at its cause. A later review of the landed RTL against the ordering, flow control and power
management rules and the sign-off constraints added the U rows. The last column names the test that covers the
case, as ``suite`` test name. A unit suite is a folder of ``dv/unit``, or ``ord_ob`` or ``ord_ib`` for the
two benches of the ordering folder. The suite ``top`` is ``dv/top``, and its names give the pytest test and
then its case. A row whose test has not landed says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - An endpoint writes a buffer and then a queue entry by DMA. With an AXI ID per burst the SoC may observe
       the entry first, and a polling driver reads stale data.
     - data corruption
     - Every posted write of a port uses one AXI write ID and the SoC keeps same-ID writes in observation
       order. A per-port strict mode holds each AW until the previous write's B. Reads keep an ID per burst.
     - Unit: ``dma`` test_strict and the AWID check on every burst in its model. Top level: ``top``
       test_dma test_write_id_and_strict_mode
   * - R2
     - Posted data credits were backed by 4 KiB of 256-bit words while each payload starts a new word, so 28
       writes of 132 bytes fit the credits but not the RAM. Credits returned from the FIFO pointer
       over-returned for short writes.
     - receive overflow
     - The data RAM holds 16 bytes per data credit plus 16 per header credit (4.5 KiB). Credits are returned
       per TLP in the amount it consumed.
     - Unit: ``fc`` test_returned_equals_consumed, ``ord_ib`` test_rx_overflow. Top level: ``top``
       test_dma test_posted_credits_filled
   * - R3
     - Stamps held the posted count. A read blocked on NPH credits while other cores post writes saw the
       modulo compare flip after half the counter range, and hung when the writes stopped.
     - hang
     - Posted entries carry the non-posted and completion enqueue counts with a sticky bit per class, so the
       compared distance is bounded by a queue depth.
     - Unit: ``ord_ob`` test_np_blocked_while_posted_pass, ``ord_ib`` test_rx_ordering, both with counters
       narrower than the traffic that passes. Top level, inbound: ``top`` test_dma
       test_read_blocked_while_writes_pass. Formal: ``make formal-order``, the outbound order with three-bit
       stamps, unbounded. Top level, outbound: not landed
   * - R4
     - A two-byte sequence number put every TLP dword across a lane boundary and the last-beat count could
       not describe the packet.
     - data corruption
     - The sequence number sits in a dword of its own in lane 0, upper bytes zero and outside the LCRC.
     - ``phy`` test_framing_round_trip, ``dll`` test_backpressure (every last-beat length) and every
       top-level test through the physical-layer model
   * - R5
     - A Wi-Fi card trained at x1 filled all 64 shared completion slots and the NVMe drive's DMA reads fell to
       about 1 GB/s.
     - performance
     - Completion slots and read IDs are split evenly between ports.
     - ``dma`` test_stalled_port. Top level: ``top`` test_perf test_read_throughput_neighbour_slow
       (port 0 keeps 95.3% of its link beside a port at x1 and 94.9% beside a stalled port)
   * - R6
     - A link reset alone cleared the link-side posted count while the host kept its retire count, so a
       later read passed a write or waited forever.
     - data corruption or hang
     - A crossing's pointers and ordering counters restart empty together when either domain is reset.
     - ``lib`` test_write_reset_mid_traffic and test_read_reset_mid_traffic, ``ord_ob`` and ``ord_ib``
       test_reset_host_alone and test_reset_link_alone. Top level: ``top`` test_reset (host, link and
       always-on reset alone in mid-traffic, with an access in the first cycle after each)
   * - R7
     - A link reset emptied the inbound posted FIFO while ``onx_axi_mst`` streamed a burst, which never
       reached WLAST and stalled the shared W channel.
     - hang
     - The side not in reset finishes its open packet: the AXI master pads with ``WSTRB`` zero beats and other
       readers drop the partial packet. Writers publish whole packets only.
     - ``lib`` test_write_reset_mid_traffic, ``dma`` test_abort_pads_burst, ``ord_ib``
       test_reset_link_cuts_posted. Top level: ``top`` test_dma test_link_reset_during_writes
   * - R8
     - At 32 tags the reassembly RAM was 1 KiB, so a 4 KiB read with MRRS 4096 could never reserve space and
       was never answered.
     - hang
     - The reassembly RAM is 8 KiB at every ``NUM_TAGS``.
     - ``tag`` test_large_reads at ``NUM_TAGS`` 32 with Max_Read_Request_Size 4096
   * - R9
     - Generation 0 at 256 tags gave Tag[9:8] = 00b. Without quarantine a timed-out slot was reissued three
       times in 3 us and a stuck device's late completion matched the newest read.
     - protocol violation, data corruption
     - Generations giving Tag[9:8] = 00b are skipped and a timed-out slot is held out of use for one more
       timeout period in both tag modes. Freed slots are reused in the order freed.
     - ``tag`` test_late_completion and test_timeout_race. Top level: ``top`` test_timeout (tb_timeout
       test_late_completion_reissued_slot and test_timeout_race), and the Tag[9:8] check in the
       physical-layer model
   * - R10
     - 32 writes of 128 beats were accepted to one port, and a write to a port without posted credits blocked
       the shared W channel for every port.
     - containment bound violated
     - An AW is accepted only with space reserved for its whole burst, so W never waits on a link. The AXI
       slave decodes an AW before it accepts it, and a short write held for its ID takes its beats into a
       park, so W never waits on another target either.
     - ``axi_slv`` test_reservation, test_contain_write, test_full_queue_holds_aw, test_cfg_write_slots
       and test_held_posted_write. Top level: ``top`` test_contain test_link_down_w_half_starved, and
       ``test_contain`` test_held (tb_contain_held test_held_for_posted_space and test_held_for_id)
   * - R11
     - A read to a contained port waited behind the same ID's read on a slow healthy port, and a fair R merge
       gave the contained port a quarter of the channel.
     - containment bound violated
     - An AR or AW whose ID has responses owed by another target is stalled. Error responses have strict
       priority on R and B.
     - ``axi_slv`` test_same_id and test_contain_read. Top level: ``top`` test_contain
       test_same_id_slow_port and ``top`` test_four_ports test_three_busy_one_contained
   * - S1
     - A card keeps its link up and keeps acknowledging but returns no posted credits. CPU writes fill the
       posted queue, loads queue behind them and time out, yet nothing removes them from the non-posted
       queue, and the 33rd load is never issued. No rule triggers containment.
     - hang
     - A per-port stall timer triggers containment when any outbound queue head waits longer than
       ``STALL_LIMIT``, whatever it waits for.
     - ``ord_ob`` test_stall_event. Top level: ``top`` test_contain test_stall_timer
   * - S2
     - Reservation at AW cannot count TLPs, because the strobes decide how many a burst needs. A 4 KiB burst
       with every other byte enabled needs 512 TLPs against 32 header entries.
     - hang
     - The posted queue holds one header per burst and the strobes beside the data. Bursts are split into
       TLPs on the link side.
     - ``ord_ob`` test_random_mix_mps128 and test_random_mix_mps512, ``axi_slv`` test_sparse_strobes
   * - S3
     - Relaxed-ordering completions pass a blocked posted write without limit, so a strict completion later
       compares as older than the write after the counter wraps and overtakes it.
     - ordering violation
     - Each posted entry keeps a sticky bit per class, set once that class reaches its stamp.
     - ``ord_ob`` test_relaxed_completions_pass
   * - S4
     - INTx and PME_TO_Ack messages were handed straight to the interrupt and PM logic and could overtake DMA
       writes sent before them.
     - data corruption
     - INTx, PM_PME and PME_TO_Ack pass through the inbound posted queue and take effect only after earlier
       posted TLPs retire.
     - Routing: ``ord_ib`` test_rx_traffic. Retirement order: ``top`` test_intx
       test_intx_after_dma, test_dma test_msi_and_intx_after_data and test_pm
       test_pme_turn_off_behind_dma
   * - S5
     - Narrow write bursts (``AWSIZE`` 0, ``AWLEN`` 255) reserve little queue space but owe 256 W beats each,
       so a contained port could owe 4,096 beats.
     - containment bound violated
     - W beats owed are counted from ``AWLEN`` over every target, error responder included, and capped at
       1,024.
     - ``axi_slv`` test_owed_limits
   * - S6
     - A card in D3hot sends an LTR with its requirement bits clear and value 0. The plan compared the value
       with the L1.2 threshold, chose L1.1 and stayed there through standby.
     - power target missed
     - Software-directed L1 selects L1.2 whenever PCI-PM L1.2 is enabled. For ASPM L1 a clear requirement
       bit meets every threshold.
     - ``pm`` test_l1_substates, ``top`` test_pm test_pcipm_l12_ltr and test_aspm_l1ss_ltr
   * - T1
     - A burst of bad TLPs filled the link-to-host event FIFO, whose full flag was ignored, and a link-down
       event behind it was lost. The port never contained and CPU loads hung.
     - hang
     - Containment causes cross as sticky handshakes, counts as merged link-side counters, and error records
       through a FIFO that keeps the code of a record it cannot hold.
     - ``err`` test_burst_keeps_every_event, ``top`` test_fault test_flood_then_link_down
   * - T2
     - The receive filter and ``onx_fc`` reported an error record in the same link cycle and only one was
       logged.
     - lost error record
     - Each source has a two-entry buffer in front of the crossing.
     - ``err`` test_same_cycle_records
   * - T3
     - A read to a healthy port stalled halfway for a late completion held the R channel from its first beat,
       so the error responses of a contained port with 896 owed beats waited past 2,000 cycles.
     - containment bound violated
     - The tracker starts an R burst only when every request in it is complete or answered.
     - ``tag`` test_whole_burst, ``err`` test_r_bound, ``top`` test_fault test_slow_4k_read_while_contained
   * - T4
     - 256 outstanding reads answered in 64-byte completions while an inbound write was held needed more
       clearance entries than the 256 provided, so completion intake stalled and was reported as a receiver
       overflow.
     - false fatal error
     - Completion clearance holds 512 entries, and an assertion checks that intake never waits for it.
     - ``err`` test_held_write_many_completions, ``top`` test_fault test_small_completions_inbound_write_held
   * - T5
     - Two configuration retries waiting for the outbound non-posted queue paused completion intake, so
       completions backed up into a buffer that advertises infinite credits.
     - receive overflow
     - The retry FIFO has an entry for every slot, and intake never waits on the outbound queues.
     - ``tag`` test_crs_keeps_intake, ``top`` test_fault test_crs_with_np_credits_withheld
   * - U1
     - The endpoint withholds posted credits for more than 4,096 link cycles while MMIO writes wait in the
       outbound posted queue, and software requests PME_Turn_Off. The message was let out after a drain
       timer and reached the endpoint ahead of writes whose B had already been given.
     - ordering violation
     - PME_Turn_Off waits without limit for every posted TLP queued when its request reached the link
       side to be handed to the data link layer, then for a posted header credit.
     - ``top`` test_review test_pme_turn_off_behind_withheld_credits
   * - U2
     - An inbound write waits for its B while the endpoint answers with late completions after completion
       timeouts and with repeated Configuration Request Retry Status. More completions wait for clearance
       than its 512 entries hold.
     - receive overflow
     - A completion that finds 512 of its port's completions waiting is dropped whole and logged as
       unexpected, and its request ends by completion timeout. Intake does not stop at this limit.
     - ``top`` test_review test_completion_flood_late_and_crs
   * - U3
     - The endpoint nullifies a TLP and sends the same sequence number again as a good TLP. The receive
       interface had one flag for a nullified TLP and a framing error, so the port Naked it and the
       endpoint replayed every unacknowledged TLP.
     - protocol violation
     - ``phy_rx_nullify_i`` marks the EDB end of a TLP. A nullified TLP with the inverted LCRC is dropped
       with no Ack, Nak or error and without looking at its sequence number. A framing error still Naks.
     - ``top`` test_review test_rx_nullified_then_good
   * - U4
     - The port could assert CLKREQ# at once after L1.2 entry and leave L1 T_POWER_ON after CLKREQ#,
       before the reference clock and common mode were restored, and the L1 PM Substates Control times
       were stored without effect. An endpoint that never answers PME_Turn_Off left software without an
       event.
     - protocol violation
     - L1.2 lasts at least 300 always-on cycles, and the exit waits the larger of each programmed
       T_POWER_ON and Common_Mode_Restore_Time and the port's own value. A PME_TO_Ack timeout sets
       ``PME_STATUS.TO_TIMEOUT`` and raises the PME interrupt.
     - ``top`` test_review test_l12_exit_at_stay_boundary, test_l12_exit_times and
       test_pme_to_ack_timeout, and the L1 substate time checks in the physical-layer model
   * - U5
     - A PM_Active_State_Nak becomes owed while the data link layer holds the PME_Turn_Off beat. The shell
       booked the done by the code it offered in that cycle, so it cleared the Nak, which was never sent,
       and PME_Turn_Off went out twice.
     - protocol violation
     - The inserter reports the code of the message it takes, and the shell books the done by that code.
       The code stays fixed from the start to the done, which an assertion checks.
     - ``pm`` test_turn_off_with_nak_owed, ``top`` test_review test_turn_off_with_nak_owed
   * - U6
     - A steady stream of MMIO requests issued after the write to ``PME_CTRL.TURN_OFF`` kept the outbound
       path from draining, so PME_Turn_Off waited without limit.
     - hang
     - The inserter records how many posted bursts are queued when the request reaches the link side
       and sends the message once they have retired and a posted header credit is shown. Later posted
       TLPs are held from then on, and non-posted requests and completions do not hold the message.
     - ``top`` test_review test_pme_turn_off_in_request_stream
   * - U7
     - A synchronizer or RAM read register of a crossing wrapper is renamed. The SDC matched crossing
       endpoints by register name, so the crossing lost its bound and timing still passed.
     - timing escape
     - The SDC lists every crossing wrapper in the elaborated hierarchy and stops with an error naming
       each wrapper none of whose bound registers it finds.
     - ``make sta`` and the synthesis step of ``make pnr`` on a copy of the RTL with the first stage of
       ``onx_sync`` renamed, which stop with that error, and the same runs on the RTL, which pass
