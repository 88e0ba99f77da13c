Interface
=========

Aizawl-USB3 (``az_usb3_dev``) is a USB 3.2 Gen 2x1 device controller. It
connects a PHY through a raw 32-bit SerDes interface, moves endpoint data to
and from system memory through a 64-bit AXI4 master, and is programmed through
an APB4 slave. This document specifies what you see at its ports and in its
registers. Internal structure is described in `Microarchitecture <microarchitecture.rst>`_.

Parameters
----------

=============== ============ ============ ==============================================
Parameter       Large build  Small build  Meaning
=============== ============ ============ ==============================================
``GEN2_EN``     1            0            10 Gb/s rate, 128b/132b path, SCD and LBPM
``IN_EPS``      15           4            IN endpoints besides EP0
``OUT_EPS``     15           4            OUT endpoints besides EP0
``STREAMS_EN``  1            0            bulk streams, 32 per bulk endpoint
``BUF_BANKS``   2            1            16 KB banks in each of the IN and OUT buffers
``TIMER_SCALE`` 0            0            divides timers of 100 us and longer and the
                                          TSEQ counts by 2^TIMER_SCALE (simulation only)
``AXI_ID_W``    4            4            AXI ID width
``AXI_ADDR_W``  64           64           AXI address width
=============== ============ ============ ==============================================

Clocks and resets
-----------------

================ ============== ============================================ ===============
Clock            Domain         Frequency                                    Reset
================ ============== ============================================ ===============
``core_clk``     core           575 MHz                                      ``core_rst_n``
``phy_tx_clk``   link           156.25 MHz at Gen 1, 312.5 MHz at Gen 2      ``link_rst_n``
``phy_rx_clk``   receive        as ``phy_tx_clk``, -5,300 to +300 ppm off,   ``rx_rst_n``
                                with spread-spectrum clocking
================ ============== ============================================ ===============

The three clocks are asynchronous to each other. The PHY changes the frequency
of ``phy_tx_clk`` and ``phy_rx_clk`` when ``phy_rate`` changes, and it must keep
``phy_rx_clk`` running (locked to its reference) while the receiver sees
electrical idle or LFPS.

Every reset is active-low and asynchronous. Each is released inside the block
through a two-flop reset synchronizer in its own domain, so its deassertion
takes effect on the second rising edge of that domain's clock. AXI and APB
share ``core_rst_n``, and the interconnect must be reset together with it.

A reset of one domain alone has the following effect.

* ``rx_rst_n``: the elastic buffer is emptied and symbol alignment is lost.
  The link domain sees a lost receive stream. In U0 this leads to Recovery,
  in which the link retry protocol recovers any header in flight.
* ``link_rst_n``: the LTSSM returns to eSS.Disabled and the transmitter sends
  electrical idle. The core sees the link go down and handles it as a warm
  reset: every endpoint aborts, in-flight descriptors complete with the
  aborted status and ``IRQ_LINK_DOWN`` is raised.
* ``core_rst_n``: the registers, protocol layer and DMA are reset. The link
  domain is told that the core is not ready, so the LTSSM goes to
  eSS.Disabled and stays there until software sets ``LINK_CTRL.CONNECT``.
  What the transmitter sends between the core reset and electrical idle is
  undefined, and a DPP in transmission is cut.

A reset of either domain empties both sides of the crossing FIFOs between it
and the other domains, and a reset of the receive or link domain empties both
sides of the elastic buffer in the same way. The far side enters reset two or
three of its own clock cycles after the reset asserts, and each side leaves
reset only after it has seen the other side held, so a crossing can stay held
for a few cycles of the slower clock after both resets have ended. A held side sees the FIFO as full
(for writes) or empty (for reads). A packet that the link domain is receiving when
the core alone is reset loses the words that the crossing refuses, and the
link then goes to eSS.Disabled, so no part of it reaches the core. No port accepts a transfer while the logic behind
it is in reset: ``apb_pready`` is low, the AXI master drives no valid signal
and accepts no response, and the PHY transmitter is held in electrical idle
with ``phy_tx_lfps`` and ``phy_rx_detect_req`` low. The first APB access may
start in the first ``core_clk`` cycle after the synchronized reset ends.

PHY interface
-------------

The PHY is a SerDes in the style of the SerDes architecture of the PIPE
specification. Encoding, scrambling, block alignment and the elastic buffer
live in the controller.

========================= ===== ============= ====================================================
Port                      Dir   Clock         Description
========================= ===== ============= ====================================================
``phy_tx_data[31:0]``     out   phy_tx_clk    transmit bits, bit 0 first on the wire
``phy_tx_elec_idle``      out   phy_tx_clk    transmitter in electrical idle, data ignored
``phy_tx_lfps``           out   phy_tx_clk    LFPS burst envelope: the PHY sends LFPS while high
``phy_rate``              out   phy_tx_clk    0 for Gen 1 (5 Gb/s), 1 for Gen 2 (10 Gb/s)
``phy_power_state``       out   phy_tx_clk    P0 (U0), P1 (U1), P2 (U2), P3 (U3, Rx.Detect, eSS.Disabled)
``phy_tx_deemph[1:0]``    out   phy_tx_clk    Gen 1 de-emphasis as PIPE TxDeemph: 1 for -3.5 dB, 2 for none
``phy_tx_preset[1:0]``    out   phy_tx_clk    Gen 2 equalization: 0 normal, 1 preshoot only, 2 de-emphasis
                                              only, 3 none
``phy_rx_detect_req``     out   phy_tx_clk    held high to request receiver detection
``phy_rx_detect_done``    in    phy_tx_clk    one-cycle pulse when detection ends
``phy_rx_detect_present`` in    phy_tx_clk    receiver present, valid with ``phy_rx_detect_done``
``phy_rx_data[31:0]``     in    phy_rx_clk    received bits, bit 0 first on the wire, no alignment
``phy_rx_elec_idle``      in    async         receiver sees electrical idle
``phy_rx_lfps``           in    async         LFPS burst envelope: high while LFPS is received
========================= ===== ============= ====================================================

At Gen 1 the bits are 8b/10b code groups, bit ``a`` of each code group first,
except in the compliance patterns CP7 and CP8, whose runs of ones and zeros
are sent as raw bits.

``phy_tx_deemph`` and ``phy_tx_preset`` hold -3.5 dB and the normal Gen 2
equalization except in Compliance, where they follow the compliance pattern
as given in `Link training <link_training.rst>`_. The PHY applies the output
of the rate on ``phy_rate``.

