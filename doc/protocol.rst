Protocol layer and endpoint buffers
===================================

The protocol layer sits in the core domain between the link/core bridge and
the DMA. ``az_prot_rx`` takes headers and payload records from the receive
crossings, ``az_prot_tx`` builds every header the device sends and streams IN
payloads into the transmit crossings, ``az_prot_ep`` keeps the endpoint table,
``az_prot_ctrl`` runs the control endpoint and ``az_lmp`` runs the link
management exchange. ``az_epbuf`` holds the IN and OUT packet buffers. The
wrapper ``az_prot`` connects all of them, and it is the block you instantiate.

Packet formats
--------------

Headers follow the USB 3.2 specification, chapter 8. A header is 96 bits with
DWORD 0 in bits 31:0. The device sends route string 0, its own address and
reserved fields 0, and it ignores a TP or DP whose device address differs from
``prot_dev_addr``. LMPs and ITPs carry no address and are always taken.

====================== ======= =================================================
Field                  Bits    Used in
====================== ======= =================================================
Type                   4:0     every header (LMP 0, TP 4, DP 8, ITP 12)
Device address         31:25   TP, DPH
TP subtype             35:32   TP
Rty                    38      ACK
Direction              39      TP, DPH (0 for every packet of EP0)
Endpoint               43:40   TP, DPH
TPF                    46      ACK of the SET_ADDRESS status stage at Gen 2
NumP                   52:48   ACK, ERDY
TP sequence number     57:53   ACK
DPH sequence number    36:32   DPH
EOB                    38      DPH
Setup                  47      DPH
Data length            63:48   DPH
Transfer type          46:44   DPH at Gen 2
Stream ID              79:64   ACK, NRDY, ERDY, DPH (0 on non-stream endpoints)
Packets pending        91      TP, DPH (sent as 0)
Isochronous timestamp  31:5    ITP
LMP subtype            8:5     LMP
====================== ======= =================================================

The LMP fields follow USB 3.2, sections 8.4.2 to 8.4.7, and are listed below
with their bits in the 96-bit header, so DWORD 1 bits 7:0 are bits 39:32. The
device sends every reserved bit as 0 and ignores the reserved bits it receives.
It does not decode the host's Port Capability, because an upstream-only port
needs none of its fields, and it ignores Vendor Device Test and every other
subtype.

================================== =================== ===== ========================
LMP                                Field               Bits  Sent or decoded
================================== =================== ===== ========================
Port Capability (sent)             Link Speed          15:9  1 (5 Gb/s)
Port Capability (sent)             Num HP Buffers      39:32 4
Port Capability (sent)             Direction           49:48 2, upstream capable only
Port Capability (sent)             Tiebreaker          55:52 0
Port Configuration (received)      Link Speed          15:9  bit 9 set is accepted
Port Configuration Response (sent) Response Code       15:9  1 accepts, 0 rejects
Set Link Function (received)       Force_LinkPM_Accept 10    ``prot_force_pm_accept``
U2 Inactivity Timeout (received)   Timeout             16:9  ``prot_u2_timeout``
================================== =================== ===== ========================

Bit 48 of Direction marks a downstream-capable port and bit 49 an
upstream-capable one.

The figures of USB 3.2, section 8.4, could not be read here. The positions
above rest on the team's reading of the section text and on secondary sources,
which agree on every field. Whether a rejecting response code other than 0 is
defined could not be settled, and the device never rejects a Port
Configuration that offers 5 Gb/s.

A DP of length 0 is pushed with ``bth_dpp`` set, ``bth_len`` 0 and no transmit
data record. The link layer sends the empty DPP.

At Gen 2 (``brg_rate`` 1) every DPH that the device sends carries the
SuperSpeedPlus transfer type of its endpoint in bits 46:44: 4 for control
(EP0 always), 5 for isochronous, 6 for bulk and 7 for interrupt, which is 4
plus the TYPE field of the endpoint's CFG register. The link layer charges a
DPH with bit 44 set to Type 1 credits and any other DPH to Type 2 credits, so
isochronous and interrupt DPs take Type 1 and bulk and control DPs take
Type 2. At Gen 1 the field is reserved and sent as 0.

Received packets
----------------

``az_prot_rx`` pops one header every two cycles. After a DPH it takes the
payload records and the end record before it pops the next header, so each
DPH is paired with its own DPP. Only the last payload record of a DPP may
carry fewer than four bytes.

An ACK TP with direction 1 goes to the IN endpoint it names. An ACK TP to EP0
goes to the EP0 IN table while the current control transfer reads (bit 7 of
``bmRequestType`` set). STATUS goes to the control endpoint, PING is answered
with PING_RESPONSE, an ITP updates ``prot_timestamp`` and an LMP goes to
``az_lmp``. Other TPs from the host are ignored.

Every PING addressed to the device gets its own PING_RESPONSE, because USB 3.2
gives the host one response for each PING it sends. The response carries
endpoint 0 and direction 0. ``az_prot_tx`` counts the responses it owes, up
to four. While three or more are owed, ``az_prot_rx`` takes no header from the
receive crossing, so a burst of PINGs held up behind a blocked transmit
crossing is never counted short.

A DPH for an OUT endpoint is checked when it is popped. The payload is written
into the endpoint's write slot only when all of the following hold: the
endpoint is enabled and not stalled, the sequence number equals the expected
one, a slot is free and the data length is at most the maximum packet size.
The slot is committed only if the end record reports good status and the byte
count equals the data length. If the endpoint is disabled or a USB reset
arrives before the end record, the DP writes no further word and is neither
committed nor answered, whether or not the endpoint is enabled again before
the DP ends. It then counts in the DPP discarded class of the error log at its
end record, unless a crossing flush drops it first.

================================== ============================================
Received DP                        Response
================================== ============================================
good, expected sequence number     ACK with the next sequence number
bad end status or wrong length     ACK with Rty and the expected sequence number
unexpected sequence number         ACK with Rty, unless a retry is outstanding,
                                   the endpoint is flow controlled or an NRDY
                                   or STALL waits to be sent, in which case the
                                   DP is dropped silently
no free slot                       NRDY
endpoint stalled                   STALL
isochronous endpoint               no response, committed when good
================================== ============================================

Every ACK takes its sequence number and NumP from the endpoint when the TP is
built. NumP is the number of free slots, capped by the burst size (one for
EP0). The slot of the packet just accepted is not free, so in a 16 KB
partition of 1,024-byte slots an ACK for a good DP carries at most 15. NumP 16
is sent only in a response built while all sixteen slots are free, such as the
ACK with Rty for a damaged first packet. The cap of NumP, in ACKs and ERDYs of
both directions, follows a change of ``CFG.MAX_BURST`` one cycle later.

A SETUP to EP0 is taken whether or not EP0 is enabled, because the default
control endpoint must answer from the first request after a reset. A good SETUP
is never written to the buffer. It is answered with ACK sequence 1 and NumP 1,
and a SETUP with bad status with ACK, Rty and sequence 0.

Packets pending
~~~~~~~~~~~~~~~

The host sets the Packets Pending flag (PP, bit 91) of a TP or DPH when it
has more packets to send to the device, and USB 3.2 does not let the device
start U1 or U2 entry while the host has packets pending. The protocol layer
keeps the flag of the host's last header in ``prot_pkt_pending``, which the
link power management reads. The rule is the following.

* A TP or DPH addressed to the device (its device address equals
  ``prot_dev_addr``) sets ``prot_pkt_pending`` when its PP bit is 1 and clears
  it when its PP bit is 0. The header counts whatever its endpoint, subtype
  or payload status, so a SETUP, an ACK, a STATUS, a PING or a DP with a bad
  DPP all count.
