Link error and low-power verification
=====================================

The link error tests run ``az_usb3_dev`` under full traffic while the host
injects one link error at a time, and they check both the data and the
reaction to each error. The traffic comes from the host protocol engine of
`Protocol and DMA verification <verification_core.rst>`_, and the errors come
from the Gen 1 host partner and the PHY model of
`Verification <verification.rst>`_. Every payload byte is compared end to end
by the scoreboards, and every header that the host sends is checked on its way
into the protocol layer by a bound checker at the link/core bridge.

Traffic
-------

``traffic_errors`` in ``dv/tests/core/core_test.sv`` (with
``dv/tests/core/core_traffic.svh``) trains the link, then runs these sources at
once until the last error has been judged:

============== ================================================================
Source         Transfers
============== ================================================================
EP1 OUT        bulk, 1,024-byte packets, burst 8, 1 to 6,000 bytes each
EP2 OUT        bulk, 1,024-byte packets, burst 4, 1 to 6,000 bytes each
EP1 IN         bulk, 1,024-byte packets, burst 8, 1 to 6,000 bytes each
EP2 IN         bulk, 1,024-byte packets, burst 4, 1 to 6,000 bytes each
EP0            GET_DESCRIPTOR of 1 to 600 bytes or a control write of 1 to
               300 bytes, 2 to 8 us apart
AXI memory     60 % ready and 70 % response valid, 300 ns latency
============== ================================================================

Each bulk transfer uses one descriptor, and its length is never a multiple of
the packet size, so every transfer ends with a short packet. OUT buffers are
filled with a marker before each transfer. The host engine runs one task per
pipe and keeps the packets of each pipe in their own queue
(``core_host.shared_port``). The host partner runs its own PENDING_HP_TIMER,
CREDIT_HP_TIMER and tU0RecoveryTimeout in this test, as a real host port does,
so a header that the device never sees is resent after Recovery.

Errors and reference reactions
------------------------------

The test draws the error kinds in turn, so a run of N errors applies each kind
N/26 times. Framing errors step through the four symbol positions, and the
other kinds through 16 variants (symbol position of a K symbol, pair of bad
framing symbols, which word of a link command is bad). After arming an error
the test waits until it has gone out, then 8 us for every timer to act, or
until the Recovery that the kind must cause, and then until the link has been
in U0 for 6 us. It reads all 25 error counters before and after. The host
counts a Recovery when it decides on one and the device when it enters it, so
the test reads the counters again when the host's Recovery count moves during
the reads or in the 2 us after them.

The reference reaction of each kind is the growth allowed for each error
class. A class that is not listed must not grow. Recovery means that the
host partner saw exactly one Recovery and that ``ERR_COUNT[18]`` grew by one.
A cause of Recovery means that at least one of the classes named grew.

====================================== ============================================ ==========
Error, from the host                   Classes allowed to grow                      Recovery
====================================== ============================================ ==========
one bad HPSTART, DPPSTART, DPPEND or   framing tolerated, exactly 1                 no
LCSTART symbol
two bad HPSTART symbols                header sequence, 0 to 4                      yes
two bad DPPSTART symbols               CRC-32, 0 to 1                               no
two bad DPPEND symbols                 CRC-32, PENDING_HP_TIMER, CREDIT_HP_TIMER    maybe
                                       0 to 1, header sequence 0 to 4, LGOOD and
                                       LCRD order 0 to 2
two bad LCSTART symbols on an LGOOD,   LGOOD order 0 to 4, PENDING_HP_TIMER 0 to 1, yes, with
an LGOOD withheld once                 one of them                                  a cause
two bad LCSTART symbols on an LCRD     LCRD order 0 to 4, CREDIT_HP_TIMER 0 to 1,   yes, with
                                       one of them                                  a cause
header CRC-16                          CRC-16, LBAD sent, LRTY received, 1 each     no
header CRC-5                           CRC-5, LBAD sent, LRTY received, 1 each      no
K symbol in a header                   LBAD sent and LRTY received 1 each, CRC-16   no
                                       or CRC-5 0 to 1
header sequence number                 header sequence, 1 to 4 (every header that   yes
                                       arrives before Recovery starts counts)
DPP CRC-32                             CRC-32, 1                                    no
LGOOD out of order                     LGOOD order, 1 to 2                          yes
LCRD out of order                      LCRD order, 1 to 2                           yes
CRC-5 on one or both words of LGOOD    CRC-5 1 to 2, LGOOD order 0 to 4,            yes, with
                                       PENDING_HP_TIMER 0 to 1                      a cause
LGO_U1 paired with LGO_U2              none                                         no
every LGOOD withheld until Recovery    PENDING_HP_TIMER, 1                          yes
every LCRD withheld until Recovery     CREDIT_HP_TIMER, 1                           yes
LBAD from the host                     none, and one LRTY from the device           no
LBAD, then Recovery when LRTY arrives  none                                         yes
PHY bit error towards the device       classes 0 to 18, 0 to 64                     maybe
lost alignment (the bit stream shifted classes 0 to 18, 0 to 64, decode 1 to 64     yes
by a part of a symbol)
no error                               none                                         no
====================================== ============================================ ==========

A false comma from a flipped bit shifts the symbol boundary until the next
SKP ordered set, 354 symbols or 44 link commands later, which bounds the link
classes of the last two kinds at 64.

The host partner runs its timers by the rules of USB 3.2 section 7.2.4.1:
PENDING_HP_TIMER is held from an LBAD until the first resent header goes out,
and CREDIT_HP_TIMER starts again with every header or resent header it sends.
A Recovery that the host starts on one of its own timers is the host's
reaction and is allowed on top of the reference reaction, once for each
expiry. Such a Recovery can also come before the device's reaction and take
its place, so the lower bounds and the cause check are dropped for that
error. It happens mostly after Recovery, while the host resends 1 KB DPPs, and
the summary counts it for each kind. After any Recovery an LRTY that was on
the wire may be ignored, so the LRTY count may then stay flat.