At Gen 2 the bits are 128b/132b blocks sent back to back: the 4-bit block
header, bit 0 first, then symbols 0 to 15, each bit 0 first. Eight blocks fill
33 words, and the first block after electrical idle starts at bit 0. The
receiver finds the block boundary itself at any bit offset.

The controller sends a new 32-bit word in every ``phy_tx_clk`` cycle that
``phy_tx_elec_idle`` is low, and takes one from ``phy_rx_data`` in every
``phy_rx_clk`` cycle, whatever the word boundary of the code groups.

``phy_tx_lfps`` takes precedence over ``phy_tx_elec_idle``. The PHY converts
the envelope to LFPS with a period of 20 to 100 ns, starting within 20 ns of
the rising edge and stopping within 20 ns of the falling edge. The receive
envelope ``phy_rx_lfps`` is high while the PHY's LFPS detector sees a burst,
with a delay of at most 50 ns on each edge. The controller synchronizes the
asynchronous inputs with two flops in the link domain, and times LFPS bursts
with the 32 ns timebase.

Receiver detection is a handshake. The controller raises
``phy_rx_detect_req`` and holds it until the PHY pulses
``phy_rx_detect_done`` with ``phy_rx_detect_present`` valid in the same cycle.
The controller then drops the request for at least one cycle.

``phy_rate`` changes only while the transmitter is in electrical idle, and the
PHY may stop or glitch-free switch the serial-side clocks within 1 us of the
change.

APB interface
-------------

The APB4 slave has a 32-bit data bus and a 4 KB address space. A write takes
exactly one wait state: ``apb_pready`` is low in the first cycle in which
``apb_psel`` and ``apb_penable`` are both high and high in the second. A read
takes exactly two wait states:
``apb_pready`` is low in the first two access cycles and high in the third,
which carries ``apb_prdata`` and ``apb_pslverr`` from registers. The address,
``apb_pwrite``, ``apb_pwdata`` and ``apb_pstrb`` are sampled in the setup
phase, so they must be valid from that cycle and held through the access
phase, as APB4 requires. You must wait for ``apb_pready`` rather than count
cycles, because the first access after reset may take one more wait state.
While ``core_rst_n`` is asserted or being synchronized, ``apb_pready`` is low.
A read returns the value the register held at the end of the first access
cycle, so it sees every write that completed before its setup phase. No
register changes when it is read. ``apb_pstrb`` is honoured on RW registers.
``apb_pslverr`` is raised for an access to an address outside the register map
or to an endpoint that the build does not have; such writes have no effect and
such reads return 0. ``apb_pprot`` is ignored. Writes to read-only registers
are ignored without an error.

AXI interface
-------------

The AXI4 master has a 64-bit data bus. It issues INCR bursts of 8-byte beats
(``axi_awsize`` and ``axi_arsize`` are 3) of at most 32 beats (256 bytes), and
never crosses a 4 KB boundary. Narrow transfers use ``axi_wstrb`` on partial
beats. Reads use ``axi_arid`` 0 and writes ``axi_awid`` 0, so responses return
in order. At most four read bursts and four write bursts are outstanding.
``axi_awlock`` and ``axi_arlock`` are 0, ``axi_awcache`` and ``axi_arcache``
are 4'b0011 (normal, bufferable, non-modifiable bursts are not required) and
``axi_awprot`` and ``axi_arprot`` are 3'b000. The write data of a burst is
never sent before its address. A SLVERR or DECERR response halts the ring of
the endpoint that caused it and counts an AXI error; the data of an erroneous
read is discarded.

Interrupt
---------

``irq`` is a level output in the core domain. It is high while any bit of
``IRQ_STATUS`` is set together with the same bit of ``IRQ_ENABLE``.

Registers
---------

Offsets are in bytes. Access types: RO read-only, RW read-write, W1C write 1
to clear, W1S write 1 to set (a W1S bit reads as 1 until the request it starts
is taken), WO write-only (reads return 0).

========== ================== ====== ===================================================
Offset     Name               Access Description
========== ================== ====== ===================================================
0x000      ID                 RO     0x415A3201
0x004      HWCFG              RO     build parameters
0x008      LINK_CTRL          RW     connect, link requests, power management enables
0x00C      LINK_STATUS        RO     LTSSM state, rate, U0
0x010      DEV_ADDR           RO     device address in use
0x014      IRQ_STATUS         W1C    interrupt status
0x018      IRQ_ENABLE         RW     interrupt enables
0x020      EP_IRQ_IN          W1C    completion of an IN endpoint descriptor, a bit per endpoint
0x024      EP_IRQ_OUT         W1C    completion of an OUT endpoint descriptor, a bit per endpoint
0x028      STREAM_END_IN      W1C    end of a stream of an IN endpoint, a bit per endpoint
0x02C      STREAM_END_OUT     W1C    end of a stream of an OUT endpoint, a bit per endpoint
0x030      SETUP_LO           RO     bytes 0 to 3 of the last SETUP packet
0x034      SETUP_HI           RO     bytes 4 to 7 of the last SETUP packet
0x038      SETUP_TAG          RO     number of the last SETUP packet
0x03C      EP0_CMD            WO     control endpoint command
0x040      TIMESTAMP          RO     last isochronous timestamp
0x044      LINK_EVENT         W1C    link state entries and power management events
0x048      ITP_ADJUST         RO     Bus Interval Adjustment Control of the last ITP
0x04C      ISO_DELAY          RO     isochronous delay from the last SET_ISOCH_DELAY
0x050      ISO_MISSED         W1C    missed isochronous service intervals, a bit per endpoint
0x080      ERR_FIRST_CLASS    RO     first error class and valid flag
0x084      ERR_FIRST_TIME     RO     core cycle count at the first error
0x088      ERR_FIRST_DETAIL   RO     detail of the first error
0x08C      ERR_CTRL           W1S    clear the first-error capture or the counters
0x100      ERR_COUNT[c]       RO     saturating counter of error class c, at 0x100 + 4c
0x400      EP_IN[n]           --     IN endpoint n registers, at 0x400 + 0x20n
0x600      EP_OUT[n]          --     OUT endpoint n registers, at 0x600 + 0x20n
========== ================== ====== ===================================================

HWCFG
~~~~~

===== ========== ==========================
Bits  Field      Value
===== ========== ==========================
0     GEN2_EN    ``GEN2_EN``
5:1   IN_EPS     ``IN_EPS``
10:6  OUT_EPS    ``OUT_EPS``
11    STREAMS_EN ``STREAMS_EN``
13:12 BUF_BANKS  ``BUF_BANKS``
===== ========== ==========================

LINK_CTRL
~~~~~~~~~