* LMPs, ITPs and headers for another address leave it unchanged.
* A hot, warm or link reset (``brg_usb_reset``) and a crossing flush
  (``brg_fifo_flush``) clear it.

``prot_pkt_pending`` changes two cycles after the cycle in which the header
is taken from the receive crossing, together with the endpoint events of that
header.
In a control transfer of TD7.37, for example, the SETUP and the ACKs of the
data stage set it, and the STATUS TP with PP 0 clears it before the device
answers with ACK. USB 3.2 defines PP only in packets from the host, so the
device sends it as 0 in every header.

Transmitted packets
-------------------

``az_prot_tx`` sends transaction packets before data packets, in this order:
LMP, control endpoint response, PING_RESPONSE, OUT endpoint responses, IN
endpoint responses, OUT ERDYs, IN ERDYs. Within a group the lowest endpoint
goes first. DPs come from IN endpoints with an open request, chosen round
robin. One DPP is streamed at a time, four bytes per record, and a word with
an uncorrectable ECC error sets ``btd_poison`` on both of its records. The
endpoint table counts a DP in the cycle after it is sent, so at least two
cycles pass between the starts of two DPs.
Each 32-bit half of a buffer word is corrected when its syndrome names one
bit. A non-zero syndrome with even parity, or with odd parity that names no
bit, is uncorrectable.

An ACK TP from the host for an IN endpoint acknowledges every packet before
its sequence number and allows NumP packets from that number. DPs that were
sent after that number and are still on their way to the host count against
this window, so the endpoint never sends past it. With Rty set the send slot
moves back to the first unacknowledged slot and the whole window is open. When
the ACK follows every DP sent, asks for data and none is ready, the endpoint
answers NRDY. An ACK that the host sent before it saw the later DPs draws no
NRDY, because those DPs answer it. When the endpoint sends the last ready
packet of a request that asked for more, and the packet has the maximum size,
its DPH carries EOB.

Pending responses
~~~~~~~~~~~~~~~~~

An endpoint can owe the host several responses at once, because the link may
hold the transmit header crossing while DPs and ACK TPs keep arriving. Each
OUT endpoint keeps three pending responses: an acknowledgement (ACK, with or
without Rty), an NRDY and a STALL. An IN endpoint keeps an NRDY and a STALL.
They are sent in that order, and an ERDY is offered only when none of them
is pending. A DP that will be answered with NRDY also holds back the ERDY of
its endpoint, from its header until its NRDY is pending, so the NRDY always
goes first.

Two responses merge into one TP only where the later one carries everything
the host would learn from the earlier one. Every other pair is sent as two
TPs, oldest first.

==================== ==================== =====================================
Pending              Later event          Sent
==================== ==================== =====================================
ACK                  ACK                  one ACK, built when it is sent
ACK                  ACK with Rty         one ACK with Rty
ACK with Rty         ACK                  one ACK
ACK or ACK with Rty  NRDY                 the ACK, then the NRDY
ACK or ACK with Rty  STALL                the ACK, then the STALL
NRDY                 NRDY                 one NRDY
NRDY                 STALL                the NRDY, then the STALL
STALL                STALL                one STALL
NRDY                 slot or packet ready the NRDY, then the ERDY
ERDY (EP0 status)    STATUS TP            the ERDY, then the STATUS response
==================== ==================== =====================================

An acknowledgement may merge because USB 3.2 (section 8.10.2, Burst
Transactions) gives the ACK TP a cumulative meaning. Its sequence number
names the next DP the device expects, so it also acknowledges every earlier
DP, and the host resends from that number when Rty is set. The merged ACK is
built when it is sent, so it carries the newest sequence number and NumP. An
NRDY or STALL is never merged into an ACK, because it tells the host to stop
the burst or the pipe (section 8.10.1, Flow Control Conditions), and an ACK
is never dropped behind one, because the host would lose
the acknowledgement of a packet that was stored. The arrival order matches
the send order. After an NRDY or STALL waits, the later DPs of the burst have
unexpected sequence numbers and are dropped silently, so no acknowledgement
can follow it.

The control endpoint keeps its ERDY apart from its other response. When a
STATUS TP arrives while the ERDY for the status stage waits, the ERDY is sent
first and the STATUS TP is answered next. A new SETUP ends the transfer, so
it drops a pending ERDY and any other pending EP0 response.

Flow control and ERDY
~~~~~~~~~~~~~~~~~~~~~

An endpoint is flow controlled after it sends NRDY, an ACK with NumP 0 or a DP
with EOB. It sends ERDY as soon as it can move data again: an OUT endpoint when
a slot is free, an IN endpoint when a packet is ready. ERDY carries NumP from
the same rule as ACK. A stalled endpoint also sends ERDY, so the host comes
back and receives STALL.

The host may come back before ERDY, and the endpoint then decides again. An IN
endpoint leaves the flow-controlled state on an ACK with NumP above 0 that
follows every DP sent, and answers it with DPs or NRDY. An ACK with NumP 0 only
acknowledges, so after a DP with EOB the host's ACK for that DP leaves the
ERDY still to come. An OUT endpoint takes the state from its last ACK, so an
ACK with NumP above 0 ends it. An endpoint that is not flow controlled never
sends ERDY.

Isochronous endpoints
~~~~~~~~~~~~~~~~~~~~~

The host serves an isochronous endpoint once per service interval of
2^``INTERVAL`` bus intervals (``INTERVAL`` is bits 24:21 of CFG, the
descriptor's bInterval minus 1) and moves up to (``MAX_BURST`` + 1) x
(``ISO_MULT`` + 1) packets in it, at most 48. Software fills the IN ring and
drains the OUT ring as for bulk. The endpoint's partition must hold at least
(``MAX_BURST`` + 1) slots, and a service interval can move more packets than
the partition holds while the DMA keeps up.

Service intervals
^^^^^^^^^^^^^^^^^

The device counts bus intervals from the ITPs that the host sends in every
bus interval. The bus interval counter of an ITP (bits 26:13 of its
isochronous timestamp) is extended to 16 bits by a count of its wraps from
16,383 to 0. Service interval n of an endpoint covers the extended counter
values from n x 2^``INTERVAL`` to (n + 1) x 2^``INTERVAL`` - 1, and a new one
begins at the first ITP whose extended counter lies in a later service
interval than the previous ITP's. The first ITP after a reset starts a
service interval for every endpoint. An ITP that is lost only moves the start
of the next interval to the ITP that follows.

Until the first ITP after a core reset or ``brg_usb_reset`` arrives the
device has no service interval. Its isochronous endpoints then answer without
the per-interval limit below and report no missed interval. An endpoint that
is enabled in the middle of a service interval reports no miss for that
interval.

Isochronous IN
^^^^^^^^^^^^^^

An isochronous IN endpoint answers each ACK TP of the host with the packets
that are ready when each DP is built, up to the NumP asked and up to the
packets left of the service interval's limit. A DP of length 0 answers a
request that finds no packet ready or the limit reached. Every DP before the
limit is reached, the empty ones included, counts against the limit. LPF (bit
38, where bulk DPs carry EOB) is set in the last DP that the endpoint sends in
the service interval, which is a DP of length 0, the DP that reaches the
limit, or the DP after which no packet is ready. A DP that only meets the NumP
asked carries no LPF, so the host can ask again in the same interval. Before
the first ITP there is no limit, and LPF marks a DP of length 0 or the last
ready packet.

A packet is never sent again. Its slot is released once the last word of its
DP has been read from the buffer, when the DMA takes the packet's report (see
below). Rty is ignored, and the endpoint never sends NRDY, ERDY or STALL for a
request. The DP carries the endpoint's own sequence number, which advances
with every DP sent, empty ones included, and is not taken from the ACK TP.