Three cross-checks apply to every kind. The LBAD count of the device equals
the number of LBAD that the host received, plus at most one for each Recovery
(the device counts an LBAD when it decides on it, and one decided as Recovery
starts is never sent), the Recovery count equals the host's Recoveries, and
without Recovery the LRTY count equals the LRTY that the host sent. Every DP that the protocol layer does not commit counts a discarded DPP
(``prot_dpp_discarded``), which under traffic includes the DPs of a burst that
draw NRDY, so ``ERR_COUNT[23]`` is only bounded (0 to 32) per error.

At the end the scoreboards must have received every byte once and in order,
and the test prints a table of the kinds with their Recoveries and the number
of wrong reactions.

Header order at the bridge
~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/sva/az_header_order_sva.sv`` is bound to ``az_link_bridge`` in every test
that reads ``dv/sva/all.f``. It checks that each header written into the
receive header crossing (``lrh_*``) is the host partner's next new header in
the current link session, so no header is lost, repeated or reordered across
retries and Recoveries. It also checks that the core pops (``brh_*``) exactly
the headers written, in order. Headers that a flush on ``ltssm_link_init`` or a
reset of one side removes may be skipped. At the end of a run it prints how
many headers were written and popped.

Packets cut by Recovery at Gen 2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the device enters Recovery it can cut the packet or link command that it
is sending. At Gen 2 the rest of that data block is then filled with idle
symbols (5Ah), and the first ordered set of Recovery follows in the next
block, ahead of any SKP (`Transmit path`, section Gen 2 SKP and SYNC schedule).
The fill can complete a header or a link command, or carry a full-length DPP
past its end, so the host partner's parser holds such an item instead of
failing it. An item is held when its last four symbols are idle fill and it
would otherwise fail: a header with a bad CRC, a link command, or a DPP that
has passed the largest length without an end set. Idle symbols after it are
taken as fill. If the next block is a TS1, TS2, TSEQ or SDS, the item is
dropped as cut, and the partner notes "packet cut by an ordered set after the
idle fill of its last block". At the first symbol that is not fill, or at any
other block (a SKP included), the item is judged as it was received, so a
damaged item that is followed by more data still fails.

``partner_cut_selftest`` (``dv/tests/core/core.list``) hands the host
partner's parser data, TS1, TS2 and SKP blocks directly. It checks that a
header cut before its CRC, a link command cut after LCSTART and a full-length
DPP cut before DPPEND are dropped without a failure when TS1 or TS2 follows,
that the same header is counted as bad when a data block, a SKP block or a
new start set in the same block follows, that the command and the DPP are
judged the same way at a data block, and that a good header is taken at its
last symbol without waiting for the next block.

Directed tests
--------------

These top-level tests in ``dv/tests/tb_test_errors.svh`` run at both builds
from ``dv/tests/top.list``.

======================== ===========================================================================
Test                     Stimulus and check
======================== ===========================================================================
``dph_framing``          32 SETUP DPHs with one bad HPSTART symbol at each position, later back to back
                         with PINGs: every SETUP stored, 32 framing-tolerated errors, no LBAD, no
                         discarded DPP, no CRC-32 error
``lcrd_framing``         LCRD_x with one bad LCSTART symbol at each position: 4 framing-tolerated
                         errors, no LCRD order or CREDIT_HP_TIMER error, no Recovery
``hp_lost``              SETUP with two bad HPSTART symbols, for each adjacent pair: Recovery, the
                         SETUP resent and stored, 3 header sequence errors
``dpp_start_lost``       SETUP with two bad DPPSTART symbols: not stored, no Recovery, the next SETUP
                         stored
``dpp_end_lost``         SETUP with two bad DPPEND symbols followed by a PING, with the host's timers
                         on: the PING is answered after the host's Recovery, the next SETUP stored
``lbad_credit``          six headers with a CRC-16 or CRC-5 error among SETUPs and PINGs, with the
                         host's timers on: every LBAD answered, the host holds its four credits again,
                         no Recovery
``lbad_credit_late``     the host answers a PING_RESPONSE with LBAD 2.7 us late and returns the
                         credit of the resent one 2.8 us late, 5.6 us after the first send but 3 us
                         after the resend: LRTY, the resend with DL, no Recovery and no
                         CREDIT_HP_TIMER or PENDING_HP_TIMER count
``reset_rx_traffic``     ``rx_rst_n`` alone during traffic: no counter moves across the reset except
                         one Recovery entry, Recovery, no class grows by more than 2, no link down,
                         hot reset, warm reset or U0 entry from Polling, PINGs answered afterwards
``reset_link_traffic``   ``link_rst_n`` alone during traffic: no counter moves across the reset,
                         training again, link down and U0 entry set
``reset_core_traffic``   ``core_rst_n`` alone during traffic: every counter reads 0 after the reset,
                         no link event, training again after CONNECT
======================== ===========================================================================

Two errors of the Gen 2 error runs have directed tests of their own in
``dv/tests/core/core_test_faults.svh``, run from ``dv/tests/core/core.list``
on the large build. Each error is judged by the reference reaction of the
error run above, with the Gen 2 changes of `Protocol and DMA verification
<verification_core.rst>`_, and by the same cross-checks of LBAD and
Recovery counts.

=================================== =====================================================================
Test                                Stimulus and check
=================================== =====================================================================
``fault_dpp_start_header_gen2``     error 1,149 of ``traffic_errors_10k_gen2_3``, made certain: three
                                    1,024-byte DPs to EP1 OUT, each with two bad DPPSTART symbols (0 and
                                    1, 1 and 2, 2 and 3) after a DPH that the device accepts. The payload
                                    holds, at bytes 16 and 517, an HPSTART and a PING with good CRC-16 and
                                    CRC-5 and the next two sequence numbers that the device expects. The
                                    DP must draw an ACK with Rty, the payload must not be taken for a
                                    header, the resent DP must draw an ACK, and the descriptor must hold
                                    every byte once
``fault_dpp_start_header``          the same at Gen 1, where the bytes of the payload are data symbols and
                                    can never form a framing set
