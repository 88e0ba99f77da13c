Link training
=============

The LTSSM follows the upstream-port state machine of the USB 3.2
specification, section 7.5. This page gives the rules that the design and the
testbench share at both rates. Timer limits are in ``rtl/include/az_timers.vh``,
counted in 32 ns ticks. Values of 100 us and longer, and the TSEQ counts, are
divided by 2^``TIMER_SCALE``.

A large build (``GEN2_EN=1``) first tries SuperSpeedPlus operation at Gen 2
and falls back to Gen 1 when the partner can't follow. The small build
(``GEN2_EN=0``) trains at Gen 1 only, exactly as in the Gen 1 sections of this
page.

States and exits
----------------

The table gives the exits of every state. Conditions of the Gen 2 substates
are given in `SuperSpeedPlus Polling`_.

======================== =============================================================== ======================================
State                    Exit and condition                                              Timeout and target
======================== =============================================================== ======================================
eSS.Disabled             Rx.Detect.Reset when ``brg_connect`` is set, after a Polling    none
                         timeout or eight failed receiver detections only once
                         ``brg_connect`` has been low
Rx.Detect.Reset          Rx.Detect.Active at once (after warm reset ends)                none
Rx.Detect.Active         Polling.LFPS when a receiver is detected, Rx.Detect.Quiet when  none
                         not, eSS.Disabled on the eighth failed attempt in a row
Rx.Detect.Quiet          Rx.Detect.Active after 12 ms                                    none
Polling.LFPS             Polling.RxEQ when at least 16 Polling.LFPS bursts were sent,    360 ms, Compliance on the first
                         two consecutive Polling.LFPS bursts were received, and four     timeout after a link reset, else
                         bursts were sent after the first one was received; at Gen 2     eSS.Disabled
                         Polling.LFPSPlus or Polling.RxEQ at Gen 1
Polling.LFPSPlus         Polling.PortMatch, or Polling.RxEQ at Gen 1                     360 ms from the entry to
                                                                                         Polling.LFPS, eSS.Disabled
Polling.PortMatch        Polling.PortConfig                                              12 ms, Rx.Detect.Reset
Polling.PortConfig       Polling.RxEQ                                                    12 ms from the entry to
                                                                                         Polling.PortMatch, Rx.Detect.Reset
Polling.RxEQ             Polling.Active after sending 65,536 TSEQ at Gen 1 (about 4.2 ms none
                         of 32 symbols each) or 524,288 at Gen 2
Polling.Active           Polling.Configuration after eight consecutive identical TS1 or  12 ms, Polling.PortMatch at Gen 2,
                         TS2 ordered sets are received                                   else eSS.Disabled
Polling.Configuration    Polling.Idle after eight consecutive identical TS2 are received 12 ms, as Polling.Active
                         and 16 TS2 are sent after the first TS2 was received
Polling.Idle             U0 after eight consecutive idle symbols are received and 16     2 ms, as Polling.Active
                         idle symbols are sent after the first was received
U0                       Recovery on a link layer request, a software request, a         tU0RecoveryTimeout is kept by the
                         received TS1 or TS2, or loss of receive alignment outside a     link layer
                         low-power entry; U1, U2 or U3 after ``lpm_enter_valid``
U1                       U2 on ``lp_u1_to_u2``; Recovery.Active on                       kept by ``az_ltssm_lp``
                         ``lp_exit_recovery``; eSS.Inactive on ``lp_exit_inactive``;
                         Rx.Detect.Reset on ``lp_exit_rx_detect``
U2, U3                   as U1, without the step to U2                                   kept by ``az_ltssm_lp``
Recovery.Active          Recovery.Configuration after eight consecutive TS1 or TS2       12 ms, eSS.Inactive
Recovery.Configuration   Recovery.Idle after eight consecutive TS2 received and 16 TS2   6 ms, eSS.Inactive
                         sent after the first was received