Each service interval owes the host up to the limit of packets, oldest
first. At its end the endpoint drops the packets that it still owed and
holds: the smaller of the packets ready and the limit minus the packets sent
from the buffer in the interval. Empty DPs that answer a request with no packet
ready do not count as sent. Packets beyond that share were filled ahead and
stay for the next interval. The endpoint table computes the share at the ITP
and releases the slots through the buffer's slot port, as an acknowledgement
with the send slot moved past them, in the first cycle in which no host ACK,
endpoint command or DP start of the endpoint needs the port. Until then the
endpoint offers no DP, so a dropped packet is never sent.

A DP counts for the service interval in which the transmitter chose it. The
endpoint table steps to the new interval in the cycle after it takes the ITP
(``prot_itp_valid``), and a DP that starts (``ptx_dp_valid``) in that cycle or
earlier was chosen before the step. Such a DP counts against the limit of the
interval that ends, its packet is not owed at the end, and if it has length 0
with no packet ready it makes that interval missed. The drop at the step
removes only the packets that the ending interval still owed and held at the
step, less the one that such a DP carries. Packets filled after the step are
never dropped there, and neither are packets filled ahead of the share. The
new interval starts with no DP counted, and the first DP chosen in it takes
its LPF from the new limit. ``prot_iso_itp_race`` places the ITP at every
cycle around the choice of a DP, with the rate at Gen 1 and at Gen 2.

A service interval of an isochronous IN endpoint is missed when one of the
following holds at its end:

* a request in it found no packet ready and was answered with a DP of length
  0 (a request that found the limit reached does not count), or
* it drops at least one packet.

The buffer reports every packet that leaves an isochronous endpoint to the
DMA, in order, as sent or dropped (``epb_iso_done_*``). The slot is released
when the DMA takes the report, which it needs to write the status of the
packet's descriptor. The report of a sent packet is not offered while the
transmitter reads its DP (``ptx_rd_busy``), which lasts until the data of the
DP's last word has returned from the buffer RAM. The DMA therefore never
refills a slot that is being read, however long the transmit crossing stalls
the DPP. A flush requested by the DMA
(``dma_iso_flush``), a USB reset and a disable remove the packets without a
report, because the DMA completes their descriptors as aborted itself. The
slot of a DP that is still being read is then not offered for a fill until
the read ends, so the DP leaves whole.

Isochronous OUT
^^^^^^^^^^^^^^^

An isochronous OUT endpoint stores each good DP and takes its sequence number
as the expected one, whatever it was. It sends no TP in response. A DP with bad
status or wrong length, or one that finds no free slot, is dropped and pulses
``prot_dpp_discarded``, which counts in the DPP discarded class of the error
log with the endpoint and sequence number as the detail. A service interval
of an isochronous OUT endpoint is missed when at least one DP for the
endpoint was dropped in it.

Missed intervals
^^^^^^^^^^^^^^^^

A missed interval pulses the endpoint's bit of ``prot_iso_missed_in`` or
``prot_iso_missed_out`` four cycles after the cycle in which the ITP that
ends it is taken from the receive crossing. The registers keep the bit in
ISO_MISSED and set ``IRQ_STATUS.ISO_MISSED``, as `Interface <interface.rst>`_
gives. The same pulses go to the error log as class 25 through
``prot_iso_err``, one endpoint a cycle in the order of the ISO_MISSED bits.
The first leaves in the cycle of the pulse, and the others wait in a
register of 32 bits. The endpoint goes on serving the next interval as usual.

PING, ITP and SET_ISOCH_DELAY
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The host sends PING before it serves an isochronous endpoint whose path may be
in U1 or U2, and the device answers each PING with PING_RESPONSE as described
under received packets. An ITP is taken whatever its address: its isochronous
timestamp (bits 31:5) goes to ``prot_timestamp`` and its Bus Interval
Adjustment Control (bits 45:32) to ``prot_itp_adjust``, and
``prot_itp_valid`` pulses. The other ITP fields are not kept, and no response
is sent.

A SETUP with ``bmRequestType`` 0x00 and ``bRequest`` 0x31 (SET_ISOCH_DELAY)
stores its ``wValue`` in ``prot_iso_delay`` when the SETUP is taken. Software
still answers the request as usual, and a hot, warm or link reset sets the
value to 0.

Control endpoint
----------------

A good SETUP is stored in ``ctl_setup_data`` and announced by
``ctl_setup_valid``. It replaces any unfinished transfer: the EP0 sequence
numbers, requests and flow control are cleared, the EP0 STALL ends and the EP0
IN and EP0 OUT slots are emptied. A hot, warm or link reset empties them as
well. The data stage uses the EP0 entries of the endpoint
table with a burst of one.

A packet that the DMA is filling into the EP0 IN buffer when the slots are
emptied belongs to the replaced transfer. Once the DMA has written a word of
that packet, its commit is discarded, so the fill pointer does not move and
the next packet is written into the same slot. A commit in the cycle in which
the slots are emptied is discarded too. When the DMA drops that packet instead
(after an abort), its next write to word 0 of the slot starts a new packet,
which is kept. The same rule applies to every IN
endpoint that a hot, warm or link reset empties.

A commit that the DMA offers in the cycle in which the slots are emptied, and
holds until the buffer takes it, is discarded as well. This covers a
zero-length packet of the replaced transfer, which has no word to mark it. The
DMA stops both EP0 rings at the same SETUP and completes the descriptors of
the replaced transfer with the aborted code, as `Interface <interface.rst>`_
gives, so no data of the replaced transfer reaches the new one.

When the EP0 OUT slots are emptied, only the packet that the DMA has started
to read (a word of it has been taken and it has not been released) is kept,
because the DMA finishes that packet into its aborted descriptor and then
releases it. A data stage that the device acknowledged before software queued
a descriptor is therefore discarded by the next SETUP, and the DMA drains
only the data stage of the new transfer.

When a STATUS TP arrives the device answers STALL after ``EP0_CMD.STALL``, ACK
after ``EP0_CMD.STATUS_ACK``, and NRDY otherwise. After NRDY it sends ERDY as
soon as software gives either command. ``EP0_CMD.STALL`` also makes the data
stage answer STALL until the next SETUP.

A SETUP with ``bmRequestType`` 0x00 and ``bRequest`` 5 (SET_ADDRESS) is
decoded in hardware. Bits 6:0 of ``wValue`` become ``prot_dev_addr`` in the
cycle after the status stage ACK is sent, and that ACK still carries the old
address. At Gen 2 (``brg_rate`` 1) that ACK has TPF set. A hot, warm or link
reset (``brg_usb_reset``) sets the address to 0.

Link management
---------------

``brg_u0_from_polling`` queues Port Capability. The tPortConfiguration timer
starts when that LMP is handed to the transmit crossing and runs for 11,519
core cycles (20.03 us, the 626 ticks of the link timer at 575 MHz). A Port
Configuration LMP with bit 9 set is answered with an accepting Port
Configuration Response, stops the timer and pulses ``prot_port_config_done``.
If the timer expires, ``prot_lmp_disable`` pulses and the LTSSM is expected to
go to eSS.Disabled. Set Link Function and U2 Inactivity Timeout set
``prot_force_pm_accept`` and ``prot_u2_timeout`` until the next reset.

Crossing flush
--------------