``fault_lost_alignment_gen2``       error 1,765 of ``traffic_errors_10k_gen2_0``: 20 shifts of the receive
                                    stream by 1 to 31 bits under bulk traffic each way on EP1 and control
                                    transfers, six at once and 14 placed 0 to 38 blocks before the host's
                                    next SKP ordered set, each checked for 1 to 64 block header errors and
                                    one Recovery, and traffic must move again afterwards
=================================== =====================================================================

On the design of this release ``fault_dpp_start_header_gen2`` fails (see
`Known issues <known_issues.rst>`_), and the other two pass. At Gen 1 each of
the three DPs counted one discarded DPP and nothing else. In
``fault_lost_alignment_gen2`` 18 shifts counted 4 block header errors, one 5
and one 7, each with one Recovery, so the case of error 1,765, which counted
none, was not reproduced. The Gen 2 runs simulate about 1.1 ms, of which
training takes 0.8 ms.

The pulse synchronizer is tested alone by ``dv/unit/common/tb_sync_pulse.sv``
in five clock pairs (``dv/unit/common/tests.list``). After an odd number of
delivered pulses, so that the source toggle is set, it resets the source side
alone, both sides together, or the source side with a pulse in flight, and
checks that no destination pulse appears without a source pulse and that no
pulse arrives twice. The two runs named ``_destination`` add
``+destination_resets``, which also resets the destination side alone, with
and without a pulse in flight.

The paired crossing resets are tested by two more benches of that list.
``tb_async_fifo_reset.sv`` runs the asynchronous FIFO in the four link and
core clock pairs and the receive to link pair with words flowing both ways at
random, and in 2,000 rounds resets the write side, the read side, both, or one
side again while the other is being released, each at a random phase and for
at least two edges of the slower clock. It checks that each side's pointers,
synchronizers and outputs change only at its own clock edges or at its own
reset, that a side enters reset two or three of its own edges after the far
reset and leaves it only after the far side was held, that a side in reset
shows neither ready nor valid, and that every word read was written after the
write side's last release, in order and with no gap unless a reset came
between. ``tb_err_count_reset.sv`` runs the link/core bridge at Gen 1 and
Gen 2 clocks with errors on two receive and two link classes, and in 1,000
rounds resets the link, receive or core domain alone, the link and receive
domains together, or one of them again during its release. It checks that the
core never counts more steps than the source counted errors, that it loses
only errors of the last cycles before a source reset, and that each side's
counter registers change only at its own clock edges or its own reset. The
runs named ``_late`` are compiled with ``LATE_FAR_CAPTURE``, which makes both
of the live side's far-reset synchronizers take the old value at their first
edge after each far reset, as a metastable first stage may.

Error log
---------

``error_log_link`` in ``dv/tests/tb_test_errlog.svh`` runs at both builds from
``dv/tests/top.list`` and checks the whole error log against the error log
model of ``dv/tb/tb_model_pkg.sv``. Each step clears the first-error capture,
applies one error on a quiet link at Gen 1, waits 3 us for the counts and
records to reach the core domain, and then compares all 26 counters, the
captured class, the detail word under a mask of the fields that the step
fixes, and ``ERR_FIRST_TIME``. The model keeps a range for each count, and the
time must fall between the start of the step and its end, counted in core
cycles from the release of ``core_rst_n``. The last step clears the counters
alone and checks that the capture stays.

=============================== ============================================== ===============================
Step                            Counts                                         Capture and detail
=============================== ============================================== ===============================
one bad HPSTART, LCSTART,       framing tolerated 1 each                       class 4, set 1, 2, 3 and 4
DPPSTART and DPPEND symbol
header CRC-16                   CRC-16, LBAD sent, LRTY received, 1 each       class 6, type and sequence
header CRC-5                    CRC-5, LBAD sent, LRTY received, 1 each        class 5, the link control word
header sequence number          header sequence, Recovery entry, 1 each        class 10, received and expected
LGOOD out of order              LGOOD order 1 to 2, Recovery entry 1           class 11, its sequence number
LCRD out of order               LCRD order 1 to 2, Recovery entry 1            class 12, the command word
LGOOD withheld                  PENDING_HP_TIMER, Recovery entry, 1 each       class 13, one unacknowledged
LCRD withheld                   CREDIT_HP_TIMER, Recovery entry, 1 each        class 14, three credits held
no link command from the host   tU0RecoveryTimeout, Recovery entry, 1 each     class 17, detail 0
LGO_U1 without LPMA, then exit  PM_ENTRY_TIMER 1, Recovery entry 0 to 1        class 16, U1
LGO_U1 of the device unanswered PM_LC_TIMER, Recovery entry, 1 each            class 15, U1
one invalid 10-bit code         8b/10b decode 1, disparity 0 to 1              class 0
one code of the other disparity disparity 1 to 2                               class 1
=============================== ============================================== ===============================

The invalid code (0001100111b) has five ones and no run longer than three,
so it cannot form a comma. Its 6-bit sub-block has four ones and its 4-bit
sub-block one, so the decoder's running disparity ends negative after it, as
`Receive path <receive.rst>`_ gives for invalid groups. When the host's
disparity was positive, a later code counts one disparity error. The
other-disparity code leaves the host's running disparity
where it was, so a receiver that takes its disparity from each code sees one
error. ``error_log_block_header`` (large build, Gen 2 host) trains at Gen 2,
sends one block header that is two bits away from both valid values while the
link is idle, and expects exactly one block header error, captured with
detail 0, and nothing else. Classes 21 and 22 are checked with their detail by
``error_log`` in `Protocol and DMA verification <verification_core.rst>`_,
class 23 is counted by ``iso_service``, class 24 is checked by
``td7_33_compliance`` and class 25 with its detail by ``iso_service``.
``error_log_elastic`` (both builds) stops the host's SKP ordered sets and
moves its clock 2,000 ppm until the Gen 1 elastic buffer reports an error, expects at least one elastic buffer error
and a receive class captured first, and then restores SKP and the clock. The
device answers nothing after the error until the host's PENDING_HP_TIMER
takes the link through Recovery, after which a PING is answered. This is the
expected reaction: the dropped symbols leave the Gen 1 descrambler out of step
until the next COM, which in U0 comes only with the TS1 of Recovery. Classes 19
and 20 are produced by ``ecc_buffers`` (`Verification <verification.rst>`_,
section Endpoint buffer ECC).