===== =============== ====== ============================================================
Bits  Field           Access Description
===== =============== ====== ============================================================
0     CONNECT         RW     1 lets the LTSSM leave eSS.Disabled for Rx.Detect. 0 sends it
                             to eSS.Disabled from any state. Reset value 0. When no Port
                             Configuration LMP arrives within tPortConfiguration, or when
                             Polling times out, the link goes to eSS.Disabled and stays
                             there until CONNECT is written 0 and then 1.
1     FORCE_RECOVERY  W1S    from U0, enter Recovery
2     U1_REQ          W1S    from U0, send LGO_U1
3     U2_REQ          W1S    from U0, send LGO_U2
4     REMOTE_WAKE     W1S    from U3, start the U3 exit handshake
5     U1_ACCEPT       RW     accept LGO_U1 from the host (otherwise LXU)
6     U2_ACCEPT       RW     accept LGO_U2 from the host (otherwise LXU)
7     UX_EXIT         W1S    from U1 or U2, start the LFPS exit handshake to U0
8     GEN1_ONLY       RW     train at Gen 1 even in the large build
9     U1_ENABLE       RW     let the device initiate U1 (U1_REQ is dropped while 0)
10    U2_ENABLE       RW     let the device initiate U2 (U2_REQ is dropped while 0)
===== =============== ====== ============================================================

Set U1_ENABLE and U2_ENABLE from the U1_ENABLE and U2_ENABLE device features
of SetFeature and ClearFeature. U3 is entered only when the host sends LGO_U3,
which the link always accepts, and it is left by the host's LFPS or by
REMOTE_WAKE. To take the link to eSS.Disabled, write CONNECT 0.

The enables are sampled before the write, so set U1_ENABLE in an earlier write
than U1_REQ. UX_EXIT sends the link domain the same request as
FORCE_RECOVERY. From U0 the link enters Recovery, and from U1 or U2 it starts
the LFPS exit handshake, which leads to Recovery and U0.

Bits 1 to 4 and bit 7 are link requests. They cross to the link domain with a
request and acknowledge handshake, one request at a time. A request bit reads
as 1 until the link domain has taken the request, and ``LINK_STATUS.REQ_BUSY``
is set meanwhile. A request written while ``REQ_BUSY`` is set is dropped. A
request that does not apply in the current link state is taken and ignored.
A U1_REQ written while U1_ENABLE is 0, or a U2_REQ written while U2_ENABLE is
0, is dropped and does not set ``REQ_BUSY``. When one write sets several of the
remaining request bits, the lowest is taken and the others are dropped.
``apb_pstrb`` applies to every bit of LINK_CTRL, the request bits included.

LINK_STATUS
~~~~~~~~~~~

===== ========= ================================================================
Bits  Field     Description
===== ========= ================================================================
4:0   STATE     LTSSM state, encoded as in the table below
8     RATE      0 Gen 1, 1 Gen 2
9     U0        link in U0
10    LINK_UP   U0 was reached since the last entry to Polling, and the link is
                in U0, U1, U2, U3 or Recovery
11    REQ_BUSY  a link request is in flight
12    POLARITY  receive polarity inverted
===== ========= ================================================================

The state is synchronized from the link domain and may lag by four core
cycles plus two link cycles.

==== ====================== ==== ======================
Code State                  Code State
==== ====================== ==== ======================
0    eSS.Disabled           12   Polling.Idle
1    Rx.Detect.Reset        13   U0
2    Rx.Detect.Active       14   U1
3    Rx.Detect.Quiet        15   U2
4    eSS.Inactive           16   U3
5    Polling.LFPS           17   Recovery.Active
6    Polling.LFPSPlus       18   Recovery.Configuration
7    Polling.PortMatch      19   Recovery.Idle
8    Polling.PortConfig     20   Hot Reset.Active
9    Polling.RxEQ           21   Hot Reset.Exit
10   Polling.Active         22   Compliance
11   Polling.Configuration  23   Loopback
==== ====================== ==== ======================

LINK_EVENT
~~~~~~~~~~

LINK_EVENT records what happened to the link since software last cleared the
bits. Bits 0 to 11 are set when LINK_STATUS.STATE enters a state of the named
group from another group, and bits 16 to 19 are power management events that
the link domain reports. Every bit is W1C, and an event in the cycle of the
clear keeps its bit set. ``IRQ_STATUS.LINK_STATE`` is set by every event that
sets one of bits 0 to 11, and ``IRQ_STATUS.PM_EVENT`` by every event that sets
one of bits 16 to 19.

==== ================ ===============================================================
Bit  Name             Set when
==== ================ ===============================================================
0    U0               the link enters U0
1    U1               the link enters U1
2    U2               the link enters U2
3    U3               the link enters U3
4    RECOVERY         the link enters Recovery
5    DISABLED         the link enters eSS.Disabled
6    RX_DETECT        the link enters Rx.Detect
7    INACTIVE         the link enters eSS.Inactive
8    POLLING          the link enters Polling
9    HOT_RESET        the link enters Hot Reset
10   COMPLIANCE       the link enters Compliance
11   LOOPBACK         the link enters Loopback
16   UX_ACCEPTED      the partner answered an LGO_U1 or LGO_U2 of the device with LAU
17   UX_REJECTED      the partner answered an LGO_U1 or LGO_U2 of the device with LXU,
                      or a U1_REQ or U2_REQ found no idle cycle to leave in within
                      100 us and was dropped
18   HOST_UX_REJECTED the device answered an LGO_U1 or LGO_U2 of the host with LXU
19   EXIT_FAILED      an exit handshake from U1, U2 or U3 failed and the link left for
                      eSS.Inactive or Rx.Detect
==== ================ ===============================================================

The state is sampled in the core domain after synchronization, so a state
that lasts less than four core cycles plus two link cycles may not be seen,
and bits 0 to 11 may then miss an entry. Bits 16 to 19 are pulses from the
link domain and are never missed.

TIMESTAMP, ITP_ADJUST and ISO_DELAY
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ITP updates TIMESTAMP and ITP_ADJUST and sets ``IRQ_STATUS.ITP``.
TIMESTAMP bits 26:0 hold the ITP's isochronous timestamp, which is the bus
interval counter in bits 26:13 and the delta in bits 12:0. ITP_ADJUST bits
13:0 hold its Bus Interval Adjustment Control, and bit 31 is set once an ITP
has been received since reset. ISO_DELAY bits 15:0 hold the ``wValue`` of the
last SET_ISOCH_DELAY request in nanoseconds. It is stored when the SETUP is
received and cleared by a hot, warm or link reset.