After a warm reset, a hot reset or an entry to Polling the bridge empties the
four crossing FIFOs, and ``brg_fifo_flush`` is high meanwhile. The protocol
layer then drops its part of any packet in those FIFOs. ``az_prot_rx`` goes
back to waiting for a header, so a DPP cut by the flush is neither committed
nor answered, and it does not pulse ``prot_dpp_discarded``. ``az_prot_tx``
drops a header that the crossing has not taken, stops the DPP it is streaming
and discards the buffer reads still in flight. No new header is built until the
flush ends, so responses that fall due meanwhile are sent afterwards. The
endpoint table is not rewound. A DP dropped this way counts as sent, and the
host gets it again by an ACK with Rty.

Endpoint buffers
----------------

Each buffer is single-port SRAM of 64-bit words with SECDED (39,32) on each
32-bit half, ``BUF_BANKS`` banks of 2,048 words. A 39-bit code word holds the
data in bits 31:0, the Hamming check bits in bits 37:32 and the overall parity
in bit 38. Data bit i sits at the i-th Hamming position (from 3 to 38) that is
not a power of two. A single error is corrected and pulses
``epb_ecc_corrected``, and a double error pulses ``epb_ecc_uncorrectable``.
Every write is a whole word.

Software gives each endpoint a partition with ``RING_SIZE.PART_BASE`` and
``PART_SIZE`` in 512-byte units. Slots are 512 bytes, or 1,024 bytes when the
maximum packet size exceeds 512. An endpoint uses the largest power-of-two
number of slots, at most 16, that fits its partition, so slot arithmetic is a
mask. The length (and for IN the end-of-transfer flag) of each slot lives in a
side table of flops. Disabling an endpoint empties its slots.

The DMA stops the IN packet it was filling in the cycle in which the buffer
first sees a disable, but a word or commit that it had already offered stays
offered until the buffer takes it. The buffer takes such items without
writing the RAM or moving a pointer, and no such packet is ever committed.
The buffer's enable of the endpoint rises again only after a cycle in which
the DMA offers the endpoint nothing, so a held item is taken while the
endpoint is still disabled, however soon you set ``CFG.ENABLE`` again. The DMA aborts that packet, and its first transfer to the endpoint
after the endpoint is enabled again starts a new packet at word 0 (or commits
a zero-length one). Until that transfer, the buffer also drops the words of
the endpoint at other word indices, a commit with a length other than 0 and a
commit that was first offered while the endpoint was disabled. A release of
an OUT slot while the endpoint holds no packet is ignored.

The buffer never writes a fill word into the slot that the transmitter reads
(``ptx_rd_busy`` with the slot on ``ptx_rd_ep`` and ``ptx_rd_slot``), and drops
such a word instead. Only a word that the DMA writes after a flush or a
disable can meet that slot, because ``epb_in_space`` stays low while the fill
slot is being read. A DP in transmission at a disable or a flush therefore
leaves whole.

====== ========================= ==============================================
Buffer Pointer                   Moves when
====== ========================= ==============================================
IN     fill                      the DMA commits a slot
IN     send                      the DPH of a slot is sent, or back to the
                                 acknowledge slot on Rty
IN     acknowledge               the host acknowledges packets (isochronous:
                                 when the DP starts)
OUT    write                     the protocol layer commits a good packet
OUT    drain                     the DMA releases a slot
====== ========================= ==============================================

Protocol traffic has priority on each SRAM port: ``dib_ready`` and
``dob_ready`` are low in a cycle that the protocol layer uses the buffer. Read
data returns four cycles after the request is taken, in request order.

Ports of az_prot
----------------

========================= ======== ============================================
Signal                    Dir      Meaning
========================= ======== ============================================
``brg_u0_from_polling``   in       pulse, first U0 entry from Polling
``brg_usb_reset``         in       pulse, hot, warm or link reset
``brg_rate``              in       level, 1 at Gen 2
``brg_fifo_flush``        in       level, the crossing FIFOs are being emptied
``brh_*``, ``brd_*``      in       receive crossings, as in the microarchitecture
``bth_*``, ``btd_*``      out      transmit crossings, as in the microarchitecture
``reg_*``                 in       registers, as in the microarchitecture
``ctl_setup_*``           out      SETUP capture
``prot_dev_addr``         out      device address
``prot_ep_*_status``      out      SEQ, FLOW_CONTROLLED and STALLED per endpoint
``prot_port_config_done`` out      pulse, Port Configuration accepted
``prot_timestamp``        out      last ITP timestamp in bits 26:0
``prot_itp_adjust``       out      Bus Interval Adjustment Control of the last ITP
``prot_itp_valid``        out      pulse, an ITP was received
``prot_iso_delay``        out      wValue of the last SET_ISOCH_DELAY, in ns
``prot_lmp_disable``      out      pulse, tPortConfiguration expired
``prot_force_pm_accept``  out      level, from Set Link Function
``prot_u2_timeout``       out      level, from U2 Inactivity Timeout
``prot_pkt_pending``      out      level, the host's last TP or DPH had PP set
``prot_iso_missed_in``    out      pulse per IN endpoint, a missed service interval
``prot_iso_missed_out``   out      pulse per OUT endpoint, a missed service interval
``prot_dpp_discarded``    out      pulse, a DPP was not committed
``prot_dpp_detail``       out      endpoint and sequence number of that DP
``epb_ecc_*``             out      ECC corrected and uncorrectable, a pulse per
                                   buffer (bit 0 OUT, bit 1 IN), and a detail
                                   word for each
``dib_*``, ``dob_*``      in/out   DMA channels, as in the microarchitecture
========================= ======== ============================================

Bulk streams
------------

``az_prot_stream`` runs the stream state machine of every stream endpoint
(``CFG.STREAMS`` set on a bulk endpoint, large build only). For each of the
15 IN and 15 OUT endpoints it keeps, in flops, the state, the loaded stream,
and a pending flag and a refused flag for each of the 32 streams. The DMA
side (``az_dma_stream``) loads and unloads stream contexts on its request.
The register view, the context format and abort are specified in
`Interface <interface.rst>`_. The rules follow the bulk streams protocol of
USB 3.2 (section 8.12.1.4, Bulk Streams).

Stream IDs
~~~~~~~~~~

The stream ID is the 16-bit field in bits 79:64 of ACK, NRDY, ERDY and DPH.
Non-stream endpoints send 0 and ignore the received value. A stream endpoint
supports stream IDs 1 to 32 and two special values.

=========== ========== =================================================
Value       Name       Use
=========== ========== =================================================
1 to 32     stream     data of that stream
FFFEh       Prime      the host primes the pipe, the device answers it
FFFFh       NoStream   the host rejects the device's stream, the device
                       refuses the host's
other       --         a stream the device never has work for
=========== ========== =================================================

A host request is an ACK TP for an IN endpoint or a DP for an OUT endpoint.
For every request on a stream endpoint, the stream module decides, when
``az_prot_rx`` pops its header, whether the request is a Prime, a NoStream,
an accepted selection or a refused selection.

States
~~~~~~

============ ================================================================
State        Meaning
============ ================================================================
Disabled     the endpoint is disabled or not a stream endpoint
Prime Pipe   entered on enable, a USB reset or ``CMD.CLEAR_STALL``. No ERDY is
             sent and no stream is loaded until the host's first request
Idle         no stream moves data, and the device may start one
Start Stream the device sent ERDY for the loaded stream
Move Data    the loaded stream moves data
============ ================================================================

A stream is loaded from the moment the stream module asks the DMA to load it
until the DMA reports its unload. Only the loaded stream moves data, and at
most one stream of an endpoint is loaded.

Host requests
~~~~~~~~~~~~~

A request with stream ID s (1 to FFFDh) is accepted when s is the loaded
stream and its transfer has not ended, or when no stream is loaded, s is
pending and the endpoint is not halted. An accepted request for a stream
that is not loaded starts its load. Every other selection is refused.