Low-power states, Hot Reset and Compliance
------------------------------------------

These top-level tests in ``dv/tests/tb_test_power.svh`` run at both builds
from ``dv/tests/top.list``. The host partner's part is in
``dv/tb/tb_partner_power.svh``. It sends LGO_Ux and, after LAU, LPMA, and then
goes to electrical idle once the LPMA and any packet ahead of it have left. In
the state it answers an exit LFPS from the device after 400 ns, ignores a burst
shorter than 300 ns as Ping.LFPS, or starts the exit itself and holds its LFPS
until its minimum (900 ns for U1, 80 us for U2 and U3) and 600 ns after the
device's answer, plus an extra time set by the test. After the handshake both
sides go through Recovery to U0. It also sends TS2 with the Reset bit for a
hot reset from Polling.Configuration or Recovery.Configuration, and a warm
reset as one long LFPS.

The LFPS limits are those of USB 3.2 for the device's side, as the link layer
compliance tests (TD7.23 to TD7.25) check them. The answer time is measured at
the host side of the PHY model. The length of the device's LFPS is t13 - t11 of
the USB 3.2 exit handshake, from the rising to the falling edge of the device's
own burst, and the tests take it both at the host and at ``phy_tx_lfps``, where
the two must agree within 20 ns. The host keeps the falling edge even when the
device's burst ends while its own LFPS is still on.

==================== ========================= ===================================
Exit from            Device answers after      Device LFPS lasts
==================== ========================= ===================================
U1                   300 ns to 2 us            0.9 to 1.2 us
U2                   300 ns to 2 ms            80 us to 2 ms
U3                   300 ns to 10 ms           80 us to 10 ms
==================== ========================= ===================================

As responder in a device-started exit the host sends 0.9 and 1.2 us in U1 and
80 and 93 us in U2 and U3. 93 us stands for the longest response because the
device's Recovery.Active timeout is scaled with the other timers (12 ms
divided by 2^6 is 187 us), while the 2 ms and 10 ms limits of USB 3.2 would
outlast it.

================================ ====================================================================
Test                             Stimulus and check
================================ ====================================================================
``td7_17_port_config_timeout``   the host never sends Port Configuration: eSS.Disabled 19.5 to
                                 30 us after the Port Capability reached the host (the timer starts
                                 at the transmit crossing), held with CONNECT set, then CONNECT 0
                                 and 1 trains again with the exchange
``td7_22_pm_entry_timer``        LGO_U1 and LAU without LPMA: U1 when PM_ENTRY_TIMER expires, one
                                 PM_ENTRY_TIMER error, exit by the host
``td7_23_u1``                    LGO_U1, LAU, LPMA, U1 held 2 to 20 us, exit by a host LFPS of
                                 exactly 300 ns and then of exactly 2 us: the answer time and length
                                 of the device's LFPS, Recovery, U0 and a PING answered
``td7_24_u2``, ``td7_25_u3``     the same in U2 and U3, with the host's LFPS held until 600 ns after
                                 the answer and then 10 us longer
``u1_exit_device``,              the device starts the exit (UX_EXIT in U1 and U2, REMOTE_WAKE in
``u2_exit_device``,              U3), the host answers at its shortest and longest LFPS: the
``u3_wake_device``               device's LFPS length, Recovery, U0 and a PING answered
``u1_request_device``            U1_REQ: LGO_U1 from the device, LAU, LPMA from the device, U1,
                                 UX_ACCEPTED alone in ``LINK_EVENT``, exit by the host
``u1_request_timeout``           U1_REQ with the LGO_U1 left unanswered: Recovery, one PM_LC_TIMER
                                 error
``u2_request_device``            U2_REQ: LGO_U2 from the device, LAU, LPMA, U2 at both ends without
                                 U1, U2 and UX_ACCEPTED in ``LINK_EVENT``, exit by the host, then
                                 four SETUPs stored with their payload and a PING answered
``u1_request_rejected``          U1_REQ answered with LXU: U0 kept without Recovery or LPMA,
                                 UX_REJECTED alone in ``LINK_EVENT``, ``IRQ_PM_EVENT``, no
                                 PM_LC_TIMER error, then four SETUPs stored and a PING answered
``inactive_recovery_timeout``    the host goes quiet in U0: Recovery.Active times out into
                                 eSS.Inactive after 187.5 us (12 ms scaled) on the model's path, one
                                 LTSSM timeout error, eSS.Inactive held in electrical idle across a
                                 detection that finds the receiver, then a detection without it
                                 leads to Rx.Detect and training to U0
``lgo_header_pending``           LGO_U1 while the device's PING_RESPONSE waits for its delayed
                                 LGOOD: LXU, HOST_UX_REJECTED in ``LINK_EVENT`` and U0 kept, then
                                 LGO_U1 accepted
``reset_in_low_power``           ``rx_rst_n``, ``core_rst_n`` and ``link_rst_n`` alone in U1, U2 and
                                 U3: the state kept after a receive reset and left by the host's
                                 exit, an APB read in the first cycle after a core reset and
                                 eSS.Disabled, training again after a link reset
``td7_27_hot_reset_polling``     the host answers the device's TS2 in Polling.Configuration with
                                 TS2 with the Reset bit: at least 16 TS2 with the Reset bit back,
                                 Hot Reset.Active, Hot Reset.Exit and U0, ``IRQ_HOT_RESET``, no LMP,
                                 U0 held 781 us (50 ms scaled) with PINGs answered