Isochronous service intervals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An isochronous endpoint is served once per service interval of
2^CFG.INTERVAL bus intervals of 125 us. Set INTERVAL to the bInterval of the
endpoint descriptor minus 1. The device finds the service intervals from the
bus interval counter of the ITPs (TIMESTAMP bits 26:13), which it extends to
16 bits by counting its wraps. Service interval n covers the extended counter
values n x 2^INTERVAL to (n + 1) x 2^INTERVAL - 1 and begins at the first ITP
that falls in it. Until the first ITP after a core, hot, warm or link reset
there is no service interval.

In each service interval an isochronous IN endpoint sends at most
(MAX_BURST + 1) x (ISO_MULT + 1) DPs, and a request after the limit is
reached is answered with one DP of length 0, which does not count against it.
It answers every ACK TP of the host with the packets ready in its buffer, up
to the NumP asked and the packets left of that limit, or with one DP of
length 0 when no packet is ready or the limit is reached. It sets LPF in the
last DP of the service interval (a DP of length 0, the DP that reaches the
limit, or the DP after which no packet is ready) and never in a DP that only
meets the NumP asked. Before the first ITP the limit does not apply. A packet
is sent once, whatever Rty says, and the endpoint never sends NRDY, ERDY or
STALL. An isochronous OUT endpoint stores every good DP with a free slot and
sends no TP. Every DP it drops (bad status, wrong length or no free slot)
counts in the DPP discarded class of the error log.

A service interval is missed when it ends (at the ITP that begins the next
one) and one of the following holds:

=========== =================================================================
Endpoint    Missed when
=========== =================================================================
IN          a request in the interval found no packet ready and was answered
            with a DP of length 0
IN          at least one packet was dropped at the end of the interval
OUT         at least one DP for the endpoint was dropped in the interval
=========== =================================================================

Isochronous data is never sent in a later interval. When a service interval
ends, an IN endpoint drops its oldest ready packets, as many as the interval
still owed the host: the smaller of the packets ready and the limit minus the
packets sent from the buffer in the interval. The DPs of length 0 that answer
a request with no packet ready do not count here. An interval in which the
host took no packet therefore drops up to the whole limit, and packets that
the DMA filled ahead of the interval's share stay for the next one. A DP that
the device had already chosen when the ITP arrived counts for the interval
that ends, even when it leaves after the ITP, so its packet is not dropped and
no packet of the next interval is dropped in its place. The drop takes place
within 8 core cycles of the ITP, and the descriptor of each dropped packet
completes with code 7 (see Descriptors).

A missed interval sets the endpoint's bit of ISO_MISSED (bit n for IN
endpoint n, bit 16 + n for OUT endpoint n) and ``IRQ_STATUS.ISO_MISSED``, and
it counts in the isochronous interval class of the error log. ISO_MISSED and
the interrupt bit are W1C, and an event in the cycle of the clear keeps its
bit set. A request that finds the limit reached is not a miss. An endpoint
reports no miss and drops no packet for the interval in which it was enabled,
and none before the first ITP. The endpoint goes on serving the next interval
as usual.

Fill the IN ring ahead of the host, because a request that finds the buffer
empty costs the interval its data. Keep an OUT descriptor queued, because a
DP that finds no free slot is lost.

DEV_ADDR
~~~~~~~~

Bits 6:0 hold the device address. It is 0 after reset, after a warm or hot
reset and after a link reset, and it takes the value of a SET_ADDRESS request
when that request's status stage completes.

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

==== =========== ==================================================================
Bit  Name        Set when
==== =========== ==================================================================
0    SETUP       a SETUP packet is stored in SETUP_LO and SETUP_HI
1    LINK_STATE  LINK_STATUS.STATE changes between top states (eSS.Disabled,
                 Rx.Detect, eSS.Inactive, Polling, U0, U1, U2, U3, Recovery,
                 Hot Reset, Compliance)
2    U0_ENTRY    the link enters U0 from Polling
3    HOT_RESET   a hot reset is received
4    WARM_RESET  a warm reset is received
5    LINK_DOWN   the link leaves the link-up condition (LINK_STATUS.LINK_UP falls)
6    ERROR       the first error is captured in ERR_FIRST_CLASS
7    EP_DONE     read-only: any bit of EP_IRQ_IN or EP_IRQ_OUT is set
8    RING_HALT   an endpoint ring halts
9    PORT_CONFIG the Port Configuration exchange completes
10   PM_EVENT    a power management event sets one of bits 16 to 19 of LINK_EVENT
11   ITP         an ITP is received
12   ISO_MISSED  an isochronous endpoint misses a service interval (see ISO_MISSED)
==== =========== ==================================================================

If an event sets a bit in the same cycle that software clears it, the bit
stays set. Writing 1 to bit 7 has no effect.

SETUP_TAG and EP0_CMD
~~~~~~~~~~~~~~~~~~~~~

SETUP_TAG bits 7:0 increment, modulo 256, in the cycle that a new SETUP packet
is stored. A new SETUP replaces an unfinished control transfer. To read a
consistent request, read SETUP_TAG, SETUP_LO, SETUP_HI and SETUP_TAG again,
and repeat if the two tags differ.

EP0_CMD carries the tag of the request it answers. A command whose tag differs
from SETUP_TAG is ignored.

A new SETUP also ends the data stage of the replaced transfer in the DMA.
Every descriptor of the EP0 IN and EP0 OUT rings that was queued before the
SETUP (up to the producer index when the SETUP is stored, a doorbell taken in
that cycle included) completes with code 3 (aborted). A descriptor in progress
gets the bytes it has moved and its IOC is honoured, and the others get length
0 and raise no completion interrupt. CONSUMER moves past them and the rings
are not halted. A halt of an EP0 ring that STATUS.HALTED shows is cleared by
the SETUP (DMA, Rings and doorbells). You can queue the new data stage, with a
doorbell that carries the new tag, at any time, and the DMA starts it once the
old descriptors have completed. Do not reuse the buffers of the old descriptors before CONSUMER has
passed them.

======= ========== ================================================================
Bits    Field      Description
======= ========== ================================================================
0       STALL      stall the control transfer (STALL TP to the next DP, ACK or STATUS)
1       STATUS_ACK let the status stage complete
15:8    TAG        tag of the SETUP packet answered
======= ========== ================================================================

Endpoint registers
~~~~~~~~~~~~~~~~~~

Each endpoint, EP0 included, has eight registers. EP0 appears in both EP_IN[0]
and EP_OUT[0], with separate rings for its IN and OUT data stages.