Recovery.Idle            U0 as for Polling.Idle                                          2 ms, eSS.Inactive
Hot Reset.Active         Hot Reset.Exit when TS2 without the Reset bit is received       12 ms, eSS.Inactive
Hot Reset.Exit           U0 as for Polling.Idle                                          2 ms, eSS.Inactive
Compliance               next pattern on each Ping.LFPS received (see `Compliance`_),    none
                         left only by warm reset or disconnect
eSS.Inactive             Rx.Detect.Reset when the periodic receiver detection finds no   none (12 ms between detections)
                         receiver, or on warm reset
======================== =============================================================== ======================================

From any state, ``brg_connect`` low leads to eSS.Disabled, and a detected
warm reset leads to Rx.Detect.Reset once the warm reset LFPS ends. A timeout
pulses ``ltssm_ev_timeout``, except in Rx.Detect.Quiet and eSS.Inactive,
whose timers start the next receiver detection.

Polling timeouts
~~~~~~~~~~~~~~~~

USB 3.2 (section 7.5.4) sends an upstream port whose training fails in
Polling to eSS.Disabled, where it falls back to USB 2.0. The device follows
these rules:

=============================================== ==================================================
Timeout                                         Next state
=============================================== ==================================================
Polling.LFPS, no handshake since the link reset Compliance
Polling.LFPS after a completed handshake,       eSS.Disabled
Polling.LFPSPlus
Polling.PortMatch, Polling.PortConfig           Rx.Detect.Reset, next attempts at Gen 1 (below)
Polling.Active, Polling.Configuration,          Polling.PortMatch at Gen 2, eSS.Disabled at Gen 1
Polling.Idle
=============================================== ==================================================

eSS.Disabled entered on a Polling timeout is kept while ``brg_connect``
stays high. USB 3.2 lets an upstream port leave it only on events such as a
power-on reset, the return of VBUS or a USB 2.0 bus reset, which reach this
controller as software writing LINK_CTRL.CONNECT to 0 and then to 1.
eSS.Inactive remains the target of the Recovery and Hot Reset timeouts.

Receiver detection failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An upstream port whose receiver detection fails eight times in a row goes to
eSS.Disabled (USB 3.2, section 7.5.3), and the device keeps it there exactly
as after a Polling timeout. It makes no further receiver detection, ignores
warm reset, and leaves for Rx.Detect.Reset only after ``brg_connect`` has been
low, when software writes LINK_CTRL.CONNECT to 0 and then to 1, for example
on a USB 2.0 bus reset or the return of VBUS. The count of failed detections
starts again at every Rx.Detect.Reset, so a receiver found on the eighth
attempt or earlier leads to Polling.LFPS as usual. No timeout event is
pulsed.

This exit rule is the team's reading of the USB 3.2 specification, sections
7.5.2 (eSS.Disabled) and 7.5.3 (Rx.Detect), whose text was not found in the
reference corpora. The link-layer compliance article "USB3.2 Link Test"
(Granite River Labs) covers the eSS.Disabled of an upstream port only after a
tPortConfiguration timeout (item TD7.17) and gives no exit for it.

Hot reset
~~~~~~~~~

Two TS2 in a row with the Reset bit, received in Polling.Active,
Polling.Configuration, Recovery.Active or Recovery.Configuration, lead to Hot
Reset.Active. This includes a Reset bit that arrives while the port is still
in Polling.Active, before it has seen eight TS1 or TS2, and it holds at both
rates. A host that starts a hot reset from U0 first sends TS1, which takes the
port to Recovery.Active, and then TS2 with the Reset bit. A TS2 received in U0
also starts Recovery. In Hot Reset.Active the port sends TS2 with the Reset
bit until it has received two TS2 in a row without it, and then it goes to Hot
Reset.Exit.

Ordered sets in training
------------------------

The Gen 1 TSEQ is 32 symbols, sent as eight words, and TS1 and TS2 are 16
symbols, sent as four words. Every set starts at lane 0. This section gives
the Gen 1 sets, and `Gen 2 ordered sets`_ the Gen 2 blocks.