``td7_28_hot_reset_u0``          the same from U0 through Recovery
``td7_33_compliance``            the host never answers Polling.LFPS: Compliance after the
                                 Polling.LFPS timeout, one LTSSM timeout error, Compliance held,
                                 every pattern's words and equalization with a Ping.LFPS between
                                 patterns and CP0 again after the last (`Verification
                                 <verification.rst>`_, section Compliance patterns), then a warm
                                 reset of 562 us, Rx.Detect, training to U0, ``IRQ_WARM_RESET``,
                                 U0 held
``rx_detect_disabled``           no receiver: eight receiver detections, then eSS.Disabled held
                                 with a receiver present, CONNECT set and a warm reset sent, no
                                 further detection, no LTSSM timeout error, ``LINK_EVENT.DISABLED``,
                                 then CONNECT 0 and 1 trains to U0
================================ ====================================================================

The core-level test ``low_power_traffic`` moves checked bulk data before U1,
U2 and U3 and after each exit, and ends U2 from the device with an ERDY
(`Protocol and DMA verification <verification_core.rst>`_).

Running
-------

The short run of 104 errors per build is part of ``make test``. The long runs
apply 10,000 errors per build in four runs of 2,500, with ``+keep_going`` so
that a wrong reaction is counted and the run goes on:

.. code-block:: sh

   make test-errors JOBS=2
   python3 dv/bin/run_tests.py dv/tests/errors.list --build ../build/errors --jobs 2

Plusargs of ``traffic_errors``:

================== ====================================================================
Plusarg            Effect
================== ====================================================================
``+errors=N``      number of errors (100 by default)
``+kind=K``        apply only kind K (0 to 25, in the order of the table above)
``+sources=H``     traffic sources as a hexadecimal mask: 1 EP1 OUT, 2 EP2 OUT, 4 EP1 IN,
                   8 EP2 IN, 10 EP0
``+first=N``       number the errors from N, so that the kinds and variants of a long run
                   come first (the link state before them differs)
``+link_trace=T``  from T us on, print every header and link command that the host sends
                   and receives, and the packets of the host engine
``+keep_going``    count wrong reactions and go on instead of stopping at the first
``+ready_percent`` AXI ready probability, and ``+valid_percent`` the response valid one
================== ====================================================================

Results
-------

The first full set of runs was made with ``make test-errors JOBS=1`` on main
at commit be42a9d plus this branch, and took 1,851 s of wall time for both
builds. The first runs of the large build shared the machine with other
simulations, so their times are the longest.

================ ======= =========== ========= ================ ================= ==========
Build and run    Errors  Transfers   Bytes     Wrong reactions  Scoreboard errors Wall time
================ ======= =========== ========= ================ ================= ==========
large, seed 900  2,500   7,009       18.9 M    125              0                 304 s
large, seed 901  2,500   6,995       18.8 M    115              0                 346 s
large, seed 902  2,500   6,982       18.8 M    16               0                 479 s
large, seed 903  2,500   7,186       19.2 M    25               0                 159 s
small, seed 950  2,500   6,995       18.8 M    16               0                 161 s
small, seed 951  2,500   7,101       18.8 M    22               0                 167 s
small, seed 952  2,500   7,043       18.9 M    24               0                 111 s
small, seed 953  2,500   5,378       14.8 M    63               53                121 s
================ ======= =========== ========= ================ ================= ==========

The first two large runs still counted the host's own timer Recoveries as
wrong reactions, which the later runs allow. What remained was that the
transmit path put SKP inside packets after a Recovery under traffic, that the
protocol layer sent DPPs whose length differed from their DPH when several IN
endpoints and EP0 sent at once, that the device's PENDING_HP_TIMER or
CREDIT_HP_TIMER expired in about one in sixteen LBADs from the host, and that
in the last small run every bulk pipe seemed to stop answering for about 70 us,
which came from the testbench fault described below.

The second set ran with ``make test-errors JOBS=2`` on main at commit 1ea781f,
where the first two faults are fixed. It was stopped with seeds 951 and 953
of the small build unfinished, to leave time for the other tests, so the small
build has 5,000 errors on this commit. A wrong reaction here counts every failed check in the window of an
error, so the traffic failures below count too.

================ ======= =========== ========= ================ ================= ==========
Build and run    Errors  Transfers   Bytes     Wrong reactions  Scoreboard errors Wall time
================ ======= =========== ========= ================ ================= ==========
large, seed 900  2,500   4,289       12.5 M    85               83                625 s
large, seed 901  2,500   4,442       12.8 M    90               76                653 s
large, seed 902  2,500   3,912       11.0 M    278              343               1,047 s
large, seed 903  2,500   4,506       12.9 M    89               72                531 s
small, seed 950  2,500   4,323       12.5 M    92               75                513 s
small, seed 952  2,500   4,735       13.5 M    82               68                475 s
================ ======= =========== ========= ================ ================= ==========

Every run fails, but most of what these runs and the last small run of the
first set report came from the testbench. Its host packet layer read on
through a DPP that the device had cut by entering Recovery, and so lost the
TPs that followed, among them the ERDYs of EP0 and of the IN endpoints. That
is fixed, and 600-error runs of both builds on commit 1ea781f then show no
scoreboard error and no missing ERDY. What remains in them is a few timer
Recoveries after the host's LBAD and the order and sequence counts, which the
reference reactions now allow up to four. The long runs were not repeated
after these changes.

The third set ran with ``make test-errors JOBS=4`` on the released commit, on
an eight-core machine shared with one CI run. Each run applied its 2,500
errors, so both builds took 10,000. A wrong reaction below is one error whose
reaction failed at least one check.

================ ======= ================ ============================ =========
Build and run    Errors  Wrong reactions  Transfers that never ended   Wall time
================ ======= ================ ============================ =========
large, seed 900  2,500   2                0                            115 s
large, seed 901  2,500   13               0                            121 s
large, seed 902  2,500   6                11                           121 s
large, seed 903  2,500   5                0                            121 s
small, seed 950  2,500   9                0                            287 s
small, seed 951  2,500   14               0                            330 s
small, seed 952  2,500   11               0                            318 s
small, seed 953  2,500   11               0                            311 s
================ ======= ================ ============================ =========