====== ============= ====== ================================================================
Offset Name          Access Description
====== ============= ====== ================================================================
0x00   CFG           RW     bit 0 ENABLE, bits 2:1 TYPE (0 control, 1 isochronous, 2 bulk,
                            3 interrupt), bits 13:3 MAX_PACKET in bytes, bits 17:14
                            MAX_BURST (burst size minus 1), bit 18 STREAMS, bits 20:19
                            ISO_MULT (bursts per service interval minus 1, 0 to 2),
                            bits 24:21 INTERVAL (service interval of 2^INTERVAL bus
                            intervals)
0x04   RING_BASE_LO  RW     ring base address, or stream context array base, bits 31:4
0x08   RING_BASE_HI  RW     address bits 63:32
0x0C   RING_SIZE     RW     bits 4:0 LOG2_SIZE (1 to 15 descriptors as a power of two),
                            bits 14:8 PART_BASE and bits 22:16 PART_SIZE, the buffer
                            partition in 512-byte units
0x10   DOORBELL      WO     bits 15:0 producer index, bits 23:16 SETUP tag (EP0 only),
                            bits 31:24 stream ID (stream endpoints only)
0x14   CONSUMER      RO     bits 15:0 consumer index kept by hardware
0x18   STATUS        RO     bit 0 HALTED, bits 3:1 HALT_CAUSE (1 AXI error, 2 descriptor
                            error, 3 uncorrectable ECC, 4 aborted), bits 8:4 SEQ, bit 9
                            FLOW_CONTROLLED, bit 10 STALLED, bits 21:16 STREAM (loaded
                            stream, 0 for none), bits 26:24 STREAM_STATE
0x1C   CMD           WO     bit 0 ABORT, bit 1 CLEAR_HALT, bit 2 RESET_SEQ, bit 3 STALL,
                            bit 4 CLEAR_STALL, bits 31:24 stream ID of ABORT (stream
                            endpoints only, 0 for the whole endpoint)
====== ============= ====== ================================================================

A packet from the host for an endpoint that is disabled, or whose number the
build does not have (above ``IN_EPS`` or ``OUT_EPS``), gets no response. The
payload of such a DP is not stored and counts in the DPP discarded class of
the error log. The same holds for a DP that is still arriving when you clear
``CFG.ENABLE``, even if you set it again before the DP ends, so nothing the
host sent before the disable reaches the ring. An IN DP that is being sent
when you clear ``CFG.ENABLE`` is sent whole, with the data of the packet it
was built from, and the packets still waiting in the IN buffer are dropped.
Nothing the DMA moves for the endpoint after the disable reaches the host,
however soon you set ``CFG.ENABLE`` again. If
you set ``CFG.ENABLE`` again before that DP ends, the endpoint's first new
packet is filled once the DP has been read. A disabled endpoint's sequence
number is 0, as after ``CMD.RESET_SEQ``. An interrupt endpoint (``CFG.TYPE``
3) follows the bulk rules, without streams.

Indices run modulo 2^16, and the ring slot of index i is i modulo the ring
size. A ring is empty when the producer and consumer indices are equal. The
producer index is kept across an abort, a disable and a write of RING_BASE.
Write RING_BASE only while the ring is empty. CONSUMER advances once the
write-back of the descriptor's status has been acknowledged on AXI. ABORT on
an idle ring with no descriptor queued leaves the ring running. An OUT
zero-length packet completes a descriptor only if one is queued. Software must
not write a producer index more than the ring size ahead of CONSUMER. A
doorbell written while the DMA updates CONSUMER takes effect in the next
cycle, and both updates are kept.

Descriptors
~~~~~~~~~~~

A descriptor is 16 bytes in system memory, little-endian.

======= ======= ================================================================
Bytes   Field   Description
======= ======= ================================================================
0-7     ADDR    buffer address, any byte alignment
8-11    CTRL    bits 23:0 LENGTH in bytes, bit 24 IOC (interrupt on completion),
                bit 25 EOT (end of transfer: an IN transfer ends with a short or
                zero-length packet after this buffer)
12-15   STATUS  written by the DMA: bits 23:0 actual length, bits 27:24 CODE
                (1 success, 2 short packet, 3 aborted, 4 data error, 5 AXI error,
                6 descriptor error, 7 missed interval, 8 stream unloaded), bit 31
                DONE
======= ======= ================================================================

A descriptor is malformed when its LENGTH is 0 on an OUT ring, or 0 without EOT
on an IN ring, or above ``CFG.MAX_PACKET`` on an isochronous IN ring, or below
an eighth of the maximum packet size without EOT on a stream IN ring. A
malformed descriptor halts the ring with HALT_CAUSE 2.

On an isochronous IN ring every descriptor is exactly one packet. The packet
ends at the end of the descriptor, and no zero-length packet follows a packet
of the maximum size. A descriptor with LENGTH 0 and EOT is a zero-length
packet. The status of such a descriptor is written when its packet leaves the
IN buffer, not when the packet is filled:

=========================================================== ==== =============
Packet                                                      CODE Actual length
=========================================================== ==== =============
its DP is sent                                              1    LENGTH
dropped at the end of its service interval                  7    0
dropped by an abort, a disable, a hot, warm or link reset,  3    0
or an error halt of the ring
=========================================================== ==== =============

IOC is honoured when the status is written, and CONSUMER advances in ring
order as on any ring. Size the ring for the packets that the IN buffer holds
as well as those you queue, because a descriptor stays ahead of CONSUMER until
its packet has left the buffer.

Bulk streams
~~~~~~~~~~~~

In the large build every bulk endpoint other than EP0 can carry streams 1 to
32 in each direction. Set ``CFG.STREAMS`` together with ``CFG.TYPE`` 2 (bulk)
to make an endpoint a stream endpoint. ``RING_BASE`` then holds the base of
the endpoint's stream context array, and each stream has a descriptor ring of
its own, described by its context. ``RING_SIZE.LOG2_SIZE`` is not used, while
``PART_BASE`` and ``PART_SIZE`` still give the endpoint's buffer partition.
Descriptors and their status are the same as on an ordinary ring. Change
``CFG.STREAMS`` only while ``CFG.ENABLE`` is 0.

The DMA serves one stream of an endpoint at a time, the loaded stream. It
reads the stream's context when the stream is selected, moves the data of one
transfer of that stream, writes the consumer index back into the context and
then unloads it. The protocol rules that select the stream are given in
`Protocol layer <protocol.rst>`_, under Bulk streams.

Stream context array
^^^^^^^^^^^^^^^^^^^^