==== ====================================================================
Set  Symbols
==== ====================================================================
TSEQ COM, then symbols 1 to 15 of ``TSEQ_BODY``, then sixteen D10.2
TS1  COM, COM, COM, COM, 0x00, link functionality, then ten D10.2
TS2  COM, COM, COM, COM, 0x00, link functionality, then ten D5.2
==== ====================================================================

The link functionality symbol carries the Reset bit (bit 0), the Loopback bit
(bit 2) and the Disable Scrambling bit (bit 3). The device sets none of them
except Reset in Hot Reset.Active. TS1 and TS2 are counted only when all 16
symbols are correct; any error restarts the count of consecutive sets. SKP
ordered sets between ordered sets are ignored by the count.

Polarity
--------

In Polling.Active the detector also accepts TS1 whose identifier symbols are
D21.5, the complement of D10.2. After two such ordered sets it sets
``ltssm_rx_invert``, which the receive front end applies from then on. The
flag is cleared on entry to Rx.Detect and on a link reset.

LFPS
----

The device sends Polling.LFPS with tBurst of 1.0 us and tRepeat of 10 us. Its
first burst starts within 100 ns of the entry to Polling.LFPS, which follows
the successful receiver detection at once. A
received burst counts as Polling.LFPS when its length lies within
``T_LFPS_POLL_BURST_MIN`` and ``T_LFPS_POLL_BURST_MAX`` and the time from the
start of the previous burst within ``T_LFPS_POLL_REPEAT_MIN`` and
``T_LFPS_POLL_REPEAT_MAX``. Two consecutive Polling.LFPS need two bursts that
each qualify, the second with a qualifying repeat time. An LFPS burst longer
than ``T_WARM_RESET_DETECT`` is a warm reset, in any state.

SuperSpeedPlus Polling
----------------------

A Polling attempt is made at Gen 2 when the build has ``GEN2_EN=1``,
``LINK_CTRL.GEN1_ONLY`` is clear and the previous attempt did not fail its
LBPM exchange (see `Fallback to Gen 1`_). The choice is taken on each entry
to Polling.LFPS from Rx.Detect.Active, so a change of ``GEN1_ONLY`` takes
effect at the next disconnect, warm reset or training failure that passes
through Rx.Detect. Otherwise the attempt follows the Gen 1 rules above.

The LFPS engine sends what ``ltssm_lfps_tx`` selects. While an SCD is
selected, ``lfps_poll_burst_end`` marks the end of each whole SCD,
``lfps_poll_sent`` counts SCDs sent, ``lfps_poll_sent_after_rx`` counts SCDs
started after the first SCD received, and ``lfps_scd_rx_count`` counts
consecutive SCDs received (SCD1 or SCD2 in Polling.LFPS, SCD2 only in
Polling.LFPSPlus). While Polling.LFPS is selected the counts are of bursts,
as at Gen 1. Every count restarts when the selection changes, and the LTSSM
changes the selection from an SCD only in the cycle after an SCD ends.

The exits below do not need the partner to go on sending SCDs. A partner that
has met its own exit rule ends with a closing burst, an idle of about 30 us
and then SCD2 or LBPM. That clears ``lfps_scd_rx_count``, but an SCD received
earlier still counts, so the device leaves at the end of the second SCD that
it started after the partner's first SCD was received.

==================== ================== ================================================================
State                ``ltssm_lfps_tx``  Exit
==================== ================== ================================================================
Polling.LFPS         2 (SCD1)           Polling.LFPSPlus at the end of an SCD1, when an SCD was received
                                        and two SCD1 were sent after it
Polling.LFPSPlus     3 (SCD2)           Polling.PortMatch at the end of an SCD2, when an SCD2 was
                                        received and two SCD2 were sent after it
Polling.PortMatch    4 (LBPM), PHY      Polling.PortConfig when four LBPMs were sent after two matched
                     Capability         LBPMs in a row were received
Polling.PortConfig   0, then 4 with     Polling.RxEQ when four LBPMs were sent after two PHY Ready LBPMs
                     PHY Ready          in a row were received
==================== ================== ================================================================