Runs of this release
~~~~~~~~~~~~~~~~~~~~

The fourth set ran with ``make test-errors JOBS=3`` on the released commit,
on an eight-core machine shared with a CI run and a layout. The stop of seed
902 was an IN retry lost in the protocol layer, and the timer expiries after
an LBAD came from CREDIT_HP_TIMER running on through the resend. Both are
fixed, and the test's counting window was fixed.

=================== ======= ================ ========================================= =========
Build and run       Errors  Wrong reactions  Result                                    Wall time
=================== ======= ================ ========================================= =========
large, seeds 900-3  10,000  0                all pass                                  318-843 s
small, seeds 950-3  10,000  0                all pass                                  220-278 s
Gen 2, seed 960     2,500   0                checker ``a_charges_covered``, parser     360 s
Gen 2, seed 961     2,500   0                checker ``a_charges_covered``             325 s
Gen 2, seed 962     2,500   0                host partner's parser                     332 s
Gen 2, seed 963     2,500   0                host partner's parser                     365 s
=================== ======= ================ ========================================= =========

No byte was lost, duplicated or reordered in any run. The Gen 2 failures are
explained, and the runs repeated, in the section Gen 2 runs after the fixes.

Most wrong reactions are a CREDIT_HP_TIMER expiry and its Recovery after an
LBAD from the host or after a Recovery during a retransmission, and
differences of one between the Recoveries that the host and the device count
for two errors in a row. In the large run with seed 902 the device stopped
serving EP0 IN and two bulk IN endpoints and owed ERDYs that never came, so
eleven transfers never ended. No byte that arrived was wrong in any run.

These runs were traced again with ``+link_trace``. The stop came after error
2,220 (a CRC-5 error in a host header), not after error 1,724, which was only
the last error counted as a wrong reaction before it. The host's CREDIT_HP_TIMER
expired while its resend waited behind 1 KB DPPs, and its Recovery cut the
device's DP 12 of EP1 IN. After Recovery the device resent the DPH, the host
asked for DP 12 again with a retry ACK, and the device sent DP 13 instead and
never DP 12, which held every IN endpoint behind it. The same run started
from error 2,210 with ``+first`` does not stop, so the shortest run that shows
it is the whole of the first 2,230 errors (about 150 s on a quiet machine).

The wrong reactions have these causes:

========================================== ==================================================
Wrong reaction                             Cause and action
========================================== ==================================================
CREDIT_HP_TIMER and Recovery after an LBAD the device ran the timer on from the last LCRD
from the host                              through the LBAD and the resend, where USB 3.2
                                           starts it again with the resent header. Design
                                           fault, shown alone by ``lbad_credit_late``
CREDIT_HP_TIMER after a Recovery during    the same fault
the resends
a Recovery count one off between two       the host's Recovery started while the counters
errors                                     were read. Testbench fault, fixed
the host's own timers expiring after an    the host restarted PENDING_HP_TIMER on LBAD rather
LBAD or a Recovery                         than on the resend, and CREDIT_HP_TIMER only on
                                           LCRD. Testbench fault, fixed
an LBAD counted but not received after     the device counts an LBAD when it decides on it.
lost alignment                             Reference too strict, fixed
17 CRC-5 errors from one PHY bit error     bound of 16 not derived from any rule. Reference
                                           bound now 64, from the SKP spacing
no CREDIT_HP_TIMER count for withheld      the host's own PENDING_HP_TIMER expired first.
LCRDs                                      Reference fixed as above
DP 12 of EP1 IN never resent (the stop)    design fault in the protocol layer (a retry ACK in
                                           the cycle of a DP leaving)
========================================== ==================================================

A fourth, short set ran on main at commit 4d5e7ed with this testbench, the
fixed reference reactions and the host's timers of USB 3.2, 600 errors per
build on a machine with a load average near 70:

================ ======= =========== ================ ===================================
Build and run    Errors  Transfers   Wrong reactions  Other failures
================ ======= =========== ================ ===================================
large, seed 902  600     2,076       1                ``a_skp_spacing`` of
                                                      ``az_tx_path_sva`` for 187 cycles
small, seed 953  600     2,092       0                none
================ ======= =========== ================ ===================================

The wrong reaction is the CREDIT_HP_TIMER expiry after an LBAD from the host
(error 255), the design fault that ``lbad_credit_late`` shows alone, and the
assertion fired during the same error, while the device sent two 1 KB DPPs
with no SKP between them. The 10,000-error runs were not repeated on this
commit.

Gen 2 runs after the fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The Gen 2 runs above failed for two reasons, neither of them a wrong reaction
of the device. The host partner's parser read the idle fill of an item that
Recovery had cut (seeds 960, 962 and 963), which the rule in Packets cut by
Recovery at Gen 2 now handles. The checker ``a_charges_covered`` of
``az_link_retry_sva`` (seeds 960 and 961) cleared its count of received
credits at U0 entry. The far end finishes Recovery first, and its
advertisement can reach the device in Recovery.Idle and in the cycle of U0
entry. The device keeps those credits, as it must, so the checker saw two
fewer credits than the device held and failed once the charges caught up. It
first failed at error 361 of seed 960 and at error 1,505 of seed 961, both lost
alignments. The checker now counts per link session.

You can repeat the first failure of seed 960 by running the list line of
``traffic_errors_10k_gen2_0`` with ``+errors=362`` on a tree from before the
checker change (46 s). Starting from the error with ``+first=361`` does not
show it, because the link state differs.

The four runs were then repeated on main at commit d17b50c, two at a time on an
eight-core machine shared with other simulations:

.. code-block:: sh

   python3 dv/bin/run_tests.py dv/tests/errors.list --only traffic_errors_10k_gen2_ --jobs 2 --build BUILD_DIR

Held items are those that the parser held on idle fill and dropped when the
ordered set of Recovery followed.