The array holds a 16-byte context for each stream, at ``RING_BASE`` + 16 x
stream ID. Entry 0 is not read, so the array spans 528 bytes, and it must be
16-byte aligned. The context is little-endian.

====== ============ ====== ============================================================
Bytes  Field        Writer Description
====== ============ ====== ============================================================
0-7    RING         you    bits 63:4 ring base address (16-byte aligned), bits 3:0
                           LOG2_SIZE (1 to 15 descriptors as a power of two)
8-9    PRODUCER     you    producer index of the stream's ring
10-11  OFFSET_HIGH  DMA    bits 7:0 hold bits 23:16 of OFFSET, bits 15:8 are written 0
12-13  CONSUMER     DMA    consumer index, written when the stream is unloaded
14-15  OFFSET       DMA    bits 15:0 of OFFSET, the byte of descriptor CONSUMER at which
                           the next load of the stream starts
====== ============ ====== ============================================================

Place every ring of an endpoint in the same 4 GB as its context array. The
DMA takes bits 63:32 of a ring's address from ``RING_BASE_HI`` and does not
read them from the context. Before you enable the endpoint, set CONSUMER and
PRODUCER of every context to the same value and OFFSET_HIGH and OFFSET to 0.
The DMA reads the whole context (one burst of two beats) when it loads a
stream, and it writes bytes 10 to 15 alone, with byte strobes, when it
unloads the stream, so PRODUCER is never overwritten.

OFFSET is 0 after every unload except that of an IN stream refused by the
host (see `Refused IN streams`_). It then counts the bytes of descriptor
CONSUMER that the host has acknowledged, and the next load sends the
descriptor from that byte on. An OUT stream always writes 0. If you move
CONSUMER yourself while the stream is not pending, write OFFSET_HIGH and
OFFSET to 0 with it.

Queuing work on a stream
^^^^^^^^^^^^^^^^^^^^^^^^

To queue work on stream s, write the descriptors into its ring, write the new
producer index into the context's PRODUCER, and then write ``DOORBELL`` with
the same index in bits 15:0 and s in bits 31:24. The doorbell marks stream s
as pending. When s is the loaded stream, or is being loaded, the index in
bits 15:0 also becomes the ring's producer index at once, so the DMA does not
read PRODUCER again. For any other stream the index in the doorbell is not
kept, and the DMA takes PRODUCER from memory when it loads the stream.

A doorbell with stream ID 0 or above 32 on a stream endpoint is ignored.
A stream stays pending until it is unloaded with its ring empty (CONSUMER
equal to the producer index) and no doorbell for it has arrived since its
unload began, or until it is aborted.

What you see
^^^^^^^^^^^^

``STATUS.STREAM`` holds the loaded stream (0 when none is loaded) and
``STATUS.STREAM_STATE`` the state of the endpoint's stream state machine:

==== ============ ==============================================================
Code State        Meaning
==== ============ ==============================================================
0    Disabled     the endpoint is not an enabled stream endpoint
1    Prime Pipe   enabled, or reset, and waiting for the host's first request
2    Idle         no stream is moving data
3    Start Stream the device sent ERDY for the loaded stream and waits for the host
4    Move Data    the host and the device move data of the loaded stream
==== ============ ==============================================================

While a stream is loaded, ``CONSUMER`` is the consumer index of its ring, and
``EP_IRQ_IN`` or ``EP_IRQ_OUT`` report completions with IOC as on any ring.
When no stream is loaded, ``CONSUMER`` holds the index of the stream last
unloaded.

A stream is unloaded after its transfer ends:

* IN: the packet that ends the transfer (the short or zero-length packet of a
  descriptor with ``EOT``) has been acknowledged by the host. The DMA stops
  taking descriptors of the stream after the descriptor with ``EOT``, so
  descriptors of the next transfer stay queued in memory and are fetched when
  the stream is loaded again.
* OUT: a short or zero-length packet of the stream has been received and
  drained, which completes its descriptor with code 2, or the descriptor with
  ``EOT`` has been filled, which completes it with code 1. On a stream OUT
  ring, ``EOT`` marks the last descriptor of a transfer, so a transfer whose
  length is a multiple of the maximum packet size ends with its last packet.
  Set ``EOT`` on the last descriptor of every OUT transfer. Without it the
  stream stays loaded until a short packet arrives. Packets that the device
  had already accepted when the descriptor with ``EOT`` filled belong to the
  next transfer (see `Stream switches and refusals`_).

At the unload the DMA waits for the status of every completed descriptor to
be in memory, then writes CONSUMER and OFFSET into the context. When the
write response returns, the endpoint's bit is set in ``STREAM_END_IN`` or
``STREAM_END_OUT`` and in ``EP_IRQ_IN`` or ``EP_IRQ_OUT`` (so
``IRQ_STATUS.EP_DONE`` reports it), ``STATUS.STREAM`` becomes 0 and the
stream is no longer pending if its ring is empty. Every descriptor of the stream below the written CONSUMER has its
status in memory. No packet is moved between the last packet of one stream
and the unload, so packets of two streams never share the endpoint buffer.

The next stream is chosen from the pending streams in round-robin order,
starting after the stream last loaded, unless the host selects one first.

When the host answers the device's ERDY with NoStream, the stream stays
pending but is skipped by the device until you write a doorbell for it, the
host selects it, the host primes the pipe, or the stream or endpoint is
aborted. The refused stream is unloaded, and the device goes on with the other
pending streams. The write-back of a refused IN stream can leave OFFSET
nonzero (see `Refused IN streams`_).

An OUT DP that the stream rules do not store, such as one that the device
refuses or one that an abort cuts, counts in the DPP discarded class of the
error log, as do the OUT DPs with which the host primes the pipe or answers
with NoStream.

Stream switches and refusals
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The bulk streams protocol of USB 3.2 (section 8.12.1.4) lets the host refuse a
stream that the device selects and lets the device end a transfer while the
host still sends packets of it. It does not say what becomes of the data of
such a stream. The device keeps every stream's data in that stream's own ring
and in order. Every byte that the host sends on stream s and that the device
acknowledges is written into the ring of s exactly once, in the order sent,
and every byte queued on an IN ring of s is sent to the host exactly once.
Sequence numbers belong to the endpoint and run on across streams.

================================================ ==========================================
Case                                             Outcome
================================================ ==========================================
NoStream answers the ERDY of OUT stream s, and s s is unloaded at once, stays pending and
has received no packet since its load            refused, and the next eligible stream is
                                                 loaded