The 360 ms timer of Polling.LFPS runs on through Polling.LFPSPlus, and the
12 ms timer of Polling.PortMatch (tPollingLBPMLFPSTimeout, ``T_POLLING_LBPM``)
runs on through Polling.PortConfig. The LBPM exchange of the two substates
takes about 300 us whatever ``TIMER_SCALE`` is, so ``T_POLLING_LBPM`` is never
scaled below 1 ms.

LBPM
~~~~

An LBPM is the 8-bit value on ``ltssm_lbpm_tx`` and ``lfps_lbpm_rx``, bit 0
sent first, encoded as in the USB 3.2 specification, section 7.5.4.5.1.

========== ======================= =====================================================
Bits       Field                   Values
========== ======================= =====================================================
1:0        type                    0 PHY Capability, 1 PHY Ready
3:2        rate (PHY Capability)   0 Gen 1, 1 Gen 2
7:4        reserved                0
========== ======================= =====================================================

The device's PHY Capability is 0x04 (Gen 2) on entry from Polling.LFPSPlus
and 0x00 (Gen 1) on entry after a Gen 2 training failure. A received PHY
Capability with a lower rate lowers it to match, also before the device's
first LBPM. A received LBPM matches when it is a PHY Capability equal to the
device's own or any PHY Ready. A change of its own capability restarts the
count of LBPMs sent. When more than 11 LBPMs were already sent at the point
where two matched LBPMs had been received, the saturating
``lfps_lbpm_sent`` can no longer count four more, and the device instead
waits ``T_LBPM_FOUR`` ticks (120 us, five LBPMs at the longest PWM period)
before it leaves.

Rate change
~~~~~~~~~~~

On entry to Polling.PortConfig the device sets ``phy_rate`` to the matched
rate, with the transmitter in electrical idle (``TXM_EIDLE``) and no LFPS.
``phy_tx_clk`` may change frequency from that cycle on, and the timebase
restarts its count. In every state ``phy_rate`` changes only while
``phy_tx_elec_idle`` is high, so the words that the transmit path still holds
when the mode goes to ``TXM_EIDLE`` leave at the old rate. After ``T_RATE_SETTLE`` ticks (2 us) the device starts to
send PHY Ready (0x01). The rate then holds until the next entry to
Polling.PortConfig or Rx.Detect, where it returns to Gen 1.

Polling.RxEQ to U0 at Gen 2
~~~~~~~~~~~~~~~~~~~~~~~~~~~

At Gen 2 Polling.RxEQ sends ``TSEQ_COUNT_GEN2`` TSEQ (524,288 at full
length), and the later states use the Gen 2 TS1 and TS2. The SYNC ordered
sets that go with them are inserted by the transmit path. On entry to
Polling.Idle, Recovery.Idle and Hot Reset.Exit the device sends exactly one
SDS ordered set, and then data blocks of logical idle. The idle handshake
counts the idle symbols of the partner's data blocks, which follow its SDS,
and the idle symbols that the device sends after its own SDS.

Fallback to Gen 1
~~~~~~~~~~~~~~~~~

The device falls back to Gen 1 in four cases.

* In Polling.LFPS, at the end of an SCD1, when no SCD has been received,
  16 consecutive Polling.LFPS bursts were received, at least four SCD1 were
  sent and two SCD1 ended after the first burst was received, it switches to
  Polling.LFPS (``ltssm_lfps_tx`` 1). It goes to Polling.RxEQ at Gen 1 at the
  end of the 16th burst of Polling.LFPS, or at the end of an earlier burst
  when the LFPS envelope (``lfps_rx_env``) has been low for
  ``T_POLLING_SCD_LFPS`` ticks (tPollingSCDLFPSTimeout, 60 us). An SCD
  received after the switch is ignored.
* In Polling.LFPSPlus, when no SCD2 has been received by the end of the
  fifth SCD2 sent, it switches to Polling.LFPS in the same way and goes on to
  Polling.RxEQ at Gen 1 as in the case above.
