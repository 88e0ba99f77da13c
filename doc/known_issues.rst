Known issues
============

Each entry is a missing feature, a failing test, a missed figure or a known
weakness, with its reason. A release has every feature and no known data
corruption or hang, so the controller is not ready for release while this
list holds features or failures.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Loopback
     - Loopback with a bit-error checker is later work. The LTSSM never
       enters Loopback, and a TS1 or TS2 with the Loopback bit is not acted
       on.

Failing tests
-------------

Three tests of ``make test`` are listed in ``dv/known_failures.txt``:
``lfps_delay_u1_exit_large`` and ``lfps_delay_u1_exit_small`` fail as
described under Exit LFPS against Ping.LFPS, and ``dma_iso_fetch_error_held``
fails as described under Halt of an isochronous IN ring with held completions.
``make coverage`` also lists ``stream_dma_in_hand_back_random``, which fails
under Verilator only (Coverage runs under Verilator).

Of the twelve runs of ``make test-errors``, which runs outside CI, ten
passed on the final RTL. ``traffic_errors_10k_small_0`` and
``traffic_errors_10k_small_3`` failed because the reference reaction of a
CRC-5 on LGOOD allows no LCRD order error, while the damaged LGOOD was the host
partner's advertisement after a Recovery that its own timer had started. The
device then rightly counted the host's first LCRD as out of order. The test
must attribute that case (`Link error and low-power verification
<verification_errors.rst>`_, Runs on the final RTL).