NoStream answers the ERDY of OUT stream s, and s the state becomes Idle and no further DP of
has received packets                             s is accepted. The packets of s in the OUT
                                                 buffer are written into its ring, a
                                                 descriptor left partly written completes
                                                 with code 8, and s is unloaded. s stays
                                                 pending and refused, and the next
                                                 eligible stream is loaded
NoStream answers the ERDY of IN stream s         the state becomes Idle and s is unloaded.
                                                 The packets of s that the host has not
                                                 acknowledged are sent after the next load
                                                 of s, in their order, and s stays pending
                                                 and refused (see `Refused IN streams`_)
the host selects s again after a refusal         s is loaded and continues with the
                                                 descriptor that follows the last one
                                                 completed
packets of OUT stream s accepted before its      they belong to the next transfer of s and
descriptor with ``EOT`` filled                   are written from the first byte of the
                                                 descriptor after it. The transfer still
                                                 ends at the descriptor with ``EOT``
DP of OUT stream s in reception when s ends or   the unload waits for the end of the DP. A
is aborted                                       good DP of an ended stream is written into
                                                 its ring, and one of an aborted stream is
                                                 released unwritten. It never reaches the
                                                 ring of another stream
================================================ ==========================================

A descriptor of an OUT stream ring that is partly written when the stream is
unloaded completes with code 8 (stream unloaded). Its actual length is the
bytes written, its ``IOC`` is honoured, ``CONSUMER`` moves past it, and the
ring is not halted. Code 8 does not end a transfer, so the transfer goes on in
the next descriptor when the stream is loaded again. If the ring of s holds no
descriptor after the one with ``EOT``, the packets of s wait in the OUT buffer,
as on any OUT ring, and s stays loaded until you queue a descriptor for it.

Refused IN streams
''''''''''''''''''

On a stream IN ring a descriptor completes when the host has acknowledged the
packet that holds its last byte, not when its bytes reach the IN buffer. Its
status, its ``IOC`` and CONSUMER follow then, in ring order.

When the host refuses IN stream s, every packet of s in the IN buffer is
dropped, whether it was sent or not, and the endpoint's sequence number goes
back to that of the oldest packet the host has not acknowledged. The host
therefore sees no gap, and the next packet of the endpoint, of whichever
stream, carries the number that the host expects. The DMA stops the ring of s
without writing the status of any descriptor that is not acknowledged, and it
writes the context back with CONSUMER at the first such descriptor and OFFSET
at its first byte that the host has not acknowledged. The next load of s
starts a new packet at that byte, so the packets are cut as they were before
the refusal and no byte is lost or sent twice. The status of the descriptor
that is resumed counts all its bytes, those sent before the refusal included.

On a stream IN ring, a descriptor without EOT must hold at least an eighth of
the maximum packet size, rounded up (128 bytes for 1,024-byte packets). A
shorter one is malformed, so a packet holds the last bytes of at most eight
descriptors without EOT.

At most nine descriptors of a stream may wait for the host's acknowledgement,
counting those in progress. When nine wait, the DMA takes the next descriptor
of the stream only after the host has acknowledged the last byte of the
oldest, also in the middle of a packet. The partly filled packet is then set
aside, and the IN channel serves other rings until the acknowledgement
arrives. Because that packet holds the end of at most eight of the nine, the
oldest always lies in a packet that the host can take. A stream of short
descriptors can therefore move at one descriptor per acknowledgement. The
rewind itself waits until every acknowledgement, completion and status write
of s that came before the refusal has been counted, which takes a few cycles.
An abort of s, a completion of s with an error code and any halt of s write
the statuses of its waiting descriptors as aborted, so the DMA does not rewind
s from then until its next load.

Abort
^^^^^

``CMD.ABORT`` with bits 31:24 set to a stream s aborts that stream. If s is
loaded, its ring is aborted as an ordinary ring (see `DMA <dma.rst>`_):
descriptors in progress complete with code 3 and, if the ring had work, it
halts with ``HALT_CAUSE`` 4. The context is then written back with the
consumer index reached, and the stream is unloaded. If s is not loaded, it
only stops being pending, and the endpoint does not halt.

The packets of an aborted IN stream that are in the IN buffer are dropped,
and the endpoint's sequence number returns to 0, as after ``CMD.RESET_SEQ``.
The packets of an aborted OUT stream that the OUT buffer holds are discarded
without being written to memory, and the stream is unloaded once the buffer
is empty. A packet whose write to memory had started when the abort arrived
is still written whole into its descriptor, whose status then counts its bytes.
The discarded packets are not counted in the error log, because the device
had already acknowledged them to the host. Nothing of the stream reaches its ring after
``CMD.CLEAR_HALT``. Clearing ``CFG.ENABLE`` empties the OUT buffer as well.

``CMD.ABORT`` with bits 31:24 set to 0, clearing ``CFG.ENABLE``, a hot reset,
a warm reset and a link down abort the whole endpoint. The loaded stream is
aborted as above, and every stream stops being pending. When no stream is
loaded the endpoint does not halt.

An abort that meets a context access finishes that access first. An abort
during a load unloads the stream as soon as the context has been read,
writing back the CONSUMER just read. No descriptor of it is fetched, and the
endpoint does not halt. An abort during an unload lets the write-back finish,
and the stream then stops being pending. In every case ``STREAM_END_IN`` or ``STREAM_END_OUT`` is set
once the context is written. Write ``CMD.CLEAR_HALT`` after
``STATUS.HALTED`` reads 1 to let the endpoint load streams again.

Software that aborts a stream in the middle of a transfer must also end that
transfer with the host, for example with ``CMD.STALL`` and then
``CMD.CLEAR_STALL``, because the host may still hold sequence numbers of the
dropped packets.

Errors
^^^^^^

A SLVERR or DECERR response to a context read halts the endpoint with
``HALT_CAUSE`` 1, loads no stream and counts in the AXI error class with
access 3. The stream stays pending, and it is loaded again after
``CMD.CLEAR_HALT``. An error response to a context write-back also halts the
endpoint with ``HALT_CAUSE`` 1, and the stream is unloaded as usual, so its
CONSUMER in memory is stale. Errors of the stream's ring itself halt the
endpoint as on an ordinary ring, and the stream stays loaded.

Small build
^^^^^^^^^^^

With ``STREAMS_EN`` 0 the stream logic is not built. ``HWCFG.STREAMS_EN``
reads 0, ``CFG.STREAMS`` reads 0 and writing it has no effect, the stream ID
bits of ``DOORBELL`` and ``CMD`` are ignored, ``STATUS`` bits 21:16 and 26:24
read 0, and ``STREAM_END_IN`` and ``STREAM_END_OUT`` read 0. Every endpoint
works with an ordinary ring.