================ ======= =========== ========= ================ ============ ======== =========
Run              Errors  Transfers   Bytes     Wrong reactions  Held items   Result   Wall time
================ ======= =========== ========= ================ ============ ======== =========
Gen 2, seed 960  2,500   19,520      53.5 M    0                8            pass     1,050 s
Gen 2, seed 961  2,500   19,770      53.5 M    0                11           pass     1,204 s
Gen 2, seed 962  2,500   19,528      53.4 M    0                10           pass     1,127 s
Gen 2, seed 963  2,500   19,576      53.3 M    0                8            pass     1,026 s
================ ======= =========== ========= ================ ============ ======== =========

Seeds 962 and 963 had also passed on main at commit 43a6717 with the parser
rule alone, in 756 s and 687 s with 8 and 11 held items, because the old
checker did not fail in them. In every run the header order checker
counted every header written and popped, and no byte was lost, duplicated or
reordered.

Main at commit 316921c then changed the DMA, the endpoint buffer, the
protocol layer and the registers. On that commit the same four list lines ran
with ``+errors=520`` only (239 to 349 s each), and all four passed with no wrong
reaction. The 2,500-error runs were not repeated on that commit.

Runs on a later revision
~~~~~~~~~~~~~~~~~~~~~~~~

``make test-errors`` ran all twelve list lines on a later revision, six at a
time on an eight-core machine, in 11 minutes. Every payload byte of every run
arrived once and in order, and the header order checker counted every header
written and popped.

.. list-table::
   :header-rows: 1

   * - Runs
     - Errors
     - Transfers
     - Bytes
     - Wrong reactions
     - Result
     - Wall time
   * - Gen 1, large, seeds 900 to 903
     - 4 x 2,500
     - 8,573 to 8,689
     - 23.1 to 23.3 M
     - 0
     - pass
     - 289 to 305 s
   * - Gen 1, small, seeds 950 to 953
     - 4 x 2,500
     - 8,546 to 8,648
     - 23.1 to 23.2 M
     - 0
     - pass
     - 254 to 261 s
   * - Gen 2, seed 960
     - 2,500
     - 19,514
     - 53.4 M
     - 1 (error 1,765)
     - fail
     - 374 s
   * - Gen 2, seed 961
     - 2,500
     - 19,740
     - 53.5 M
     - 0
     - pass
     - 369 s
   * - Gen 2, seed 962
     - 2,500
     - 19,505
     - 53.4 M
     - 0
     - pass
     - 378 s
   * - Gen 2, seed 963
     - 2,500
     - 19,560
     - 53.3 M
     - 1 (error 1,149)
     - fail
     - 375 s

Error 1,765 of seed 960, a lost alignment, counted no block header error where
the reference expected 1 to 64. SKP symbols (CCh) repeat every four bits, so
after a shift by a multiple of four bits the Gen 2 aligner can read the SKP
symbols of a SKP ordered set at the shifted position and find the block
boundary again at its end. It then keeps its lock without the four invalid
headers that drop it, and counts fewer than four, possibly none. The
descrambler is out of step and the link goes through Recovery as expected. A
Gen 2 run of the same test with alignment errors only (seed 4343,
``+kind=23 +errors=400``) showed it once, a shift from bit offset 18 to 22
that kept the lock with three block header errors, and ``rx_g2_lock`` shows
it for a slip of four bits with one. The aligner counts an invalid header
received while locked, as `Receive path`, section Error reporting, gives it,
so the reference was wrong. It now allows no block header error at Gen 2 for
a shift by a multiple of four bits. Error 1,149 of seed 963
hid the DPPSTART of an accepted DPH with two bad symbols. The device scanned
the payload as idle, took a run of its bytes for a header, counted a CRC-16
error and sent LBAD, and the host resent the header with LRTY. The reference
allows no count for this error. Such a DPP is now skipped by the DPH length,
and the run with seed 963 passed with that skip (2,069 s on a loaded
machine). The run with seed 960 passed too (1,153 s), error 1,765 included,
with the same timing as before.

Runs on the final RTL
~~~~~~~~~~~~~~~~~~~~~

``make test-errors BUILD=... JOBS=3`` ran whole on commit 03d3769, the final
RTL, beside a CI run and two layouts on the eight-core machine. Ten of the
twelve runs passed with no wrong reaction. The batches took 891 s (small
build), 1,495 s (large, Gen 1) and 1,996 s (large, Gen 2), and the whole target
1,996 s and 3,935 CPU seconds. ``traffic_errors_10k_small_0`` (error 1,498)
and ``traffic_errors_10k_small_3`` (error 68) failed with the same signature:
a CRC-5 on LGOOD, injected while the host partner had just entered Recovery on
its own PENDING_HP_TIMER, grew the LCRD order class by 1, which the reference
reaction of that error allows 0 times. A run of the second with a link trace
showed that the corrupted LGOOD was the host's advertisement after Recovery.
Both words were damaged, so the device lost the advertisement, took the
host's LCRD_A as out of order, counted one LCRD order error and started
Recovery, as Link layer, Link commands, requires. The device's reaction is
right and the reference is wrong for this case. The test arms a CRC-5 on
LGOOD without waiting for U0, and the partner corrupts the next LGOOD, which
can be the advertisement. The payload checks of both runs passed.

Runs on commit 125b87f
~~~~~~~~~~~~~~~~~~~~~~

``make test-errors BUILD=... JOBS=6`` ran whole on commit 125b87f beside a CI
run on the eight-core machine. All twelve runs passed with no wrong reaction,
in 1,435 s and 2,929 CPU seconds. The table below is of the earlier runs on commit b718c89, whose RTL lacked
the IN hand-back, the OUT packet voided by a disable and the widened LFPS
receive windows.

Runs on commit b718c89
~~~~~~~~~~~~~~~~~~~~~~