* In Polling.PortMatch, a partner that announces Gen 1 is matched at Gen 1,
  and training goes on at Gen 1 after Polling.PortConfig.
* A timeout of Polling.Active, Polling.Configuration or Polling.Idle at Gen 2
  is a training sequence error. The device goes back to Polling.PortMatch,
  announces PHY Capability 0x00 (PortMatch retry) and changes the rate to
  Gen 1 on entry to Polling.PortConfig.

When Polling.PortMatch or Polling.PortConfig time out, the LBPM exchange has
failed. The device goes to Rx.Detect.Reset, pulses ``ltssm_ev_timeout``, and
makes its following Polling attempts at Gen 1 with plain Polling.LFPS, which
a Gen 2 partner answers by falling back itself. This choice is cleared when
``brg_connect`` falls.

Gen 2 ordered sets
------------------

Every Gen 2 ordered set is one control block of 16 symbols, sent as four
``los_*`` words with ``los_ctrl`` set and every ``los_k`` bit set.

===== ======== =========== =============================================================
Set   Symbols  Symbol 4    Other symbols
      0 to 3   and 5
===== ======== =========== =============================================================
TSEQ  0x87     0x00, 0x00  0x87
TS1   0x1E     0x00, LF    0x1E
TS2   0x2D     0x00, LF    0x2D
SDS   0xE1     0x55, 0x55  0x55
===== ======== =========== =============================================================

LF is the link functionality symbol, with the bits of the Gen 1 sets. The
receiver checks symbols 0 to 13 of TS1 and TS2 and ignores symbols 14 and 15,
which a transmitter may replace for DC balance. A block with ``rxs_err`` set
on any lane is not counted. Polarity inversion is also found at Gen 2 as at Gen 1,
in Polling.Active, from two TS1 in a row whose symbols 0 to 3 and 6 to 13 are
0xE1 and whose symbol 4 is 0xFF. The control flags of such a block are not
checked. The logical idle symbol at Gen 2 is the link layer's ``SSP_IDLE``,
5Ah as in the USB 3.2 specification, section 7.2.3, sent in data blocks.

At Gen 2 the receive block aligner can lock on an inverted line by itself.
It then raises ``rxe_polarity_flip``, and the device inverts
``ltssm_rx_invert`` once in Polling.RxEQ or Polling.Active, which ends the
aligner's own inversion. The flag is taken again only after it has fallen.

Compliance
----------

An upstream port enters Compliance when Polling.LFPS times out and no
Polling.LFPS handshake has been completed since the link reset. The flag that
records a completed handshake is cleared only by ``link_rst_n``. A timeout
after a completed handshake leads to eSS.Disabled.

In Compliance the device sends the compliance patterns in turn, starting
with CP0, and moves to the next pattern each time it receives a Ping.LFPS
(``lfps_rx_ping``). The move waits for the end of the four-word pattern set that
``az_ltssm_os`` is sending, at most a few cycles, so that every word leaves
with the scrambling and equalization of its own pattern. In electrical idle
(CP4, and while the rate changes) it is made at once. After the last pattern it starts again at CP0. A Gen 1
only attempt steps through CP0 to CP8, and a Gen 2 attempt goes on with CP9 to
CP16 at Gen 2. The rate changes when CP9 starts and when CP0 starts again.

Every pattern is defined by the words that ``az_ltssm_os`` offers, the
transmit mode that carries them and the transmitter equalization on the two
PHY outputs ``phy_tx_deemph`` and ``phy_tx_preset``.