============================ ============================== ==================
Request                      Response                       Next state
============================ ============================== ==================
Prime (any state but         NRDY with Prime, a DP          Idle
Disabled)                    dropped, the refused flag
                             cleared
NoStream in Start Stream     no response, a DP dropped,     Idle
                             the loaded stream marked
                             refused (see below)
NoStream in another state    no response, a DP dropped      unchanged
accepted selection of s      the bulk rules of this         Move Data
                             document, with stream ID s
accepted ACK with NumP 0     the packets acknowledged       Start Stream if
for IN stream s                                             the ERDY for s was
                                                            sent, otherwise
                                                            Idle
refused selection            NRDY with NoStream, a DP       Idle from Prime
                             dropped, an ACK opening no     Pipe, otherwise
                             request                        unchanged
============================ ============================== ==================

Inside an accepted request the ordinary bulk rules hold: sequence numbers,
NumP, bursts, Rty, EOB and the pending-response table. Sequence numbers
belong to the endpoint and run on across streams. Every ACK, NRDY, ERDY and
DPH of the loaded stream carries its ID. When the bulk rules flow-control the
endpoint in Move Data (an NRDY for no packet ready or no free slot, an ACK
with NumP 0 that the device sends or receives, or a DP with EOB), the state
becomes Idle and the stream stays loaded. A stall answers every
request with STALL, whatever its stream ID, and leaves the stream state as
it is.

An ACK with NumP 0 from the host only acknowledges packets, as on an endpoint
without streams, and never leaves the stream in Move Data. After a DP with EOB
the ERDY of the stream is therefore still to come. An ACK that the host held
back may reach the device after the ERDY, and the stream then stays in Start
Stream, so a NoStream that follows refuses it. The receiver gives NumP
(``prx_in_nump``) a cycle after the request, so an endpoint passes through
Move Data for exactly one cycle on such an ACK. No ERDY is offered in that
cycle.

Two NRDYs that wait together merge as before. The merged NRDY carries Prime
if either answered a Prime, otherwise NoStream if either refused a
selection, otherwise the loaded stream's ID.

Device-initiated selection
~~~~~~~~~~~~~~~~~~~~~~~~~~

In Idle the device starts a stream by itself:

* When a stream is loaded, is not refused, and its transfer has not ended,
  ERDY with its ID is offered once the stream can move data (IN: a packet of
  it is in the buffer, OUT: a slot is free) and the endpoint's pending
  responses allow an ERDY (see `Pending responses`_). The state becomes
  Start Stream when the ERDY is sent.
* When no stream is loaded, the next pending stream that is not refused, in
  round-robin order after the stream last loaded, is loaded. One chooser
  offers the endpoints their next stream in turn, one endpoint a cycle, so
  the load starts within 34 cycles of the endpoint entering Idle with such a
  stream, unless a host request or an abort for the endpoint arrives first.
  Its ERDY follows by the rule above.

Refused streams
~~~~~~~~~~~~~~~

A NoStream answer to the ERDY of stream s (NoStream in Start Stream) marks s
refused and returns the endpoint to Idle. A refused stream stays pending, but
the device does not offer it again until a Prime, a doorbell for s, a host
request that names s, or an abort of s or of the endpoint. Any other pending
stream can be selected meanwhile, by the device or by the host.

A refused OUT stream ends as after a short packet. No further DP of it is
accepted, the DMA drains its packets from the OUT buffer into its ring, and
the stream is unloaded, so the next eligible stream is loaded. A descriptor
that the stream left partly written completes with code 8 at the unload (see
`DMA <dma.rst>`_), and the next load of the stream goes on with the
descriptor after it.

A refused IN stream ends as well, when the DMA can rewind its ring
(``dst_in_rewind_ok``, see `DMA <dma.rst>`_, Bulk streams). Its transfer is
marked ended, ``str_in_rewind`` tells the DMA to stop the ring without writing
the status of the descriptors not acknowledged, and two cycles later
``str_in_drop`` empties the endpoint's IN slots. The endpoint table then returns its send sequence
number to the acknowledged one, so the sequence numbers seen by the host run
on. The stream unloads as soon as the slots are empty, and the DMA writes the
restart point into its context (see `Interface <interface.rst>`_, Refused IN
streams). When the DMA cannot rewind, the refused IN stream stays loaded and
refused with its packets in the buffer, and it keeps the endpoint until the
host selects it, or until a Prime, a doorbell for it or an abort.

In Start Stream a request for the loaded stream is accepted and leads to
Move Data. No ERDY is sent in Prime Pipe, Start Stream or Move Data. The
stream module takes the transmitter's events a cycle late, so a host request
decided in the cycle in which the ERDY is sent, or in the next, is decided as
in Idle. The host sent such a request before it saw the ERDY.

End of a transfer
~~~~~~~~~~~~~~~~~

An IN transfer ends with the packet that has the end-of-transfer flag of its
buffer slot (the short or zero-length packet of a descriptor with ``EOT``).
After its DP is sent the stream sends no other packet. Host ACKs for the
stream are still taken by the bulk rules, so a retry resends the packet and an
ACK that asks for more is answered NRDY with the stream ID. Once the host has
acknowledged every packet of the stream, the state becomes Idle (if it was
not) and the stream is unloaded.

An OUT transfer ends with a good short or zero-length DP of the loaded
stream, or when the DMA reports (``dst_out_transfer_end``) that the
descriptor with ``EOT`` of the stream has been filled, so that a transfer of
whole packets ends with its last packet. The short packet is acknowledged as
usual. In either case the state becomes Idle, and from then on every
selection of that stream is refused until it is unloaded. The unload starts
once the DMA has drained the stream's packets from the OUT buffer and no DP
accepted for the stream is still in reception. A DP is in reception from the
request that accepts it to its end event, to a USB reset or a disable of the
endpoint, or to the next host request when the receiver drops the packet in a
flush. Its packet, if good, is drained into
the stream's ring before the unload, or released unwritten after an abort,
so it never reaches the next stream's ring.

When the unload completes the stream stops being pending if its ring is empty
and no doorbell for it came since the unload began. A stream whose ring holds
another transfer stays pending and is loaded again in its round-robin turn.

Requests that meet
~~~~~~~~~~~~~~~~~~

============================================== ===============================================
Case                                           Outcome
============================================== ===============================================
doorbell for stream t during Move Data of s    t becomes pending, s goes on, and t is loaded
                                               after s is unloaded, in round-robin order
doorbell for the loaded stream                 its producer index takes the new value, and the
                                               stream stays pending after its unload
host selects t while ERDY for s waits          NRDY with NoStream, then the ERDY for s
host selects t after ERDY for s was sent       NRDY with NoStream, the state stays Start Stream
host selects s while ERDY for s waits          accepted, Move Data, the ERDY is not sent
host selects t while nothing is loaded and     t is accepted and loaded, and the round-robin
another stream is pending                      turn is not consumed
ACK with NumP 0 for IN stream s after the      the packets are acknowledged, the state stays
ERDY for s was sent                            Start Stream, and NoStream then refuses s
Prime while ERDY for s waits or was sent       NRDY with Prime, Idle, then ERDY for s again
                                               once s can move data
NoStream for OUT stream s, t also pending      s is drained and unloaded, stays pending and
                                               refused, and t is loaded and offered
NoStream for IN stream s, t also pending       s is rewound and unloaded, stays pending and
                                               refused, and t is loaded and offered. If the
                                               DMA cannot rewind s, s stays loaded and
                                               refused until the host, a doorbell for s, a
                                               Prime or an abort