Missed figures and open measurements
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Coverage runs under Verilator
     - ``make coverage`` runs whole, and its list holds the unit lists and
       twenty-six top-level tests of the large build. One test-plan cover
       point of ``dv/tb/tb_cover.sv`` is listed in
       ``dv/coverage/known_failures.txt``: the LTSSM state Loopback, which is
       not built. ``dma_iso_fetch_error_held``, which fails in both
       simulators, is listed there too, and so is
       ``stream_dma_in_hand_back_random``, which passes in the simulator but
       fails under Verilator, whose random draws differ: transfer 29 of IN 2
       (stream 15, two descriptors) sends none of its 19 packets, the stream
       never unloads and CONSUMER stays 4 short. This may be a hang of the
       stream IN hand-back. Its cause was not traced. The small build is measured at the top level by no run, and
       one branch arm of ``az_dma_stream`` that only ``streams_rules_large``
       reaches is not counted (`Coverage <coverage.rst>`_).
   * - Core and link clocks, ideal clocks
     - With ideal clocks the synthesis inside ``make pnr`` on the final RTL
       misses 575 MHz by 287.6 ps on the large build, from the select of the
       stream restart count that sets it again after an aborted status, and
       meets it by 13.8 ps on the small build. Its layout estimate misses by
       4.9 ps on the large build and meets by 68.3 ps on the small one. It
       meets 312.5 MHz on the link clock on both builds (+19.2 and
       +25.3 ps). Both builds meet every clock after layout. The layout of
       the revision before, whose core paths differ only in the DMA, gave
       -230.7 ps with ideal clocks and -42.7 ps on the link clock on the
       large build, so the worst path moves between units from run to run.
       Alone, the DMA (``make synth-unit UNIT=dma TOP=az_dma``) missed by
       51.9 ps with ideal clocks on an earlier revision, and the protocol
       layer alone (``make synth-unit UNIT=prot TOP=az_prot``) by 14.5 ps on
       the large build (`Timing <timing.rst>`_, Layout).
   * - Link receive synthesis after the split
     - The split of ``az_link_rx`` into six modules kept every register and
       its logic (an equivalence run of the old and new unit matched every
       register at both builds), but synthesis maps the unit differently.
       Run alone with the script of ``make synth-unit UNIT=link
       TOP=az_link_rx`` at two threads, the split unit has 53.5 ps of
       estimated slack (-8.2 ps with ideal clocks) at the large build and
       142.7 ps (131.4 ps) at the small build, against 82.3 ps (136.1 ps) and
       168.4 ps (249.3 ps) before the split. In the whole design (``make
       synth``) the link clock meets 312.5 MHz with ideal clocks on both
       builds (+103.4 ps large, +353.4 ps small). The unit rows in `Link
       layer <link_layer.rst>`_ are those before the split.
   * - Gen 2 elastic buffer latency
     - The Gen 2 buffer adds SKP words and averages 4.1 to 4.7 link cycles
       against its 5-cycle allocation, with peaks of 7.0 at +300 ppm
       (``make test``, receive unit tests). The LGOOD and LCRD limit is met.
   * - CI CPU time
     - The budget of 8,000 CPU seconds for the whole ``make ci`` is not met.
       One ``.ci/run`` on a clean clone of the final RTL took 12,712 CPU
       seconds (2,654 s on eight cores beside other jobs), of which
       ``make test`` took 8,431 and ``make coverage`` 3,480 (see the
       README). Earlier runs of this release took 12,247, 9,689, 8,865,
       11,046 and, on a more loaded machine, 15,179. No cut of
       build or simulator options worth 1,000 CPU seconds was found
       (`Verification <verification.rst>`_, Run time). This release cut
       the self-test list from about 1,450 to 147 CPU seconds (the
       controller's clocks are held low in the self-test), the mutant run
       from 324 to 139 and the coverage builds from about 2,800 to 1,662,
       while the coverage list grew from eight to 26 top-level tests and
       the proofs' twin checkers joined seven top-level tests. A top-level
       test costs 13 to 60 CPU seconds, and about three quarters of the CPU
       time of ``top.list`` is training (section Run time of `Verification
       <verification.rst>`_). The LFPS, SCD and LBPM phases of Gen 2
       training do not shrink with ``TIMER_SCALE``, and above scale 6 the
       scaled tU0RecoveryTimeout is shorter than the keep-alive interval, so
       an idle link enters Recovery and every test keeps scale 6. A trial
       rewrite of the stream checker, the one bound checker whose cost stood
       out of the noise, saved about 6% of a sample of top-level tests,
       within the noise of the loaded machine, and was not taken. No run
       pinned to two cores was made, and at this CPU time one would take
       more than 120 minutes. The runner now compiles each testbench
       configuration once for all the lists (109 compiles instead of 133), an
       estimated saving of 40 CPU seconds from single compiles measured alone.
       Simulation without cover statements or without the simulator's
       self-check of its build cost no less. A trial that divided every LFPS
       signalling time and receive window by two in simulation, in the RTL
       and the testbench models alike, reached U0 at 162.9 us instead of
       258.3 us at Gen 1 and at 461.7 us instead of 811.8 us at Gen 2, and cut
       the CPU time of a sample of 24 top-level tests by about 20%. It was
       not taken, because no whole list was run with it and nine Gen 1 LFPS
       tests failed with it, because they read the host's count of the
       device's Polling.LFPS bursts before the last burst had reached the host
       (they now wait for it). By that estimate ``make ci`` would still take
       about 15,000 CPU seconds. At a
       division by four an LBPM 1 bit and its delimiter can measure the same
       tick count.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Run time-outs in a shared batch
     - A batch runs to the longest time-out of its tests, and a test that
       passes after its own time-out is failed afterwards. Its run time is
       taken from the time of its last output line, so a run that finishes
       long after it last printed is measured short. A run that hangs is
       stopped only at the batch's time-out, which can be longer than its own.
   * - Gen 2 encodings
     - The block header values and bit order, the SKP layout (12 SKP and 4
       SKPEND), the SYNC pattern, the LBPM bit layout, the SCD bit order, the
       Gen 2 PENDING_HP_TIMER value (10 us), the DPH length field replicas,
       the special stream IDs (Prime FFFEh, NoStream FFFFh), the DPH transfer
       type, the endpoint fields of PING_RESPONSE and the device's PP bit could
       not be read from the USB 3.2 tables and were taken from secondary
       sources or an open implementation. The only confirmation found was of
       the symbol values CCh and 33h, and that text suggests that a single
       SKPEND ends the SKP symbols, against the four that the transmitter
       sends. The design and the testbench share these choices, so a common
       error would not be caught.
   * - USB 3.2 rules from memory
     - The Packet Pending rule for device-initiated U1 and U2 and the entry to
       eSS.Disabled on a Polling timeout of an upstream port, and the hold of
       eSS.Disabled after eight failed receiver detections, follow the
       compliance items and the team's reading of USB 3.2, whose text was not
       found in the reference corpora.
   * - LMP field positions
     - The figures of USB 3.2, section 8.4, could not be read. The LMP
       fields in `Protocol layer <protocol.rst>`_ rest on the section text
       as the team reads it and on secondary sources, which agree. The
       testbench uses the same positions, so an error common to both would
       not be caught. The response code of a rejected Port Configuration (0)
       is not confirmed.
   * - Gen 2 SKP reserve
     - The Gen 2 elastic buffer holds about one word in reserve, so at
       -5,300 ppm it leaves 23 to 41 cycles in 171,000 without a word before a
       SKP ordered set. They occur only with an empty buffer, and the words
       after them averaged 3.97 link cycles of latency (``make test``,
       receive unit tests), so no latency target is affected.
   * - Gen 2 relock
     - In U0 the block aligner relocks on SKP ordered sets, but the
       descrambler stays out of step until the SYNC of Recovery. After an
       elastic buffer overflow the descrambler steps over the dropped blocks,
       and only a loss of more than seven blocks flags the blocks that follow
       until a SYNC.
   * - Gen 1 overflow in U0
     - After a Gen 1 overflow the descrambler steps its LFSR over the dropped
       symbols. After an overflow that dropped a COM, packet data equal to
       D10.2 15 or more symbols after that COM is taken for a TSEQ, and the
       symbols after it are descrambled wrongly until the next COM.
   * - Gen 1 lock after a held LFSR step
     - In ``rx_overflow_loss`` (+300 ppm, no SKP) the alignment is lost during
       an overflow, and the read side holds the LFSR step at the marked word
       until the relock. Where the step was held, ``rxe_locked`` stayed low for
       about 9,990 link cycles after the relock while the buffer delivered
       every word correctly, and it rose when the write side's fill had
       drifted from 16 to about 24 symbols. Where the step was not held,
       ``rxe_locked`` rose 17 cycles after the loss. In U0 a low
       ``rxe_locked`` starts Recovery, and Recovery counts no TS1 or TS2
       while it stays low. Whether SKP ordered sets on the line shorten the
       delay was not measured. The test reports these delays but does not
       check them. From reading ``az_rx_elastic`` only, not probed: the lost
       flag clears only once the read side's fill reaches its start level,
       and after a held step the read side follows the write side closely,
       so the fill reaches that level only after the +300 ppm offset adds a
       word, which fits the delay.
   * - Electrical idle
     - At Gen 1 errors go uncounted from electrical idle or LFPS until relock
       only if the PHY raises ``phy_rx_elec_idle`` or ``phy_rx_lfps`` within
       one receive cycle of its last valid word.
   * - Gen 1 lock in U0
     - A Gen 1 lock counts code and disparity errors only once a second K28.5
       has confirmed it, and U0 carries no K28.5. A lock regained in U0
       therefore counts none of these errors until the TS1 ordered sets of
       Recovery confirm it. Such a lock can only have been taken on a
       comma-like pattern formed by bit errors, and the loss rule still drops
       it after four code errors in 16 groups.
   * - TS1 and TS2 DC balance
     - Symbols 14 and 15 of a TS1 or TS2 that arrive as DC balance symbols
       pass the descrambler unchanged, as does a scrambled symbol that arrives
       as 20h or DFh. The receiver ignores both symbols, but constant symbols
       of this kind could allow a false block lock.
   * - Link framing
     - At Gen 2 a DPP whose DPH was hidden by two bad DPHSTART symbols is
       skipped by the length field replicas in front of its DPPSTART. Only if
       those replicas are damaged too does the skip search for its end set,
       which payload bytes can end early. After an accepted DPH the receiver
       takes anything at the place of its DPPSTART at Gen 2 that is not a
       framing set as a damaged DPPSTART and skips the DPH length, so a
       partner that breaks the rules and sends a DPH without its DPP loses the
       packets in that span. At Gen 1 a damaged DPPSTART behind a SKP ordered
       set is not recognized, which is harmless because Gen 1 payload bytes
       cannot form a framing set.
   * - Gen 2 slips in unscrambled data
     - After a slip by a multiple of four bits the Gen 2 aligner can find the
       block boundary again at the end of a SKP ordered set and keep its lock
       with 0 to 3 block header errors counted (the descrambler still forces
       Recovery). In unscrambled data ``rx_g2_relock`` also saw a 46-bit slip
       keep the lock with one error counted.
   * - Concurrent twins of the proofs
     - The bound checkers ``dv/sva/az_formal_*_sva.sv`` run in the unit lists
       of their units and in seven top-level tests, which `Formal proofs
       <formal.rst>`_ lists under Bound checkers. The other top-level tests
       run without them, to keep the CPU time of ``make ci`` down. The
       failures that these checkers first showed at the top level were faults
       of the checkers, and no design fault was found. The transmit checker
       looked for the Gen 1 HPSTART at Gen 2, the buffer checker neither
       released an isochronous IN slot when it was sent nor modelled the
       drop, and the receive and retry checkers did not follow the fall to
       the Gen 1 rate in eSS.Disabled after a core reset at Gen 2. The Gen 2
       start sets that the transmit checker now looks for are not proven, and
       a payload word equal to one of them at lane 0 would fail it. The
       buffer checker does not check the slot geometry or the packet reports
       to the DMA.
   * - Multi-burst OUT packet at an abort
     - A packet whose write has started is written whole before an abort
       completes. When the packet runs past the end of its descriptor, the
       part in the next descriptor is released unwritten, but the descriptor
       already completed keeps its part of the packet.
   * - Low-power requests
     - Under traffic with no idle cycle a software U1 or U2 request is dropped
       after 100 us and sets ``LINK_EVENT.UX_REJECTED``.
   * - Low-power request beside a header
     - ``u1_request_polling_small`` checks at the SerDes pins that no LGO_U1
       leaves later than the exemption window of `Link layer
       <link_layer.rst>`_ (24 cycles at Gen 1) after a host header arrived,
       unless the device's NRDY for that header has been acknowledged and its
       credit returned. A request taken in the cycle in which the header's
       flag arrives sends its LGO_U1 about one link cycle later than a legal
       one, still inside that window, so only the bound checker of
       ``az_link_pm`` catches that fault. In a copy without the hold on an
       arriving header, the checker failed 16 times in the sweep and the pin
       check passed (legal LGO_U1 at most 135.0 ns after the header's first
       symbol, faulty ones at most 142.5 ns).
   * - Host partner answer to LGO_Ux
     - The host partner answers the device's LGO_U1 or LGO_U2 with LAU even
       while a header of its own is queued or unacknowledged, unless a test
       sets ``lp_refuse_busy`` (only ``u1_request_polling`` does). Under
       Verilator, an earlier form of that test had the device's LGO_U1 cross
       the host's IN request. The host accepted it, did not count the
       device's LPMA and stayed in U0 while the device entered U1. Why the
       LPMA was not counted was not analysed.
   * - Compliance pattern sources
     - The CP12 polynomial, seed and bit order, the data and equalization of
       CP13 to CP16, D10.2 for CP1 and the de-emphasis encoding could not be
       read from USB 3.2 and rest on secondary sources or the team's reading
       (`Link training <link_training.rst>`_, Compliance).
   * - APB breaches
     - The register block takes the address, direction, write data and
       strobes in the setup phase. A master that changes them before the
       access phase writes the setup phase's values, and a setup phase
       started while a transfer is still held is not taken. Both break APB,
       and ``az_apb_regs_sva`` flags the first in simulation only.
   * - Error detail
     - Block header, elastic buffer and tU0RecoveryTimeout errors carry no
       detail word. A receive or link event that occurs while its domain's
       record is crossing to the core is counted but cannot be captured.
   * - Isochronous IN interval step
     - The buffer proof covers the drop and report paths only with their
       inputs tied off. ``prot_iso_itp_race`` and ``prot_iso_interval``
       exercise them in simulation only, where ``az_formal_epbuf_sva`` checks
       the buffer's pointers after each drop. The interval step takes the
       transmitter's DP start of the same cycle into the missed flag and the
       drop count, as the retry check already does, and synthesis of the
       protocol layer was not run again after that change. At the protocol
       layer the link rate changes only the DPH transfer type, so the Gen 1
       and Gen 2 sweeps of ``prot_iso_itp_race`` meet the same timing. At the top level
       ``fault_iso_itp_race`` sends the ITP at 32 places around the DPs of the
       old interval at Gen 1 and Gen 2 and passes.
   * - IN stream ACK with NumP 0
     - An ACK with NumP 0 for an IN stream returns it from Move Data a cycle
       after the request, when the receiver gives NumP, so the stream state
       shows Move Data for that cycle. The return relies on the receiver's
       endpoint event following the request in the next cycle, which
       ``az_prot_stream_sva`` asserts in simulation and no formal proof
       covers. ``stream_prot_in_ack_empty``,
       ``fault_stream_in_eob_acked_large`` and
       ``fault_stream_in_ack_sweep_large`` cover the ACK in Idle, in Start
       Stream and in Move Data. An ACK with NumP 0 for a stream that is not
       loaded, which starts its load, is reached only by
       ``stream_prot_random``. When the NoStream reaches the device before
       the acknowledgement of a descriptor's last DP, the refusal is taken
       first and that DP is sent again, and the interface leaves that order
       open.
   * - Bulk streams
     - A refused IN stream is rewound to the first byte that the host has not
       acknowledged. Up to nine descriptors of a stream wait for
       acknowledgement, also inside a packet, and a stream IN descriptor
       without ``EOT`` must hold at least an eighth of the maximum packet size
       (`Interface <interface.rst>`_, Refused IN streams). The throughput of
       such a stream with descriptors shorter than a packet was not measured.
       The rewind waits four cycles after the request and until the
       acknowledgements, completions and status writes of the ring in flight
       have reached the restart point. An acknowledgement that the protocol
       layer reported later than that would be counted after the held
       completions are forgotten. That it never is was found by reasoning, not
       by a test. ``stream_dma_in_rewind``, ``stream_dma_in_held_limit``,
       ``stream_dma_in_limit_random`` and ``stream_dma_in_rewind_sweep`` cover
       six descriptors ending in one packet, descriptors ending inside eight
       packets, the limit reached inside a packet, and refusals from four
       cycles before to four after each event, at the DMA.
       ``fault_stream_in_held_limit_large`` refuses five descriptors at the
       top level, and ``fault_stream_in_part_acked_large`` and
       ``fault_stream_in_unacked_dp_large`` refuse after a partly acknowledged
       descriptor and after a DP that the host did not acknowledge, and pass.
       A NoStream sent before the acknowledgement of a descriptor's last DP
       is taken first, and that DP is sent again. No top-level test reaches
       the limit of nine. After a malformed IN descriptor inside a packet,
       ``dma_errors`` and ``stream_dma_in_held_limit`` check the halt, the
       statuses and that another IN ring still moves data, but not that the
       partly filled packet never reaches the buffer or the host.
       The held completions take 16 queues of nine 24-bit lengths. ``make
       synth-unit UNIT=dma TOP=az_dma`` gave 12,979.3 area units against
       11,665.0 with queues of four, and the layout estimate met by 13.0 ps
       on the restart count, whose logic did not change (38.4 ps before).
       With ideal clocks the unit missed by 131.3 ps, on a path from
       ``reg_ep_cmd_ep`` to the held lengths, whose enables no longer see the
       abort. An abort or an error completion writes the held completions
       as aborted with length 0, even where some of their bytes were
       acknowledged. An abort of a stream IN ring while the held-status
       writer is between choosing that ring and writing its status leaves the
       held count at 0, and ``stream_dma_in_abort_held`` sweeps the abort
       from two cycles before that choice to two after the status write at
       the DMA and checks that the next transfer moves.
       ``fault_stream_in_abort_held_large`` sweeps the abort from before the
       first status write to after the context write at the top level, and
       passes. An abort that arrives after the last status write and before
       the context write aborts no descriptor and does not halt the ring, but
       still returns the sequence number to 0, because the stream is loaded
       until its unload. That follows from the RTL, and the test accepts
       either number there. The unload of an OUT
       stream waits for a DP accepted for it to end. When the receiver drops
       such a DP in a flush, the wait lasts until the host's next request,
       which the retry after Recovery brings
       (found by reasoning, not by a test). Each IN transfer costs one context
       read and one write-back.
   * - Stream IN error behind held completions
     - A refusal that the protocol layer takes in the first cycle in which an
       error completion waits behind held completions drops the failing
       completion unwritten and rewinds the ring, as a refusal just before
       the error does, so the error halts nothing until the descriptor is
       read again. That was found by reasoning, not by a test. No test runs
       a status write error of a held completion while a descriptor is
       handed back, and what a halt of an isochronous IN ring does to
       completions whose bytes lie in a dropped kept packet was not traced.
   * - Halt of an isochronous IN ring with held completions
     - A fetch or status write error of an isochronous IN ring does not write
       its held completions as aborted. They are written when the buffer
       reports their packets as sent or missed, and HALTED shows only then.
       In U3, where no ITP arrives, that waits for the resume. Only an abort
       or a failing completion of the channel starts the retire of the held
       descriptors in ``az_dma_desc_iso``, and a fetch or status write error
       completes no descriptor. ``dma_iso_fetch_error_held`` fails a fetch
       behind two held completions, with the fetch before and 0 to 12 cycles
       after the report of the first packet. HALTED still reads 0 after 3,000
       cycles, and the held completions are written with code 1 or 7 once
       their packets are reported. A status write error was not run.
   * - Failed stream context load
     - A stream context read that gets an error response is issued twice,
       because the stream logic drops the load only in the cycle after the
       unload, in which the ring starts a second read. The error log counts
       two errors for the one load, and the second error, about 180 cycles
       after the first, halts the ring again, so a ``CMD.CLEAR_HALT`` written
       between them is undone. Seen in ``stream_dma_ctx_error_clear_halt``,
       which samples the halt before the second error and does not check the
       number of reads.
   * - Length of an aborted stream IN descriptor
     - When an abort or halt finds a started stream IN descriptor with a
       packet partly filled, its aborted status counts the bytes of that
       dropped packet too (1,648 bytes of committed packets reported as
       1,712 to 1,840 in the hand-back sweeps of ``dv/unit/stream``), so the
       length can include bytes that the host never received. The DMA guide
       does not say which of the two the length counts.
   * - Cut packets at Gen 2
     - The host partner drops a Gen 2 header, link command or overlong DPP
       that ends in idle fill when an ordered set of Recovery follows, so a
       damaged item of that shape just before Recovery is not reported.
   * - Stopped batches
     - A batch of runs that is stopped leaves no exit record for any of its
       runs, so the runner reports every run of it as failed, even runs that
       printed PASS, and their results must be read from the run logs. After
       a run inside a batch was stopped, the simulator's batch started its
       first run again.
   * - Tests that do not show their fault
     - ``LINK_EVENT`` bit 19 is produced by unit tests only.
       ``in_halt_handback_gen2_large`` cannot show an early HALTED, because
       at Gen 2 its status poll comes after the late write response. The
       Gen 1 lines of ``in_halt_handback`` show it.
   * - Recoveries in the protocol tests
     - Every protocol and DMA test of ``dv/tests/core/core.list``, and
       ``ecc_buffers`` and ``streams_rules``, compares at its end its U0
       entries, the host's Recoveries and the growth of each error class with
       the events it declares. Tests that inject link errors or resets
       declare ranges, so an extra count inside a range goes unnoticed.
       ``reset_rx_dma`` and ``fault_lost_alignment`` allow up to 64 per link
       class for each event, ``traffic_errors`` allows the sum of its
       reference reactions, ``reset_link_dma`` up to 8 discarded DPPs and
       ``repair_erdy_behind_nrdy`` up to 4 per round. The Gen 2 low-power,
       reset and tiebreaker tests of ``dv/tests/top.list`` that run on this
       testbench declare nothing, print that the check was skipped, and were
       not run with it. A warm reset sent from U0 first takes the device into
       Recovery, whose Recovery.Active timeout (12 ms, scaled) ends before
       the warm reset is detected, so each warm reset counts one Recovery
       entry and one LTSSM timeout.
   * - Compliance and ECC checks
     - At Gen 1 the scrambled CP0 is checked against the scrambler polynomial
       only, and the changes between Gen 1 patterns are not captured. The
       testbench's bit-flip hook reaches only the endpoint buffer macros, not
       smaller arrays inside the RAM wrapper.
   * - Verilator differences
     - The eleven power-state tests of ``dv/tests/top.list`` that once failed
       under Verilator (``u1_request_device`` on both builds,
       ``lgo_header_pending``, the device exits from U1, U2 and U3,
       ``reset_in_low_power`` and TD7.22 to TD7.25 of the large build) pass
       there on the final RTL, run with ``dv/coverage/run_coverage.py
       dv/tests/top.list --only ...``. Verilator took the top-level testbench's ``always @(phy_tx_lfps)``,
       which waits on a plain level change of a signal driven by a continuous
       assignment, for combinational logic and ran it at every evaluation, so
       the LFPS edges stamped at the SerDes ports were wrong. The testbench
       names both edges there now. In the generated model of the top-level
       testbench, the partner's and the PHY model's processes that wait on
       ``rx_lfps`` and ``partner_tx_lfps`` run on their events, and the unit
       testbenches were not checked for this. From a two-state start, a
       register behind the link reset synchronizer keeps its start value
       until its first clock edge, because that reset is low from time zero
       and gives no falling edge, so the PHY model checks the transmitter's
       equalization only after its first electrical idle. The two simulators
       draw different values from ``$urandom`` for the same seed, so the PHY
       model's random bit offset differs (by 8 bits in
       ``u1_request_device_small``). The host then aligns and decodes at
       other cycles, and the testbench's status reads fall a few nanoseconds
       apart from those of the other simulator. A test must therefore not
       compare the device's state with the host's within a few cycles. The
       top-level testbench compiles its tasks as calls with ``IMPURE`` waived
       for ``dv/``, so a task that reads a net which nothing else reads can
       see a stale value, as ``tb_errlog`` does when built that way. The unit
       builds stay inlined for that reason, and the top-level builds are
       checked by their tests' results only. Verilator also keeps a released
       net at its forced value until its driver runs again, and the core
       tests force and release the device's AXI inputs.
       ``in_share_random_small``, ``in_share_random_large`` and
       ``in_share_abort_small`` are left out of the Verilator build of the
       core testbench: with them, Verilator's C++ defines the AXI memory
       model's struct types twice and does not compile. The cause was not
       found, and these tests run in the simulator only.
   * - Crossing resets and constraints
     - Each side of a crossing learns of the far domain's reset through a
       synchronizer in its own clock, with a release handshake. The unit
       tests ``async_fifo_reset_*`` and ``err_count_reset_*``
       (``dv/unit/common``) show that a side changes only at its own clock
       edges or its own reset, enters reset two or three of its edges after
       the far reset and leaves it only after the far side was held, and that
       no FIFO word or error count step appears that was not written or
       raised after the release. They fail on the RTL before the paired
       resets through the clock-edge checks. That RTL gave no phantom error
       count step in the simulator, because it has no reset skew, so the
       phantom step of that fault was reasoned, not shown.
       A far reset that the live side captures one edge late (a metastable
       first stage resolving to the old value) could let the live side take
       the far pointer's or count's jump to zero before its own reset. The
       crossing FIFOs, both elastic buffers (``az_rx_elastic`` and
       ``az_rx_elastic_g2``) and the error counts keep a published pointer or
       count through their side's reset, clear it only once the far side is
       seen held, and release the far side on a flag set at that edge. The
       write sides of the elastic buffers write nothing while held. The late
       runs ``async_fifo_reset_*_late``, ``rx_elastic_reset_*_late``
       (``dv/unit/rx``) and ``err_count_reset_*_late`` pass, and
       ``err_count_reset_*_late2`` capture the far reset two core edges late.
       In the elastic buffers the fault before this change reached only
       registers that the late reset clears at the same edge, so those runs
       detect it at the read strobe and the pointer views, not at the outputs.
       The level synchronizer checker reports a reset that is low at a single
       clock edge as a fault, so the FIFO test holds every reset across at
       least two edges of the slower clock. Synthesis warns that a clock edge
       can change two flops that meet in a reset synchronizer's chain reset,
       and that the bridge's flush flop resets registers of its own clock.
       The flush flop stays low for at least one core cycle, and the chain
       warning was read but not analysed further.
       On a layout of the large build from the RTL with the paired resets but
       before the three-stage error count, ``syn/pnr/corners.tcl`` (which
       ``make pnr`` runs, here run alone) gave a worst slack of +423.2 ps at
       the slow corner and +1,122.3 ps at the fast corner on the paths
       bounded by the maximum delay (core clock to link clock), and +68.8 and
       +30.7 ps on the minimum delay of 0 (receive clock to link clock). On
       the same RTL, ``make synth-unit UNIT=link TOP=az_link_bridge`` gave
       +1,412.6 ps on the worst bounded path into the link clock and
       +1,572.9 ps into the receive clock. Into the core clock its report
       shows only core paths, and a static timing run on its netlist with the
       same constraints gave +1,554.3 ps from the link clock and +1,561.0 ps
       from the receive clock, with +67.2 ps on the minimum delay of 0. The
       crossing slack of the RTL with the three-stage error count was not
       measured.
   * - EP0 hand-back
     - While another IN ring has work, a full EP0 is handed back after each
       of its packets, so its descriptor is fetched again for every packet
       of the data stage.
   * - Stream IN hand-back
     - A started stream IN descriptor is handed back like a bulk one, so
       while another IN ring has work it is fetched again for each packet.
       ``stream_in_wait_refuse`` cannot show at the ports whether the host's
       refusal met the descriptor handed back or taken again (its ``_busy``
       lines aim at the first).
   * - EOT fence after the streams are turned off
     - The IN channel clears the EOT fence of an endpoint only while the
       stream logic holds the endpoint's ring, which it does only while
       ``CFG.STREAMS`` is set. A probe that cleared ``CFG.ENABLE`` and
       ``CFG.STREAMS`` in one write after the EOT descriptor was taken left
       the fence set, and the endpoint, enabled again as an ordinary bulk
       ring, was never served. That write breaks the rule to change
       ``CFG.STREAMS`` only while ``CFG.ENABLE`` is 0. Two writes a few cycles
       apart race the end of the stream in the protocol layer and were not
       run. The probe is not in a test list.
   * - Kept OUT packet
     - The rest of a kept OUT packet that an abort or halt drops is released
       from the buffer only while the OUT engine is between packets, so it
       can wait behind another ring's transfer. The drop on a hot or warm
       reset or a link down reaches the engine as an abort does and has no
       test of its own.
   * - Status write errors on held rings
     - No test covers an AXI error of a status write on a stream or
       isochronous IN ring, whose completions are held.
   * - OUT packet voided by a disable
     - A packet that a disable empties while the DMA reads it leaves out of
       every descriptor's length, but the words written before the disable
       stay in memory past the reported length. When a data error and a void
       meet in one descriptor, it completes with the aborted code rather than
       the data error code. From reading only: if the abort reached the OUT
       engine only after the void packet's release while new packets were
       already committed, they would be written into the old descriptor. No
       run showed it, and the RTL before the void had the same exposure.
   * - Exit LFPS against Ping.LFPS
     - Widened by the 50 ns envelope delay, a 300 ns exit LFPS and a 200 ns
       Ping.LFPS can both arrive as an envelope of about 250 ns. The engine
       takes 8 ticks or fewer as a Ping.LFPS and 9 ticks as an exit, so a
       300 ns exit LFPS whose rise is delayed by 50 ns is not answered
       (``lfps_delay_u1_exit_large``, ``lfps_delay_u1_exit_small``). A
       partner that sends its exit LFPS until it sees the answer is
       answered.
   * - Gen 1 descrambler restart after a short loss
     - The descrambler starts its ordered-set walk and LFSR again only once
       the read side has stalled for two cycles while the alignment,
       synchronized into the link domain, is lost and ``rxe_locked`` is low.
       When the alignment returns before the buffer has drained, or is lost
       for a single receive cycle, no restart happens and the walk runs on
       from the old words into the new ones, and a set cut after its COMs can
       then cost the first new set. Words stranded behind an underflow come
       out after the restart. Only cuts by electrical idle of 200 receive
       cycles or more were tested at the receive path (``rx_sets_cut`` and
       the ``rx_sets_cut_lanes`` tests), and the drain with a stall in
       ``rx_descramble_drain``.
   * - Gen 1 sets before electrical idle
     - ``rxe_locked`` falls as soon as the read side sees the loss of
       alignment, and the buffer still holds up to 44 symbols then, so the
       last whole sets before electrical idle leave it unlocked and the
       ordered-set receiver ignores them. In ``rx_sets_cut_lanes_fast`` and
       ``rx_sets_cut_lanes_slow`` one whole set was lost this way in 520 of
       the 600 periods and two in 76. Whether the link training counts rely
       on those sets was not checked.
   * - Gen 1 kind after a dropped COM
     - After an overflow that drops a TS1 or TS2 whole with its COMs, the
       descrambler decides between a TS1 or TS2 and a TSEQ at TSEQ symbol 16,
       the first symbol at which logical idle and a TSEQ differ. Packet data
       of that shape in U0 (the expected TSEQ symbol in lane 0 and D10.2 at
       symbol 16, with no K symbol in the word) would be taken for a TSEQ,
       and the symbols to that TSEQ's end would pass without descrambling.
   * - Coverage of known failures
     - ``make coverage`` reports the listed failing tests as known failures
       and does not count what they reach.
   * - IN enable after a quick disable
     - The DMA stops an aborted IN packet in the cycle in which the buffer
       first sees the disable, one core cycle after the CFG write, but holds
       a word or commit it had offered until the buffer takes it. The buffer
       takes nothing while the transmitter reads it, which ``prot_reenable``
       (``make test-unit``) saw for up to 10 cycles in a row, and back-to-back APB writes leave
       ``CFG.ENABLE`` low for only 2 cycles. The buffer therefore raises the
       enable only after a cycle in which the DMA offers the endpoint
       nothing. This relies on the two DMA properties, which are assertions
       of the DMA checker in simulation and are not proven. The buffer's
       formal proof assumes no DMA item without fill space, so it does not
       reach the held case. ``prot_reenable`` drives a model of the DMA.
       ``fault_in_reenable_fast_large`` sets ``CFG.ENABLE`` again two core
       cycles after clearing it, at 63 places of a bulk IN transfer, and
       passes.