======= ===== ============================================================ ============= ========= ================
Pattern Rate  Words from ``az_ltssm_os``                                   Transmit mode Scrambled Equalization
======= ===== ============================================================ ============= ========= ================
CP0     Gen 1 D0.0                                                         ``TXM_OS``    yes       -3.5 dB
CP1     Gen 1 D10.2 (0x4A)                                                 ``TXM_OS``    no        -3.5 dB
CP2     Gen 1 D24.3 (0x78)                                                 ``TXM_OS``    no        -3.5 dB
CP3     Gen 1 K28.5 (0xBC)                                                 ``TXM_OS``    no        -3.5 dB
CP4     Gen 1 none, continuous LFPS (``ltssm_lfps_tx`` 5)                  ``TXM_EIDLE`` no        -3.5 dB
CP5     Gen 1 K28.7 (0xFC)                                                 ``TXM_OS``    no        -3.5 dB
CP6     Gen 1 K28.7 (0xFC)                                                 ``TXM_OS``    no        none
CP7     Gen 1 raw words, 0xFFFFFFFF four times, then 0x00000000 four times ``TXM_RAW``   no        -3.5 dB
CP8     Gen 1 raw words, as CP7                                            ``TXM_RAW``   no        none
CP9     Gen 2 data blocks of 0x00                                          ``TXM_OS``    yes       normal
CP10    Gen 2 data blocks of 0xAA                                          ``TXM_OS``    no        normal
CP11    Gen 2 data blocks of 0xCC                                          ``TXM_OS``    no        normal
CP12    Gen 2 data blocks of the LFSR15 sequence                           ``TXM_OS``    no        normal
CP13    Gen 2 data blocks of 0x00                                          ``TXM_OS``    yes       preshoot only
CP14    Gen 2 data blocks of 0x00                                          ``TXM_OS``    yes       de-emphasis only
CP15    Gen 2 data blocks of 0x00                                          ``TXM_OS``    yes       none
CP16    Gen 2 data blocks of 0x00                                          ``TXM_OS``    yes       normal
======= ===== ============================================================ ============= ========= ================

CP4 is the LFPS signal itself, held on without bursts for as long as the
pattern lasts. CP7 and CP8 are runs of 128 ones and 128 zeros, within the 50
to 250 bits of the USB 3.2 specification, which 8b/10b code groups can't
carry. They are sent as raw words (``TXM_RAW``), which the transmit path puts
on ``phy_tx_data`` as they are, past the encoder, the scrambler and the
gearbox. Bit 0 of each word is sent first, and a pattern starts with a word of
ones.

The CP12 sequence comes from a 15-bit LFSR with the polynomial
x^15 + x^14 + 1, seeded with 7FFFh when CP12 starts. Each step sends bit 14 of
the register, then shifts the register up by one and loads bit 14 XOR bit 13
into bit 0. One word holds 32 steps, the first in bit 0. The block headers
interrupt the sequence on the wire, but not the LFSR.

The compliance words are offered with ``los_tseq`` set, so that the transmit
path inserts neither SKP nor SYNC, and with ``ltssm_scramble_en`` as in the
table. The Gen 2 patterns are data blocks (``los_ctrl`` 0) with the 1100b
header. The scrambler is seeded by the SYNC block that opens the Gen 2 burst
at the start of CP9, and runs on through the later patterns, which follow
without a break. While the rate changes between CP8 and CP9, or between
CP16 and CP0, the transmitter is held in electrical idle. Between CP6 and CP7
and between CP8 and CP0 of a Gen 1 only attempt the transmit mode passes one
cycle of ``TXM_EIDLE``, so that the new pattern starts with its first word,
and ``phy_tx_elec_idle`` can rise for a few cycles while the coded words
ahead of the raw ones drain. A warm reset leaves Compliance for
Rx.Detect.Reset.

Transmitter equalization
~~~~~~~~~~~~~~~~~~~~~~~~

``phy_tx_deemph`` sets the Gen 1 de-emphasis in the encoding of the PIPE
TxDeemph signal, and ``phy_tx_preset`` sets the Gen 2 equalization. The PHY
applies the value for the rate on ``phy_rate`` and ignores the other output.

=================== ===== ======================= ============================================
Output              Value Name                    Transmitter setting
=================== ===== ======================= ============================================
``phy_tx_deemph``   0     ``TX_DEEMPH_6DB``       -6 dB de-emphasis, never sent
                    1     ``TX_DEEMPH_3P5DB``     -3.5 dB de-emphasis
                    2     ``TX_DEEMPH_NONE``      no de-emphasis