abort of OUT stream s with a DP of s in        the unload waits for the end of the DP, whose
reception                                      packet is released unwritten
abort of s during Move Data                    s is unloaded (see Interface), the state becomes
                                               Idle, and requests for s are refused
abort of IN stream s after its transfer ended  the IN slots of s are flushed and the sequence
and before its unload                          number returns to 0, as during Move Data,
                                               because the DMA still aborts the held
                                               descriptors of s
abort of the endpoint during a load or unload  the context access finishes first, then the
                                               stream is unloaded and nothing is pending
USB reset                                      every stream endpoint is aborted and enters
                                               Prime Pipe
============================================== ===============================================

Stream contexts in the DMA
~~~~~~~~~~~~~~~~~~~~~~~~~~

``az_dma_stream`` sits beside the descriptor engine. For each stream ring it
keeps the step of the load and unload, the stream index, and bits 31:4 of the
ring base and the ring size read from the context. With bits 63:32 of
``RING_BASE`` they replace the register values that the descriptor engine
sees for that endpoint. Context reads share the descriptor
fetch port and write-backs share the status write port, each ahead of the
descriptor engine's traffic, with one context read and one write-back in
flight at a time. In every step but a loaded stream, a stream ring is held in
the descriptor engine, which then neither fetches nor hands out its
descriptors and gives up its channel at the next packet boundary. A loaded IN
stream ring takes no descriptor after the one with ``EOT``, while that
descriptor itself can still be handed back and fetched again (see `DMA
<dma.rst>`_, Bulk streams).

When a load completes, the ring's producer, dequeue and consumer indices are
loaded from the context, the producer from a doorbell that arrived during
the read if there was one. When an unload completes, the producer index is
set to the consumer index, so an abort or a disable of an endpoint with no
stream loaded finds an empty ring, and the place that the IN and OUT engines
keep for a parked descriptor of the endpoint is dropped, because it belongs
to the stream just unloaded.

An OUT stream transfer also ends at its descriptor with ``EOT``. The OUT
channel finishes the completions of one ring before it takes another, so
``az_dma_stream`` counts the descriptors taken and not yet completed, notes
the place of the one with ``EOT`` among them, and drops the note when that
descriptor is parked. When the descriptor completes with success (it is
full), ``dst_out_transfer_end`` is pulsed for the endpoint. The ring is not
stopped there, so packets that the protocol layer accepted before the end
was found are written into the next descriptors of the stream.

After an abort that applies to a loaded OUT stream ring (``CMD.ABORT`` for
the stream or the endpoint, a hot or warm reset, or a link down), the ring is
held and its packets in the OUT buffer are released unread, one at a time,
through the buffer port when the OUT engine leaves it free. The release stops
when the stream is unloaded.

The two modules exchange the following signals (a slice per endpoint):

======================== ======= ============================================================
Signal                   Width   Meaning
======================== ======= ============================================================
``str_*_load``           1       the stream in ``str_*_stream`` is wanted loaded, and a fall
                                 asks for the unload
``str_*_stream``         5       stream index (stream ID minus 1)
``dst_*_unload``         1       pulse when the stream is unloaded or its load failed
``dst_*_empty``          1       the ring was empty at the unload (with the pulse)
``dst_ep_*_end``         1       pulse to the registers when a context write-back completes
``dst_out_transfer_end`` 1       pulse when the loaded OUT stream's descriptor with ``EOT``
                                 completes full
======================== ======= ============================================================

The stream module drops ``str_*_load`` once the transfer has ended and the
endpoint's buffer holds no packet of it, or at once after an abort of an IN
stream, whose packets are flushed.

A switch costs a context read, a descriptor fetch and the first data read
before the new stream's first IN packet is in the buffer, and a context
write-back after the last one. With an AXI memory of 300 ns latency and
random back-pressure the first packet followed the load request by 1,100 ns
on average and by 1,465 ns at worst over 40 loads, and an unload took at most
626 ns (``stream_dma_random`` in ``make test``).

Verification of bulk streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbenches in ``dv/unit/stream`` take their expected values from models
written from this document and from `Interface <interface.rst>`_. Their tests
are listed in ``tests.list``, and the checkers ``az_prot_stream_sva`` and
``az_dma_stream_sva`` are bound in every run.

``tb_stream_prot`` drives ``az_prot_stream`` for three IN and three OUT
endpoints (the third of each without streams) from an environment that plays
the host, the endpoint table, the buffers and the DMA. A model of every
endpoint follows the rules above and is compared with the verdicts, states,
loaded streams, ERDY requests, stream IDs and flushes in every cycle.

``tb_stream_regs`` checks the stream fields of ``az_apb_regs``, and
``tb_stream_layer`` runs the whole protocol layer with streams and checks
the headers it sends in a directed sequence. ``tb_stream_dma`` runs ``az_dma`` with streams against an AXI memory with
300 ns latency and random back-pressure, and checks each packet, every
descriptor status and every context access against a software model of the
contexts and rings.

========================== =================================================================
Test                       Checks
========================== =================================================================
stream_prot_directed       Prime, device selection with ERDY, refusal during Move Data,
                           end of an OUT transfer and unload, NoStream before any data with
                           the unload and a doorbell after it, NoStream with another
                           stream pending that is then offered, the end of a transfer of
                           whole packets at the DMA's report, NoStream for an OUT stream
                           that has received packets with its unload and the next stream
                           offered, abort of an OUT stream with an accepted DP in reception
                           whose unload waits for the DP, abort of the loaded IN stream
                           with its flush, abort of a stream not loaded and of the
                           endpoint, USB reset
stream_prot_in_refusal     NoStream for an IN stream with a packet in the buffer: the
                           rewind request, the drop of its slots two cycles later, the
                           unload and the next stream offered while the refused one stays
                           pending and refused. Then NoStream for a stream that the DMA
                           cannot rewind, which stays loaded with its packet
stream_prot_in_ack_empty   ACKs with NumP 0 for an IN stream: after a DP with EOB in Idle,
                           with the ERDY for the next packet offered, and held back until
                           after the next ERDY, where the stream stays in Start Stream and a
                           NoStream then refuses it and the next stream is offered, and in
                           Move Data with a packet waiting, which returns to Idle and ERDY
stream_prot_random         20,000 cycles of random requests (every special and out-of-range
                           stream ID, ACKs with NumP 0), doorbells, aborts, stalls, halts,
                           resets, enables, transmit and buffer events, unload and transfer
                           end reports, NoStream answers to ERDYs, a last phase with few
                           doorbells, with a minimum count of every kind of outcome, with
                           two seeds
stream_dma_in              one transfer per load for three streams in turns, the stop after
                           ``EOT``, a transfer across the index wrap ending in a zero-length
                           packet, a doorbell during the load, a doorbell for another stream
stream_dma_out             short packets ending transfers of two streams in turns, with a
                           parked descriptor at each unload
stream_dma_abort           abort of the loaded stream in mid-transfer (halt, statuses and
                           the written consumer index), aborts that must not halt, reuse
stream_dma_error           context read error: halt cause, error count and detail, no
                           stream end, recovery after ``CMD.CLEAR_HALT``
stream_dma_out_eot         OUT transfers of whole packets on two streams in turns, each
                           ending at its descriptor with ``EOT`` with one transfer end
                           report and the next transfer's descriptor left queued, the
                           same on two endpoints at once with descriptors with ``EOT``
                           parked between packets, no report for a short transfer,
                           abort of a stream with packets
                           waiting for descriptors and of one in the middle of a
                           descriptor with the buffer port stalled, the packets
                           discarded and nothing written after ``CMD.CLEAR_HALT``