Error log
~~~~~~~~~

Every error class has a counter, ERR_COUNT[c], that counts every event of
the class, so two events of one class in the same cycle count two. The
counters saturate at 2^32 - 1. The first event after the last clear is
captured: ERR_FIRST_CLASS bits 4:0 hold its class and bit 31 says the capture
is valid, ERR_FIRST_TIME holds the value of a free-running core cycle counter
in the cycle in which the event reached the capture, and ERR_FIRST_DETAIL
holds the detail word of the event, given in the table below. The capture
stays until it is cleared, and it sets ``IRQ_STATUS.ERROR``.

ERR_CTRL bit 0 clears the capture and bit 1 clears every counter. A clear
takes effect in the cycle after the write, and an event in that cycle is kept,
so it is captured again and counted from the cleared value.

"First" is the order in which events reach the capture in the core domain.
An event of a core class reaches it in the cycle in which it occurs. Events
of the receive domain (classes 0 to 3) and of the link domain (classes 4 to
18, 24 and the link layer's events of class 23) reach it as a record of class
and detail that the link/core bridge carries across, at most 10 core cycles
after the cycle in which the unit reported the event. Each of these two
domains sends a record of its first event, and then of its first event after
the core domain has taken the previous record, so an event that occurs while
a record of its domain is on its way is counted but never captured. When
events of several classes reach the capture in the same core cycle, or occur
in the same cycle of one domain, the lowest class is captured. A core event
and a link record of class 23 in the same cycle leave the core event's detail.

Their counts reach the core domain separately, through a Gray-coded counter
for each class, so a count and its record may arrive a few cycles apart.

The missed intervals of one ITP (class 25) reach the capture one endpoint a
cycle, in the order of the ISO_MISSED bits and starting in the cycle in which
ISO_MISSED is set, so the lowest bit is captured when no other event came
first.

Sequence numbers in the table are header sequence numbers (bits 3:0, with
bit 3 clear at Gen 1). A field that is not listed reads 0.

===== ====================== ===========================================================
Class Error                  ERR_FIRST_DETAIL
===== ====================== ===========================================================
0     8b/10b decode          bits 3:0 the symbols of the received word with a code
                             error, bit n for symbol n (symbol 0 arrived first)
1     disparity              bits 3:0 the symbols with a disparity error, as class 0
2     block header           0, the aligner keeps no detail
3     elastic buffer         0, the buffer keeps no detail
4     framing tolerated      bits 2:0 the framing set with the bad symbol: 1 HPSTART,
                             2 LCSTART, 3 DPPSTART, 4 DPPEND, 5 DPPABORT, 6 DPHSTART
5     CRC-5                  bits 15:0 the word that failed (bad CRC-5 or a damaged
                             symbol) as received, the LCW of a header or the first
                             failing word of a link command, bit 16 set for a link
                             command, bit 17 set when both of its words failed
6     CRC-16                 bits 4:0 the header type as received, bits 11:8 the
                             sequence number in its LCW as received
7     CRC-32                 bits 3:0 the sequence number of the DPH that the DPP
                             follows
8     LBAD sent              bits 3:0 the sequence number of the bad header as
                             received, bit 8 set for a CRC-16 error, bit 9 for a CRC-5
                             error, bit 10 for a damaged symbol (a K symbol or a decode
                             error), any of them together
9     LRTY received          bits 3:0 the Rx Header Sequence Number (of the header
                             expected next)
10    header sequence        bits 3:0 the sequence number received, bits 11:8 the one
                             expected
11    LGOOD order            bits 3:0 the sequence number of the LGOOD_n, bits 11:8 the
                             one expected (by the receiver, or the ACK Tx Header
                             Sequence Number at the transmitter), bit 16 set when the
                             transmitter rejected it (it acknowledges no header sent,
                             also as an advertisement)
12    LCRD order             bits 15:0 the link command word as received, bit 16 set
                             when the transmitter rejected it because it already held
                             four credits of that type
13    PENDING_HP_TIMER       bits 3:0 the ACK Tx Header Sequence Number, bits 10:8 the
                             number of unacknowledged headers, bit 16 set when the
                             partner's advertisement had not arrived
14    CREDIT_HP_TIMER        bits 2:0 the Type 1 remote credits held, bits 6:4 the
                             Type 2 remote credits held, bit 8 set for the Type 2 timer
15    PM_LC_TIMER            bits 3:0 the sub-type of the last LGO_Ux sent (1 U1, 2 U2,
                             3 U3)
16    PM_ENTRY_TIMER         bits 1:0 the state entered (1 U1, 2 U2, 3 U3)
17    tU0RecoveryTimeout     0
18    Recovery entry         the requests held when U0 was left: bit 0 the transmitter
                             (PENDING_HP_TIMER, CREDIT_HP_TIMER, LGOOD or LCRD order),
                             bit 1 tU0RecoveryTimeout, bit 2 the receiver (header
                             sequence, a third bad header in a row, LGOOD or LCRD
                             order, unequal length replicas), bit 3 PM_LC_TIMER, all
                             clear when the partner started Recovery
19    ECC corrected          bits 11:0 word address in the buffer, bit 16 set for the
                             upper 32-bit half, bit 31 set for the IN buffer and clear
                             for the OUT buffer
20    ECC uncorrectable      as class 19
21    AXI error response     bits 3:0 endpoint, bit 7 set for an IN ring, bits 9:8
                             access (0 buffer data, 1 descriptor fetch, 2 status
                             write-back, 3 stream context read or write-back), bits
                             31:16 the 16-bit index of the descriptor (not its slot),
                             0 for a fetch
22    descriptor error       bits 3:0 endpoint, bit 7 set for an IN ring, bits 31:16
                             the 16-bit index of the descriptor (not its slot)
23    DPP discarded          from the protocol layer: bits 3:0 endpoint, bits 12:8
                             sequence number of the DP; from the link layer (a DPP
                             without an accepted DPH): bit 31 set
24    LTSSM timeout          bits 4:0 the LTSSM state that timed out, in the encoding
                             of LINK_STATUS
25    isochronous interval   bits 3:0 endpoint, bit 7 set for an IN endpoint, one event
      missed                 for each endpoint and missed service interval
===== ====================== ===========================================================

When both buffers report an ECC event in the same cycle, the detail is that
of the OUT buffer. When one buffer word has events in both halves, it counts
once with bit 16 clear. When the Type 1 and Type 2 CREDIT_HP_TIMER expire in
the same cycle, the Type 2 expiry is counted one link cycle later.