``phy_tx_preset``   0     ``TX_PRESET_NORMAL``    preshoot and de-emphasis
                    1     ``TX_PRESET_PRESHOOT``  preshoot only
                    2     ``TX_PRESET_DEEMPH``    de-emphasis only
                    3     ``TX_PRESET_NONE``      neither
=================== ===== ======================= ============================================

Outside Compliance the outputs hold ``TX_DEEMPH_3P5DB`` and
``TX_PRESET_NORMAL``, which are also the values after ``link_rst_n``. In
Compliance they change, with ``ltssm_scramble_en``, in the cycle in which the
LTSSM moves to the next pattern, which is also the cycle in which
``az_ltssm_os`` offers the first word of that pattern. The words of
the previous pattern that the transmit path still holds, up to ten cycles of
them, leave with the new setting.

Sources of the patterns
~~~~~~~~~~~~~~~~~~~~~~~

The pattern list follows the USB 3.2 specification, section 6.4.4 (Compliance
Pattern Sequences), whose table was not found in the reference corpora. The
following points rest on secondary sources or on the team's reading and were
not confirmed from the specification's text:

* The existence of CP13 to CP15 for the measurement of the Gen 2 equalization
  coefficients, and the LFSR15 sequence of CP12, are confirmed only by the
  summary of the USB 3.1 engineering change notice "USB 3.1 CTLE". The
  polynomial x^15 + x^14 + 1, the seed and the bit order of CP12 are the
  team's choice.
* That CP13 to CP16 serve the preshoot and de-emphasis measurement is
  confirmed only by the test-equipment article "USB 3.1 TX/RX Testing:
  Pitfalls that prevent Compliance Certification" (Keysight). The data of CP13 to CP16 (the CP9 sequence) and the setting of each
  (preshoot only, de-emphasis only, none, normal) are the team's reading.
* The D10.2 symbol of CP1, the -3.5 dB de-emphasis of Gen 1 and the
  encoding of PIPE TxDeemph (0 for -6 dB, 1 for -3.5 dB, 2 for none) were
  not confirmed from a primary source.
* The run length of 50 to 250 bits of CP7 and CP8, and the difference in
  de-emphasis between CP5 and CP6 and between CP7 and CP8, follow the USB 3.2
  specification as the team reads it.

eSS.Inactive
------------

eSS.Inactive is entered on a timeout of Recovery or Hot Reset, or when an
exit from U1 or U2 fails. The device waits 12 ms
(``T_SS_INACTIVE_QUIET``) with the transmitter in electrical idle and then
runs one receiver detection (``phy_rx_detect_req``), as in Rx.Detect.Active.
When no receiver is found it goes to Rx.Detect.Reset, and when one is found it
waits another 12 ms. A warm reset leads to Rx.Detect.Reset at any time.

Low-power states
----------------

U1, U2 and U3 are entered from U0 on ``lpm_enter_valid`` with the target in
``lpm_enter_state`` (1 U1, 2 U2, 3 U3). The device enters the state when the
transmit path has sent two idle words after the pulse, so that an LPMA queued
just before it leaves in full. While ``lpm_hold`` is set and while the entry
waits, loss of the receive alignment does not start Recovery, because the
partner may already be quiet in the low-power state. The transmitter is in
electrical idle and ``phy_power_state`` is P1, P2 or P3 in the three states. The exits
follow the pulses of ``az_ltssm_lp`` as given in the table of states.
Recovery after a low-power state runs at the rate of the last U0. It must
reach U0 within ``T_UX_EXIT`` (6 ms), counted from the cycle after the entry
to Recovery.Active, or the device goes to eSS.Inactive and pulses
``ltssm_ev_timeout``.

Link layer view
---------------

``ltssm_link_init`` pulses on entry to Polling and on warm or hot reset. The
link layer then starts again from sequence number 0 with the credits of a
fresh link, empties its retry buffer, and the bridge empties its crossing
FIFOs. U0 entry from Recovery keeps sequence numbers and unacknowledged
headers. The LMP exchange starts only on ``ltssm_u0_from_polling``.