stream_dma_out_cut         an OUT load that ends inside a descriptor (code 8 with the bytes
                           written, CONSUMER past it), another stream in between, and the
                           next load of the stream going on with the next descriptor
stream_dma_out_past_eot    packets past the descriptor with ``EOT`` written from the start
                           of the next descriptor, one transfer end report, code 8 for that
                           descriptor at the unload, and the next transfer in the one after
stream_dma_out_abort_write an abort at every cycle from 30 cycles before an OUT packet
                           arrives to past the end of its write, with the packet inside
                           one descriptor and running past its end. The packet is written
                           whole, not at all or up to the descriptor's end, and nothing of
                           the next descriptor is written
stream_dma_in_rewind       refused IN streams with 512-byte packets: a descriptor refused
                           after three of its packets were acknowledged (context CONSUMER
                           at it, OFFSET at the fourth packet, no status, the rest sent
                           after the next load and a status of all its bytes), a refusal
                           in the second descriptor after the first was acknowledged and
                           written, a transfer wholly in the buffer whose held statuses
                           are forgotten, and six 80-byte descriptors and a seventh in one
                           packet, refused before any acknowledgement (context at the
                           first, no status written) and again after one (context at the
                           seventh with OFFSET 32, six statuses written), with another
                           stream of the endpoint served in between
stream_dma_in_held_limit   the limit of nine waiting descriptors, with 512-byte packets.
                           Five descriptors that each end a packet are refused before any
                           acknowledgement (the context restarts at the first) and after
                           two (at the third), with another stream served in between.
                           Eleven 500-byte descriptors are refused before any
                           acknowledgement and restart at the first with no status
                           written. With 16 slots, thirteen descriptors stop at nine with
                           the ninth packet partly filled, that packet is set aside while
                           endpoint 2 is served, and no status is written before the host
                           acknowledges.
                           The same ring refused while its packet is set aside restarts
                           at the first descriptor and sends every packet again. A
                           63-byte descriptor without ``EOT`` after a held one gives
                           ``HALT_CAUSE`` 2, code 6 for it and code 3 for the held one
stream_dma_in_rewind_sweep a refusal in each cycle from four before to four after an
                           acknowledgement, a completion and a status write of the stream,
                           each followed by checks of the context, the statuses and the
                           packets sent after the next load
stream_dma_in_abort_held   an abort of a stream in each cycle from two before the
                           held-status writer chooses its acknowledged descriptor to two
                           after that status write, each followed by checks of the halt,
                           the context, the statuses (success or aborted for the chosen
                           one, aborted for the others) and the next transfer of the
                           stream
stream_dma_in_hand_back    a started stream IN descriptor handed back while endpoint 2 is
                           served, then resumed, with a descriptor handed back twice, a
                           single 16,384-byte descriptor with ``EOT`` and a hand-back before
                           a zero-length packet, each completing once with its whole length.
                           ``_rewind`` compares CONSUMER, OFFSET and the statuses of a
                           refusal with and without the hand-back, ``_abort`` checks the
                           status order when HALTED shows and sweeps the abort from three
                           cycles before the hand-back to three after, ``_random`` runs two
                           endpoints of four slots each, and ``_eot`` and ``_eot_error``
                           hand back the descriptor with ``EOT`` and resume, refuse or abort
                           it or fail its fetch again, after which no descriptor of the next
                           transfer is taken in the same load. ``_clear_early_gap0`` to
                           ``_gap4`` abort a ring with a descriptor handed back behind held
                           completions and write ``CMD.CLEAR_HALT`` 0, 1, 2 or 4 cycles
                           later, which is ignored until the aborted status is written, and
                           ``_abort_rewind_*`` ask for a rewind 1, 3 or 6 cycles after
                           such an abort, which is refused, so the aborted statuses are
                           written. ``stream_dma_in_abort_rewind`` asks for a rewind 0 to 20
                           cycles after an abort with no descriptor handed back, and checks
                           the same
stream_dma_in_error_*      a data read error behind two held completions, which are
                           written with code 3 and length 0 before code 5 and
                           ``HALT_CAUSE`` 1. A refusal (``_rewind``) is then not allowed
                           to rewind, and ``_unload`` unloads without one. Both check the
                           context and CONSUMER, and that the next stream of the endpoint
                           writes its own length. Both failed before the held queue was
                           emptied at such an error
stream_dma_in_skip_*       the OFFSET of a load that no descriptor took: dropped at the
                           unload and at a disable (``_unload``, ``_abort``), and kept
                           through an abort while the stream stays loaded
                           (``_abort_loaded``)
stream_dma_in_limit_random 80 transfers on random streams of each of two IN endpoints at
                           once, of one to twelve descriptors, those without ``EOT``
                           mostly a little above an eighth of a packet, with 16 slots per
                           endpoint and a host that stops acknowledging one endpoint for
                           up to 3,000 cycles now and then. Every packet and status is
                           checked, and the test fails unless a ring reached its limit
                           and a packet was set aside at it
stream_dma_random          40 IN and 40 OUT transfers on random streams of two endpoints at
                           once, of random sizes, with doorbells during loads, about a
                           third of the OUT transfers whole packets up to ``EOT`` and some
                           OUT loads ended inside a descriptor, with two seeds
stream_regs_large,         STREAM_END_IN and STREAM_END_OUT with EP_DONE, a stream end in
stream_regs_small          the cycle of its clear, STATUS stream fields, CFG.STREAMS and the
                           stream ID of CMD in either build
stream_layer               ``az_prot`` with streams: NRDY with Prime and NoStream, ERDY, ACK
                           and DPH with the stream ID, a refused DP discarded, the end of an
                           OUT and an IN transfer, a NoStream answer to ERDY followed by the
                           ERDY of the next stream, an OUT transfer of whole packets ended
                           by the DMA's report, no ERDY for the refused stream until its
                           doorbell, abort, NoStream to the ERDY of an IN stream with a DP
                           sent and not acknowledged, after which the next stream's first
                           DP carries that DP's sequence number, and stream ID 0 on an
                           endpoint without streams
========================== =================================================================

Each testbench was seen to fail on deliberate faults of a copy of the design
(a round-robin off by one, a halted endpoint that accepts a selection, a
refusal NRDY marked as Prime, a missing stop after ``EOT``, a parked place
kept across streams, a doorbell during the load ignored, stream IDs left out
of the headers, and refusals taken as accepted requests). At the top level,
``streams_bulk_large`` (``make test``) runs Prime in both directions, device
and host selection, a refused stream, a NoStream rejection, two IN streams
served in turn and the abort of an OUT stream that is not loaded, with the
payloads checked end to end. ``tb_prot`` runs the protocol layer with
streams built but not enabled.

``stream_prot_directed``, ``stream_layer`` and ``stream_dma_out_eot`` were
also run against the stream modules as they were before the end of OUT
transfers at ``EOT``, the refused-stream rules and the discard after an abort
(with the new port tied to 0), and all three failed: the refused stream
stayed loaded, no transfer end was reported, and the aborted stream's packets
stayed in the buffer or reached its ring.