``make test-errors BUILD=... JOBS=3`` ran whole on commit b718c89 of main,
whose RTL also lacked the sequence number reset after an abort of an IN stream
whose transfer has ended, which these runs do not reach. The three batches of
four runs went side by side on the eight-core machine with two layouts and a CI
run beside them (load average up to about 18), so the wall times are long. All
twelve runs passed, each applied its 2,500 errors with no wrong reaction, every
payload byte arrived once and in order, and the header order checker counted
every header written and popped. The batches took 974, 2,048 and 2,799 s (876,
1,298 and 1,783 CPU seconds), and the whole target 2,799 s and 3,957 CPU
seconds. The same target passed all twelve runs on commit 80164c4 in 1,298 s
(3,016 CPU seconds) on a less loaded machine. The wall times below are the
runner's, from each run's start in its batch to its last line.

.. list-table::
   :header-rows: 1

   * - Run
     - Transfers
     - Bytes
     - Host timer Recoveries
     - Held items
     - Result
     - Wall time
   * - large, seed 900
     - 8,586
     - 23.29 M
     - 109
     - 0
     - pass
     - 259 s
   * - large, seed 901
     - 8,670
     - 23.35 M
     - 88
     - 0
     - pass
     - 301 s
   * - large, seed 902
     - 8,620
     - 23.31 M
     - 109
     - 0
     - pass
     - 384 s
   * - large, seed 903
     - 8,555
     - 23.28 M
     - 100
     - 0
     - pass
     - 1,102 s
   * - small, seed 950
     - 8,675
     - 23.42 M
     - 85
     - 0
     - pass
     - 212 s
   * - small, seed 951
     - 8,730
     - 23.44 M
     - 109
     - 0
     - pass
     - 251 s
   * - small, seed 952
     - 8,617
     - 23.38 M
     - 106
     - 0
     - pass
     - 248 s
   * - small, seed 953
     - 8,688
     - 23.38 M
     - 90
     - 0
     - pass
     - 262 s
   * - Gen 2, seed 960
     - 19,764
     - 53.81 M
     - 0
     - 9
     - pass
     - 380 s
   * - Gen 2, seed 961
     - 19,997
     - 53.93 M
     - 0
     - 12
     - pass
     - 480 s
   * - Gen 2, seed 962
     - 19,709
     - 53.89 M
     - 0
     - 5
     - pass
     - 1,195 s
   * - Gen 2, seed 963
     - 19,794
     - 53.88 M
     - 2
     - 9
     - pass
     - 741 s

Runs on commit b06e58e
~~~~~~~~~~~~~~~~~~~~~~

``make test-errors BUILD=... JOBS=3`` ran on main at commit b06e58e, on the
eight-core machine shared with other simulations (load average about 6 to 26).
The twelve lines then formed two batches, so only two runs went at once and
the eight large-build runs went one after another. To finish in the time
available, the last three Gen 2 lines were run alone, each in its own build
folder, with the same list lines:

.. code-block:: sh

   python3 dv/bin/run_tests.py dv/tests/errors.list --only '^traffic_errors_10k_gen2_3$' --build BUILD_DIR --jobs 1

The batch was stopped as its Gen 2 run with seed 961 began, so the runner
reports its eight large-build lines as failed with no result, and the logs of
the five runs that ended were read directly. Each of them printed its PASS
line, its summary and no error. Every run applied its 2,500 errors, no error
had a wrong reaction, every payload byte arrived once and in order, and the
header order checker counted every header written and popped. The CPU times
of the batch runs were sampled every 5 s from the simulator process of each
run, and those of the single runs are the runner's figures with the compile
included. The Recoveries column counts those that the host started on its
own timers, and held items are those of Packets cut by Recovery at Gen 2.

.. list-table::
   :header-rows: 1

   * - Run
     - Transfers
     - Bytes
     - Host timer Recoveries
     - Held items
     - Result
     - Wall time
     - CPU time
   * - large, seed 900
     - 8,588
     - 23.29 M
     - 92
     - 0
     - pass
     - 399 s
     - not sampled
   * - large, seed 901
     - 8,676
     - 23.35 M
     - 72
     - 0
     - pass
     - 1,268 s
     - 631 s
   * - large, seed 902
     - 8,656
     - 23.42 M
     - 92
     - 0
     - pass
     - 1,180 s
     - 683 s
   * - large, seed 903
     - 8,595
     - 23.39 M
     - 122
     - 0
     - pass
     - 614 s
     - 483 s
   * - small, seed 950
     - 8,671
     - 23.45 M
     - 101
     - 0
     - pass
     - 329 s
     - not sampled
   * - small, seed 951
     - 8,719
     - 23.42 M
     - 107
     - 0
     - pass
     - 474 s
     - 402 s
   * - small, seed 952
     - 8,590
     - 23.30 M
     - 99
     - 0
     - pass
     - 1,160 s
     - 476 s
   * - small, seed 953
     - 8,717
     - 23.45 M
     - 91
     - 0
     - pass
     - 859 s
     - 482 s
   * - Gen 2, seed 960
     - 19,735
     - 53.80 M
     - 0
     - 9
     - pass
     - 1,414 s
     - 932 s
   * - Gen 2, seed 961 (alone)
     - 19,989
     - 53.91 M
     - 1
     - 5
     - pass
     - 1,544 s
     - 918 s
   * - Gen 2, seed 962 (alone)
     - 19,667
     - 53.77 M
     - 1
     - 11
     - pass
     - 1,510 s
     - 901 s
   * - Gen 2, seed 963 (alone)
     - 19,810
     - 53.85 M
     - 1
     - 6
     - pass
     - 1,945 s
     - 990 s

The two batches took 2,825 s (small, 1,923 CPU seconds) and 4,995 s (large
and Gen 2, stopped, 3,661 CPU seconds), and the single runs ran beside them.
From the first start to the last end the twelve runs took 83 minutes on at
most three jobs. ``make test-errors`` now batches four runs per compile, so
with ``JOBS=3`` the large, Gen 2 and small runs go side by side.

Limits
------

Errors are injected only in the direction towards the device, because the
reactions under test are the device's. The host partner keeps its strict
checks on what the device sends, apart from the cut items described above.
The reference reaction of two bad DPPEND symbols and of a PHY bit error is a
range, because what follows the damaged symbol decides the outcome.