The tests of this release's stream fixes were run against copies of the
modules before each fix and failed there. ``stream_prot_directed`` failed on
the refused OUT stream that stayed loaded, and on a copy with only that fix,
on the stream unloaded before its accepted DP had reached the buffer.
``stream_dma_out_cut``, ``stream_dma_out_past_eot`` and ``stream_dma_random``
failed on the cut descriptor left without a status, which the next load
wrote again from its start. ``stream_dma_out_abort_write`` failed on the
aborted descriptor that held the first packet and part of the second.
``stream_dma_in_rewind`` failed with 13 errors on the DMA before the rewind
(its new ports tied off, the rewind always allowed): the contexts were
written back past the refused descriptors with OFFSET 0, their statuses were
written before the host had acknowledged them, and the next loads sent
nothing. ``stream_dma_in_held_limit`` and ``stream_dma_in_rewind_sweep``
failed on a copy of the DMA with no limit of waiting descriptors and no
ordered rewind. In the first, a completion that found the held queue full
wrote the oldest status early and no rewind was allowed. In the second,
refusals next to an acknowledgement or a status write were not allowed, so
the stream stayed loaded, or left the acknowledged descriptor without its
status, and a refusal four cycles before an acknowledgement sent an
acknowledged packet again. On a copy that held four completions and let the
packet being filled take a fifth descriptor, ``stream_dma_in_rewind`` failed
on the six descriptors in one packet (rewind refused, statuses written
early), and ``stream_dma_in_held_limit`` on the descriptors that end inside
packets. ``stream_dma_in_limit_random`` counts packets set aside at the
limit from a channel signal that such a copy lacks, so it was not run there.
``stream_dma_in_abort_held`` failed on the DMA before the voided release,
at its first aimed abort (in the cycle of the writer's choice): the held
count wrapped from 0 to 15, the checker reported more than nine held
completions, and the next transfer of the stream sent no packet.

Two SymbiYosys proofs (``make formal``) cover the stream modules at small
sizes. ``prot_stream.sby`` (PDR, streams 1 to 4 and the special IDs, one IN
and one OUT endpoint, which share the chooser) proves for both endpoints that
the device loads one of its eligible streams within 34 cycles when no host
request or abort for the endpoint arrives, that it never loads a stream that
is not pending or that the host refused, that ERDY is offered only for a
loaded stream in Idle whose transfer has not ended and that the host has not
refused, and that the DMA is asked for the loaded stream alone. For the OUT
endpoint it also proves that a NoStream answer to its ERDY ends the loaded
stream, and that the stream stays with the DMA while a DP accepted for it is
in reception. A bound of 30 cycles fails. ``dma_stream.sby`` (k-induction, two IN and two OUT endpoints)
proves that a ring is in its read step exactly while the read port serves it
and in its write step exactly while the write port serves it, so no two rings'
contexts share a port access, that a ring keeps the stream it was asked to
load until it is empty again, that every context read and write-back
addresses that stream's entry (array bases below 16 MB), and that an OUT ring
writes its context back only after the completion of a cut descriptor that it
asked for is done. With this release's assertions the first proof took 146 s
of processor time and the second 10 s, as the proof tool reports them (``make
formal``). The bound checkers ``az_prot_stream_sva`` and ``az_dma_stream_sva``
hold the same properties as concurrent assertions in every simulation.

Verification
------------

The unit testbench in ``dv/unit/prot`` drives the receive crossings from a
host model, takes the transmit crossings with random backpressure, and models
the DMA on ``dib`` and ``dob``. Its tests are listed in ``tests.list``. The
host model moves the heads of its receive queues with nonblocking writes.
When it popped them at the clock edge instead, the outcome depended on the
order in which the simulator ran the processes of that edge, and the
random-start run ``prot_control_random`` lost every header.

============== ===============================================================
Test           Checks
============== ===============================================================
control        control read, status NRDY and ERDY, SET_ADDRESS with TPF,
               address filter, STALL and its end by SETUP, PING
bulk_out       burst of 16 with a CRC-32 error on the third packet while later
               packets are in flight, in-order payloads, NumP 0 and ERDY
bulk_in        burst of 4, Rty, NRDY, ERDY, EOB on the last ready packet
ecc            single and double errors in both buffers
ecc_triple     three errors whose syndrome names no bit poison the DPP
ep_stall       RESET_SEQ, STALL and CLEAR_STALL on an OUT endpoint
lmp            Port Capability, Port Configuration exchange, tPortConfiguration
bulk_in_eob    ERDY after EOB when the host acknowledges with NumP 0 first,
               repeated requests before ERDY, ACKs sent before the host saw
               every DP of a burst
nump16         16 KB partition of 1,024-byte slots, NumP 16 with every slot
               free, NumP 0 after sixteen packets, ERDY for the first free slot
out_resume     a DP accepted before ERDY ends flow control without an ERDY
flush          DPP cut in either crossing, header held back during the flush
stale_ep0      a packet half written when a new SETUP arrives is discarded, a
               commit in the cycle of the SETUP is discarded, and so is a
               zero-length commit held through it
pending        every OUT and IN pair of the pending-response table, with the
               header crossing held so that responses wait
pending_ctl    an ERDY waiting for the status stage goes out before the answer
               to a STATUS TP that arrives meanwhile
out_disable    a DP cut by a disable and an enable on either half of a buffer
               word is neither stored nor answered and counts once as
               discarded, and the next DP fills the first slot
nrdy_erdy      a slot freed while a DP bound for NRDY arrives gives the NRDY
               first and the ERDY after it
iso            isochronous IN with LPF, a zero-length DP, Rty ignored;
               isochronous OUT without responses and a bad DP reported; ITP
               fields, PING and SET_ISOCH_DELAY
iso_interval   service intervals of 1, 4 and 2^14 bus intervals from ITPs, the
               limit of (MAX_BURST + 1) x (ISO_MULT + 1) DPs with LPF on the last, a
               request past the limit, each kind of missed interval on IN and
               OUT, the counter wrap and no miss before the first ITP; the drop
               of an unasked packet and of the share a partly served interval
               owed, packets filled ahead kept, the report of every packet that
               leaves, and the error events of two endpoints at one ITP
ping           PINGs back to back while the header crossing is held, one
               PING_RESPONSE each
ep_range       ACK TPs and DPs for endpoint numbers above ``IN_EPS`` and
               ``OUT_EPS`` on a four-endpoint build get no response, nothing
               is written, and the build's own endpoints still answer
pkt_pending    PP set and cleared by SETUP, ACK, STATUS, PING and DPs, ignored in
               ITPs, LMPs and headers for another address, cleared by a reset
               and a flush
dph_type       transfer type of control, bulk, interrupt and isochronous DPHs at
               Gen 2, and 0 at Gen 1
in_retry_race  a bulk IN ACK with Rty swept over 60 arrival times against the
               DPs of a burst, each DP carrying its own sequence number's data
ep0_out_flush  a control write data stage acknowledged before a new SETUP or a
               USB reset is discarded and the new one drains whole, and a
               packet being drained at the SETUP stays until its release
iso_slot_read  an isochronous slot whose DPP stalls in the crossing is neither
               reported nor refilled until its last word is read, and the DP
               arrives whole
iso_fill_race  a DMA that offers a word in the cycle an isochronous slot frees
               refills the slot only after the last read of its DP has returned
iso_flush_read a DMA flush while a DPP stalls in the crossing leaves the slot
               being read unfilled until the DP's last word has returned, and
               the DP arrives whole
disable_fill   words of a bulk IN packet filled after the disable and its
               commit are dropped, and the next packet is sent whole
disable_read   a bulk IN endpoint disabled while its DPP stalls in the crossing,
               with words and a commit from the DMA after the disable and an
               enable before the DP ends: the DP arrives whole, no fill word
               reaches its slot before its last read has returned, and a
               zero-length packet and a fresh one committed after the enable
               are both sent
reenable       word 0 of a packet held by the DMA while the transmitter reads
               another endpoint's DP, with ``CFG.ENABLE`` low for 1 to 12
               cycles around it and the transmit crossing stalled or ready:
               the word is never stored, and the packet filled next and the
               DP being read both arrive whole
============== ===============================================================

