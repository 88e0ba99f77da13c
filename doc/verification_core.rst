Protocol and DMA verification
=============================

These tests check ``az_usb3_dev`` from the host's protocol layer down to the
bytes in system memory. A host protocol engine runs control and bulk
transfers over the host partner of the top-level testbench, at Gen 1 and at
Gen 2, an AXI memory model answers the DMA, and a software model programs the
controller over APB the way a driver would. Every payload byte is checked end to end by a
scoreboard. The tests and models are written from `Interface <interface.rst>`_,
`Protocol layer and endpoint buffers <protocol.rst>`_ and `DMA <dma.rst>`_ and from the top's ports only.

Models
------

================== ================================= ==============================================
Model              File                              Role
================== ================================= ==============================================
Packet classes     ``dv/tb/core/core_pkg.sv``        header fields, TP and DP builders, CRC-32,
                                                     packet queues, scoreboard
Host engine        ``dv/tb/core/core_host_pkg.sv``   control transfers, bulk IN and OUT, retry,
                                                     NRDY, ERDY, EOB, fault injection
Packet layer       ``dv/tb/core/tb_core_link.sv``    frames packets into the partner's link queue,
                                                     decodes the received stream into packets
AXI memory         ``dv/tb/core/tb_axi_mem.sv``      sparse memory with latency, backpressure,
                                                     error ranges and master protocol checks
Software model     ``dv/tb/core/tb_core_sw.sv``      registers, rings, doorbells, interrupts,
                                                     SETUP reads
================== ================================= ==============================================

The packet layer leaves link sequence numbers, credits and LGOOD to the link
partner. It sends a header only while the partner holds a credit and fewer
than four headers are unacknowledged, and it writes the header, its DPP and the
CRCs into the partner's link queue in one step, so a DPP always follows its
DPH. On receive it runs its own 8b/10b decoder and descrambler beside the
partner's, keeps headers with a good CRC-16 and the expected link sequence
number, and pairs each DPH with the DPP that follows it. The LMP exchange is
run by the partner itself, and the tests wait for its Port Configuration
Response.

The host engine follows the USB 3.2 specification, chapter 8. An OUT burst
keeps at most NumP packets beyond the last acknowledged one, resends from the
sequence number of an ACK with Rty, and waits for ERDY after NRDY or an ACK
with NumP 0. An IN transfer asks for a burst of packets, acknowledges each
good DP, asks again with Rty for a damaged one, waits for ERDY after NRDY or a
DP with EOB, and ends at a short packet. A control transfer checks that SETUP
is answered with sequence 1 and NumP 1 and that the status-stage ACK carries
the old device address.

The engine matches every TP and DP to its pipe by endpoint number and
direction, and EP0 uses direction 0 for both data stages. With
``shared_port`` set, one task per pipe can run at once: a packet for another
pipe that is busy waits in that pipe's queue, and a packet for an idle pipe is
an error unless it is an ERDY that the pipe owes. While an OUT burst is flow
controlled the engine keeps taking responses, because every DP still in
flight draws its own NRDY or ACK, and an ACK with NumP above 0 ends the flow
control. A pipe owes an ERDY
after NRDY, an ACK with NumP 0 or a DP with EOB, until the ERDY arrives or, for
an OUT pipe, an ACK with NumP above 0 ends the flow-controlled state. An OUT
transfer that ends with NumP 0 leaves its ERDY owed, and the device may send it
while the host serves another pipe. The engine takes such an ERDY aside and
reports an error only when the pipe owed none. At the end of every test the
engine waits up to 20,000 core cycles for the ERDYs still owed, and a missing
one is an error.

The AXI memory returns read data and write responses in order, no earlier than
``latency_ns`` (300 ns) after the address or the last write beat. Each ready
and each response valid is drawn per cycle with ``ready_percent`` and
``valid_percent``. While ``hold_writes`` is set, AWREADY and WREADY stay low,
so a test can let the endpoint buffer fill. While ``hold_responses`` is set, no new
write response is given, and those that fall due meanwhile follow back to back
once it is cleared. An address range can be set to answer SLVERR. The memory
reports an error when a burst is not INCR of 8-byte beats, has more than 32
beats or crosses 4 KB, when more than four bursts are outstanding in either
direction, when a valid drops or its payload changes before ready, when write
data comes before its address, when WLAST is misplaced, when a strobe is set
below the start address, and when a byte outside a registered buffer or
descriptor status word is written.

The scoreboard of each stream takes the bytes at their source (the host for
OUT, the descriptor buffers for IN) and compares the bytes at the sink in
order. A byte that differs, an extra byte and a byte that never arrives are
each an error.

Tests
-----

Every test brings the link to U0 at Gen 1, waits for the Port Configuration
exchange, checks ``ID``, ``HWCFG`` and the ``U0_ENTRY`` and ``PORT_CONFIG``
interrupts, and sets up the EP0 rings. It then runs as below, at both builds,
with timers scaled by 2^6. Buffers start at odd byte addresses.

====================== ============================================================== ==========
Test                   Checks                                                         Finding
====================== ============================================================== ==========
``get_descriptor``     GET_DESCRIPTOR of 18 and 600 bytes: SETUP capture and tag       --
                       read, IN data stage from the EP0 IN ring, descriptor status,
                       ``EP_IRQ_IN``, NRDY and ERDY on the status stage
``set_address``        ``DEV_ADDR`` stays 0 until the status stage, the status ACK     --
                       carries the old address and no TPF at Gen 1, then a transfer
                       at the new address
``control_out``        100-byte control write through the EP0 OUT ring, short-packet   --
                       completion code, then a control read
``bulk_out``           6,000 bytes on EP1 OUT, bursts of 8, three descriptors          --
``bulk_in``            6,500 bytes on EP1 IN from three descriptors, the last with     --
                       EOT
``axi_backpressure``   bulk OUT and IN with 30 % ready and 50 % response valid          11
``review_erdy``        OUT with starved descriptors until NumP 0 or NRDY, then ERDY;   4
                       IN with data arriving in pieces, NRDY, EOB and ERDY
``review_seq``         OUT burst of 16 with a CRC-32 error on the third packet, one     5
                       CRC-32 error counted, data in order
``review_slots``       16 KB partition of 1,024-byte slots and burst 16 with no         12
                       descriptor queued: a CRC-32 error on the first packet draws
                       ACK with Rty and NumP 16, every later ACK carries exactly
                       the free slots until sixteen packets are stored, the ACK
                       with NumP 0 leaves ``FLOW_CONTROLLED`` set, and ERDY with
                       NumP 1 to 16 follows the first drained slot
``late_setup``         a doorbell and EP0_CMD with the tag of a replaced SETUP are      --
                       ignored, the new request is answered from the same slot
``setup_rules``        a SETUP with a CRC-32 error to a disabled EP0 draws ACK with     --
                       Rty and sequence 0, its resend ACK with sequence 1 and
                       NumP 1, and only the good one is captured and answered
``setup_during_fill``  a second SETUP while the first request's data stage is in      stale EP0
                       progress: one 512-byte packet waits in the buffer, the next      IN data
                       descriptor of 1,400 bytes fills from reads of 3 us and two
                       more are queued. Software queues the new data stage at once
                       with the new tag and aborts nothing: the host gets the
                       second request's 40 bytes only, the descriptor in progress
                       completes aborted with at most its length, the two queued
                       ones aborted with length 0 and no interrupt, the ring never
                       halts, and CONSUMER passes all five
``in_channel_release`` EP1 IN holds 300 bytes of a packet with no further             DMA
                       descriptor while EP2 IN completes three transfers, then        channel
                       EP1's next descriptor completes its packet
``pending_responses``  with the device's credits held back behind eight PINGs:        pending
                       twelve good DPs draw ACKs with rising sequence numbers and     responses
                       fewer than twelve of them, a good DP and a damaged one draw
                       one ACK with Rty and no plain ACK naming the damaged packet,
                       a stored DP and one with no free slot draw the ACK before
                       one NRDY, the drained slot draws ERDY, and a stall between
                       two DPs draws the ACK before the STALL
``error_log``          a malformed IN descriptor and two OUT buffer writes answered   error log
                       with SLVERR: counts of the descriptor and AXI classes, the
                       first class kept until cleared, its detail word and time,
                       and each bit of ERR_CTRL clearing only its part
``low_power_traffic``  bulk OUT and IN on EP1 before U1, U2 and U3 and after each     traffic
                       exit, the host ending U1 and U3, and an IN request left        after
                       waiting with NRDY making the device end U2 for its ERDY,       exits
                       every byte checked
``td7_37_packet_``      TD7.37: a control read and a control write with PP set in the  --
``pending``            SETUP and data stage and clear in the STATUS, then the host's
                       LGO_U1 after the device's ACK draws LAU, U1 after LPMA and no
                       header from the device in U1; then a U1_REQ of the device's
                       own is not sent for 20 us while the host's last header has PP
                       set, and goes out after a PING without PP
``iso_service``        EP3 isochronous IN (2 x 2 packets per interval of 2 bus        --
                       intervals, four 1 KB slots) and OUT (2 per bus interval) with
                       ITPs: LPF on the DP that reaches the limit or is last ready,
                       never on one that only meets NumP, a length-0 DP with LPF
                       past the limit (no miss) and for a request with nothing
                       ready (miss), packets of an interval without a request
                       dropped at its end, packets filled after the limit was sent
                       kept for the next interval and the one it leaves dropped, a
                       corrupted OUT DP dropped with one DPP discarded and one
                       CRC-32 count and a miss. ``ISO_MISSED``,
                       ``IRQ_STATUS.ISO_MISSED``, the isochronous interval class and
                       its first capture after each interval, IN descriptors code 1
                       when sent and 7 when dropped, no TP for OUT, every byte
                       checked
``streams_bulk``       large build: EP1 IN and OUT as stream endpoints with contexts  --
                       and a ring for each stream: Prime each way draws NRDY with
                       Prime, the device's ERDY with the stream starts an IN
                       transfer, the host starts an OUT stream itself, a stream
                       without work is refused with NoStream, the host's NoStream to
                       the device's stream unloads it and the host then asks for it
                       and takes all its bytes, two IN streams are served one after
                       the other, and an OUT stream aborted while not loaded is
                       refused while another stream moves data without a halt.
                       Every DP, ACK, NRDY and ERDY carries the stream ID,
                       ``STREAM_END_IN`` or ``STREAM_END_OUT`` and the context's
                       CONSUMER are checked after each transfer, and each stream
                       has its own scoreboard
``in_retry_race``      160 bulk IN transfers of 48 to 96 packets of 16, 64, 40 or 64   IN retry
                       bytes on EP1 to EP4 in turn (8 or 16 slots each). The host      race
                       acknowledges every DP with NumP 16, so DPs keep leaving, and
                       asks for about one in eight again with Rty after a random
                       delay of 0 to 120 ns. After each retry the DPs that left
                       before it are dropped, and the first DP that does not
                       continue them must be the one asked for. About 1,600
                       retries a build. A copy of the design without the
                       protocol layer's fix for a retry ACK in the cycle of a DP's
                       departure fails it on both builds, the small one within
                       eight transfers and the large one after 83 retries
``streams_rules``      large build, from ``dv/tests/top.list``: OUT stream 3 with     OUT stream
                       1,024 + 1,024 bytes, the second with EOT, takes two full DPs    rules
                       and no zero-length DP: both descriptors succeed, the stream
                       is unloaded with CONSUMER 2 and stream 4 gets its ERDY.
                       NoStream to the ERDY of stream 5 before any data unloads it
                       and stream 6 is offered, stream 5 gets no new ERDY and is
                       then taken when the host selects it. Stream 7 aborted with
                       two DPs waiting for a descriptor: after its unload a new
                       descriptor gets only the next 500 bytes, and no DPP counts
                       as discarded
``traffic_errors``     see `Link error verification <verification_errors.rst>`_       10,000-
                                                                                      error run
====================== ============================================================== ==========

Three tests of the large build reset one domain alone while the DMA writes
the data of a 16,684-byte bulk OUT transfer on EP1, and read ``ID`` over APB
in the first core cycle after the synchronized reset ends. They follow the
effects that `Interface <interface.rst>`_ gives for each reset.

==================== ==========================================================================
Test                 Checks
==================== ==========================================================================
``reset_rx_dma``     ``rx_rst_n``: Recovery without a link loss, no link down, warm or hot reset
                     interrupt, and every byte of the transfer in its descriptor once
``reset_link_dma``   ``link_rst_n``: link down and training again, the ring halted with
                     ``HALT_CAUSE`` 4, and the aborted descriptor holding whole packets whose
                     bytes match the start of the transfer
``reset_core_dma``   ``core_rst_n``: ``LINK_CTRL``, the endpoint's ``CFG`` and ``CONSUMER`` at
                     their reset values, no AXI burst after the reset, eSS.Disabled until
                     CONNECT, then bring-up and a control read
==================== ==========================================================================

Three self-tests check the models without the controller. ``axi_selftest``
drives the AXI memory from a random master with four bursts outstanding each
way and checks data, responses, latency and that every protocol check fires
on an illegal master. ``link_selftest`` trains the host partner against the
device-role partner and sends 40 random TPs and DPs each way through the
packet layer, a few with a CRC-32 error, and compares them on arrival.
``partner_cut_selftest`` feeds the host partner's Gen 2 parser packets cut by
Recovery and damaged packets (see `Link error verification
<verification_errors.rst>`_).

Run the list from the repository root::

   python3 dv/bin/run_tests.py dv/tests/core/core.list --build BUILD_DIR

Directed tests for data-path faults
-----------------------------------

These tests are in ``dv/tests/core/core_test_faults.svh`` and run from
``dv/tests/core/core.list`` (``make test``) as ``fault_*``, on the large build.
Each one targets a fault that was found in review or in the error run, and
it is written from the rules that the fault breaks, so it fails until the
design is fixed. Every byte goes through a scoreboard of its own stream, so a
byte that is lost, repeated or out of order fails the test.

The stream tests use EP1 with 32 streams, a ring of eight descriptors for
each stream and a partition of sixteen 1 KB slots. Their expected outcomes
are those of `Interface <interface.rst>`_, Bulk streams and Stream switches
and refusals. In each of them a second stream of the same endpoint has work
queued while the first one is refused, ended or aborted, and the second
stream's ring must receive its own bytes only.

================================ ==================================================================
Test                             Stimulus and check
================================ ==================================================================
``fault_stream_out_refused``     OUT stream 1 takes 2 KB into a 32 KB descriptor. With the
                                 memory's writes held the host sends until the device answers
                                 NumP 0 or NRDY, and stream 2 gets a transfer queued. Once the
                                 writes drain, the host answers the ERDY of stream 1 with
                                 NoStream. Stream 1 must be unloaded, stream 2 offered and
                                 served, and the first descriptor must complete with code 8 and
                                 the bytes accepted. When the host then selects stream 1, its
                                 transfer goes on in the next descriptor and ends with a short
                                 packet (code 2), and CONSUMER of stream 1 reads 2
``fault_stream_in_refused``      IN stream 1 (3,000 bytes) sends ERDY, and stream 2 (2,500
                                 bytes) gets a transfer queued. The host answers the ERDY with
                                 NoStream. Stream 1 must be unloaded and stream 2 offered and
                                 served, with no ERDY for the refused stream. Then the host
                                 selects stream 1, and all of its bytes arrive once
``fault_stream_in_held_limit``   IN stream 1 has five descriptors that each end a packet (four
                                 of 1,024 bytes and 100 bytes with EOT) and sends ERDY, and
                                 stream 2 (2,500 bytes) gets a transfer queued. The host
                                 answers the ERDY with NoStream before any acknowledgement.
                                 Stream 1 must be unloaded and stream 2 offered and served.
                                 When the host selects stream 1, all 4,196 bytes must arrive
                                 once, the five descriptors must complete with code 1 and their
                                 lengths, and CONSUMER of stream 1 must read 5
``fault_stream_in_part_acked``   The host acknowledges the first DP of a 2,500-byte descriptor of
                                 IN stream 1, holds back the ACK of the second and answers with
                                 NoStream, while stream 2 has a transfer queued. Stream 2 must be
                                 served, and at the next load stream 1 must resume at byte 1,024
                                 with every byte arriving once
``fault_stream_in_unacked_dp``   as above, and the DP whose ACK was held back must be sent once
                                 more after the next load, and once only
``fault_stream_in_ack_sweep``    12 rounds in which the NoStream is sent 4 to 1 host cycles before
                                 the ACK of the last DP of a descriptor, or 0 to 12 cycles after
                                 it. When the ACK goes first the acknowledged outcome is required
                                 (the stream refused, stream 2 offered), and when the NoStream
                                 goes first either order of outcomes is allowed
``fault_stream_in_eob_acked``    IN stream 1 sends a 1,024-byte descriptor without EOT as one DP
                                 with EOB, which the host acknowledges with NumP 0. Software then
                                 queues 1,500 bytes with EOT, and the device must send ERDY for
                                 stream 1
``fault_in_disable_dp``          80 rounds in which software clears CFG.ENABLE of an IN endpoint
                                 at a swept point after the host's request, at two AXI latencies,
                                 in 62 of them while the host receives a DP and in 38 of those
                                 while the next packet is read from memory. Every DP must carry
                                 the bytes of its own packet, and after the endpoint is enabled
                                 again with a fresh ring every packet must arrive whole and in
                                 order
``fault_in_reenable_fast``       63 rounds in which EP1 IN, with four 1,024-byte slots, sends a
                                 7,000-byte transfer that the host takes and acknowledges DP by
                                 DP. Software clears CFG.ENABLE and sets it again with the next
                                 APB write, 0 to 47 core cycles (in steps of one) and 48 to 160
                                 (in steps of eight) after the read request of the fifth packet,
                                 with AXI read data 20 ns after the request. Every DP must be a
                                 whole packet of the transfer, the descriptor must complete with
                                 code 3 and at least the bytes the host took, and the ring must
                                 halt with HALT_CAUSE 4. After ``CMD.CLEAR_HALT`` a new transfer
                                 of 5,100 bytes must arrive whole and once from sequence number 0
``fault_stream_in_abort_held``   IN stream 1 gets seven descriptors of 150 bytes and one of 100
                                 bytes with EOT. The host takes the first DP, then acknowledges
                                 it and asks for the second, which it acknowledges too. A round
                                 without an abort measures the status writes and the context
                                 write after the first ACK, and 48 rounds spread software's
                                 abort of stream 1 from 16 core cycles before the first status
                                 write to 16 after the context write. Each descriptor must hold
                                 code 1 and its length, only once the host has acknowledged its
                                 last byte, or code 3 and length 0, in ring order, and the
                                 context must be written with CONSUMER past all eight. A ring
                                 with an aborted descriptor must halt with HALT_CAUSE 4 and read
                                 SEQ 0 in STATUS. Then the
                                 aborted bytes and 300 fresh ones, queued again in descriptors
                                 of 256 bytes, must arrive once, and every descriptor must
                                 complete with code 1. The rounds stop at a ring that no longer
                                 moves data
``fault_stream_eot_overrun``     OUT stream 3 has descriptors of 1,024 bytes with EOT, 4,096
                                 bytes and 4,096 bytes with EOT, and stream 4 has a transfer
                                 queued. With the writes held the host sends three full packets
                                 of stream 3, and all three are acknowledged. The transfer must
                                 end at the first descriptor (code 1), the two extra packets
                                 must fill the second descriptor from its first byte, which
                                 completes with code 8 and 2,048 bytes at the unload, stream 4
                                 must be served, and the rest of the next transfer of stream 3
                                 (1,500 bytes) must go into the third descriptor (code 2)
``fault_stream_abort_dp``        21 rounds. OUT stream 1 has one packet stored, stream 2 has a
                                 transfer queued, and the host sends a second packet of stream
                                 1. Software aborts stream 1 between 0 and 1,600 core cycles
                                 later, in steps of 80. After ``CMD.CLEAR_HALT`` stream 2 is
                                 served, and its descriptor must hold exactly its own 1,500
                                 bytes. The descriptor of stream 1 must complete with code 3 and
                                 hold its first packet, and the second only if all of it was
                                 written
``fault_iso_itp_race``           EP3 isochronous IN with a limit of two packets per interval of
                                 one bus interval and four slots. In each of 32 rounds four
                                 packets are ready at the start of interval X, two of X and two
                                 filled ahead for X + 1. The host asks for one or two packets
                                 and sends the ITP that ends X 0 to 1,600 core cycles behind
                                 the request. In 18 of the rounds it holds back the device's
                                 credits and sends 8 to 11 PINGs first: behind 8 to 10 the DP
                                 of the request waits for room in the device's transmit while
                                 the ITP arrives, and behind 11 the request, up to two ITPs of
                                 the same bus interval and the ending ITP are taken two core
                                 cycles apart. Packets of X may leave late or be dropped, in
                                 order and as their descriptors report (code 1 or 7), and X
                                 counts one missed interval when it dropped one. Both packets
                                 of X + 1 must be sent, the last with LPF, and X + 1 must not be
                                 missed. The test runs at Gen 1 and at Gen 2 (``_gen2``)
``in_park_unread``               EP1 IN gets a 16,384-byte descriptor that its six 512-byte units
                                 cannot hold, and the host never reads EP1. Three transfers of 200
                                 to 2,200 bytes on EP2 must each start within 10 us of the doorbell
                                 and complete whole. The host then reads EP1, which must deliver
                                 its 16,384 bytes in order with one success completion
``in_park_abort``                as ``in_park_unread``, with software aborting EP1 while it waits
                                 unread. EP1 must halt with HALT_CAUSE 4 and its descriptor
                                 complete with code 3 and a whole number of packets. EP2 must
                                 keep moving, and after ``CMD.CLEAR_HALT`` the rest of EP1's
                                 stream, queued from the aborted length, must arrive once
``ep0_in_unread``                the host sends a control read SETUP with a wLength of 8 to 16 KB,
                                 and software queues one EP0 IN descriptor of that length, which
                                 EP0's two 512-byte slots cannot hold. The host never reads EP0.
                                 From 20 us on, three transfers of 200 to 2,200 bytes on EP2 must
                                 each start within 10 us of the doorbell and complete whole. The
                                 host then reads the data stage, which must deliver every byte
                                 with one success completion of the whole length, and the status
                                 stage must complete
``ep0_in_abort``                 as ``ep0_in_unread``, with a new control read SETUP while the data
                                 stage waits unread. The EP0 descriptor must complete with code
                                 3, 1,024 bytes and its IOC bit in ``EP_IRQ_IN``, the ring must not
                                 halt, the new control read of 600 to 3,000 bytes must complete
                                 with its own data, and EP2 must still move
``in_share_random``              three or four IN endpoints with random packet sizes, bursts,
                                 partitions and descriptor chains under AXI backpressure, one
                                 endpoint left unread for 40 to 60 us with a descriptor longer than
                                 its partition. The others must each get a packet while it is
                                 unread, and every byte and completion is checked
``in_share_abort``               as ``in_share_random``, with the unread endpoint aborted or
                                 disabled at random, its completion checked against the abort
                                 rules and a new transfer checked after it is enabled again
``out_disable_read``             94 rounds of a bulk OUT transfer with two descriptors, with
                                 ``CFG.ENABLE`` cleared 1.2 to 3.5 us after the doorbell in 50 ns
                                 steps and set again at once or after the halt. No checker may
                                 fire, the completions follow the abort rules, each aborted
                                 descriptor must hold whole host packets (nothing where it starts
                                 inside the voided packet), and the next transfer must arrive
                                 exactly
``in_post_race``                 ten rounds on two or three bulk IN endpoints with 256 to 1,024-byte
                                 packets and two to four 512-byte units each. One endpoint gets a
                                 descriptor of two to four partitions that the host leaves
                                 unread, then three to six more, one doorbell each, 0.2 to 3 us
                                 apart. Meanwhile the others get transfers of one to three
                                 descriptors, whose doorbell is written 0 to 12 cycles before or
                                 after one of the waiting ring, and the host reads them. The
                                 waiting ring's ``CONSUMER``, statuses and interrupt bit must not
                                 move until the host reads it, and every byte, status and
                                 interrupt bit of every ring is checked
``out_post_race``                as ``in_post_race`` on bulk OUT endpoints. The waiting ring gets
                                 one packet at the start and most of the time one more before
                                 each transfer of another endpoint, whose packets arrive before
                                 its doorbell. Every buffer is compared with what the host sent
``stream_in_handback``           EP1 IN with streams gets one 16,384-byte descriptor with EOT on a
                                 primed stream, fills its partition and sends ERDY, which the host
                                 leaves unanswered. 20 us later a transfer of 200 to 2,200 bytes on
                                 bulk EP2 must reach the host whole within 100 us and complete
                                 with code 1. The host then reads the stream, whose 16,384 bytes
                                 must arrive in order and complete once, with the context written
                                 back as the stream's end requires. Three seeds draw the packet
                                 size, MAX_BURST, EP2's length and the stream
``stream_in_wait_refuse``        as ``stream_in_handback``, then the host reads three packets of
                                 the stream and refuses it. The context must hold CONSUMER at the
                                 descriptor and OFFSET 3,072 with no status written, and when the
                                 host selects the stream again the rest must arrive from byte
                                 3,072 in a fresh packet and the descriptor complete once.
                                 ``_busy`` leaves a second EP2 transfer unread meanwhile, and
                                 ``_split`` uses two 8,192-byte descriptors, EOT on the second
``stream_in_wait_abort``         as ``stream_in_handback``, with ``CMD.ABORT`` of EP1 after EP2
                                 completes. When HALTED first reads 1 (cause 4) the descriptor's
                                 status must already read code 3 with 4,096 bytes and CONSUMER
                                 must be past it and stay there, and after ``CMD.CLEAR_HALT`` a new
                                 descriptor at CONSUMER must be served. ``_busy`` and ``_split``
                                 are as for ``stream_in_wait_refuse``, and in ``_split`` the
                                 second descriptor, whose status the abort leaves unwritten, must
                                 be sent whole and complete with code 1 before the new one
``out_zlp_resp``                 bulk OUT with 512-byte packets and descriptors 30 (552 bytes) and
                                 31 (69 bytes). The host sends 512, 0 and 44 bytes while the
                                 memory holds its write responses, and then returns the four
                                 burst responses in consecutive cycles. Descriptor 30 must
                                 complete with code 2 and 512 bytes and 31 with code 2 and 44
                                 bytes, with exact data
``out_resp_random``              100 OUT transfers over two or three endpoints of full, short and
                                 zero-length packets, with write responses held and released two
                                 to four back to back. Every code, length and byte is checked
                                 against a model of the OUT rules, and each transfer has a cycle
                                 bound
``in_halt_handback``             bulk IN endpoint a (two slots, never read) gets d0 of 1,500 bytes
                                 and d1 of 16,384 bytes while the host reads endpoint b. d0's
                                 status write gets SLVERR or DECERR 20 us late while d1 is
                                 handed back. When HALTED first reads 1, d1 must read code 3 with
                                 548 bytes and CONSUMER must be d0 + 2 and stay there, and a
                                 600-byte descriptor queued there after ``CMD.CLEAR_HALT`` must be
                                 sent
``out_halt_park``                bulk OUT endpoint a writes two packets into an 8,192-byte d0,
                                 which endpoint b's transfer parks. The fetch again of d0 gets
                                 SLVERR or DECERR, and a must halt with cause 1, CONSUMER on d0 and
                                 no status. After a new 4,096-byte descriptor is written into d0's
                                 slot and the halt is cleared, the held 700-byte packet must land
                                 at the start of the new buffer with code 2, and d0's old buffer
                                 must be untouched past 2,048 bytes
``out_mid_wait``                 bulk OUT endpoint a gets one 500-byte descriptor and a 1,000-byte
                                 DP, and the descriptor completes with code 1 and the first 500
                                 bytes. Endpoint b then gets a 2,000-byte descriptor and a
                                 100-byte DP, which must complete with code 2 and 100 exact bytes
                                 within 20 us of the host's ACK while a has nothing queued. a's
                                 next 1,000-byte descriptor must then complete with code 2 and
                                 bytes 500 to 999 of the DP. ``out_mid_late`` serves a second b
                                 transfer first, and ``out_mid_abort`` aborts a while it waits:
                                 a must not halt, and its next 300-byte DP must land at the
                                 start of a new descriptor
================================ ==================================================================

The results on the design of this release are in `Known issues
<known_issues.rst>`_. ``fault_iso_itp_race`` passed at both rates. At Gen 1
the last packet of X that the host asked for was sent in 14 of the 32 rounds
and dropped in the others. In the rounds with a short delay the ITP left the
host before the DP of X arrived there, so it reached the device while that
DP was on its way out. Whether it came between the choice of the DP and its
start, the window of the fault that Known issues describes, cannot be seen
at the ports. The link framing tests of this file are described in `Link error
verification <verification_errors.rst>`_.

Directed tests for data-path repairs
------------------------------------

These tests are in ``dv/tests/core/core_repairs.svh`` and run from
``dv/tests/core/core.list`` as ``repair_*``. Each one drives the input of a
reported fault through the ports, at times swept or drawn around the race,
and checks the rule that the fault breaks: every payload byte against a
scoreboard, every descriptor status and ``CONSUMER`` against `Interface
<interface.rst>`_, and the responses against `Protocol layer and endpoint
buffers <protocol.rst>`_. A round stops the sweep once any check has
failed, and after each round nothing more may arrive for its pipes. The
bound checkers run in every test, so a checker that fires fails it too.

================================ ==================================================================
Test                             Stimulus and check
================================ ==================================================================
``repair_channel_take``          EP1 and EP4 IN (bursts of 8, two 1 KB slots each) take 1,019
                                 bytes and 708 + 1,254 bytes, and 1.5 to 2.6 us after the
                                 doorbells 246 and 584 bytes more, the two doorbells 0 to 12
                                 cycles apart beyond their register writes, in 400 rounds with
                                 the times drawn from the seed. Then EP1 and EP2 OUT (bursts of
                                 4) take 333 and 502 bytes and 81 and 194 bytes, the second
                                 descriptors queued 0 to 3 us after the first in 62 rounds.
                                 Every byte once in its own ring, every descriptor code 1 (IN)
                                 or 2 (OUT) with its length, ``CONSUMER`` at the producer index,
                                 no DP after a transfer's short packet. Both builds
``repair_out_disable``           EP1 OUT (burst 4) with two 2,100-byte descriptors: ``CFG.ENABLE``
                                 is cleared 1.0, 1.25 or 1.5 us after the doorbell while the first
                                 of four 1,024-byte DPs arrives, then ``STATUS.HALTED`` with
                                 ``HALT_CAUSE`` 4, ``CLEAR_HALT``, ``RESET_SEQ`` and ``ENABLE``.
                                 The DPP discarded class must grow, both descriptors stay
                                 queued, and a new 4,900-byte transfer from sequence 0 fills
                                 them and a third one (2,100, 2,100 and 700 bytes) with its
                                 own bytes only. Both builds
``repair_ep0_out_replaced``      control write (40h) of 100 to 500 bytes whose data stage is
                                 acknowledged before any EP0 OUT descriptor is queued, then a
                                 new control write. The descriptor queued with the new tag must
                                 hold the new data stage only (code 2, its length). Three
                                 rounds, both builds
``repair_iso_in_release``        EP1 isochronous IN (949 bytes, ``MAX_BURST`` 2, ``ISO_MULT`` 0,
                                 ``INTERVAL`` 1, four 1 KB slots), packets of 4 to 949 bytes: an
                                 interval with a packet queued in each bus interval and no
                                 request (both dropped, code 7), then six packets for the four
                                 slots and a request for three while the DMA waits for a slot,
                                 then the other three in the next interval. Every DP must carry
                                 its packet as queued, with the endpoint's sequence number and
                                 LPF on the third. After each round, before the ring slots are
                                 written again, every descriptor must hold code 1 with its
                                 length or code 7 with length 0. Eight rounds, both builds
``repair_stream_out_eot``        large build: EP1 OUT stream endpoint (512 bytes, burst 6) with
                                 two transfers of one descriptor with EOT each on stream 2 and
                                 one on stream 5. Two 512-byte DPs fill the first: it completes
                                 with code 1, the context's CONSUMER becomes 1 and
                                 ``STREAM_END_OUT`` is set within 200 us, stream 5 gets the next
                                 ERDY and its 700 bytes, and stream 2 then takes its second
                                 transfer of 1,536 bytes
``repair_in_disable_fill``       EP1 IN (burst 4, two 1 KB slots) with descriptors of 3,000 and
                                 2,500 bytes (EOT) and no request, disabled 100 + 40k ns after
                                 the doorbell (k = 0 to 59), then ``CLEAR_HALT``, ``RESET_SEQ``
                                 and ``ENABLE``. The completed descriptors must be a prefix with
                                 code 1 or 3 and ``CONSUMER`` after them, the host must get the
                                 bytes of the descriptors left queued from sequence 0 and then a
                                 new 1,500-byte transfer. Both builds
``repair_erdy_behind_nrdy``      large build: EP1 OUT with two 1 KB slots and burst 4, a burst of
                                 three 1,024-byte DPs with the descriptor queued 1.5 to 8 us
                                 after it (0.5 to 4 us at Gen 2, ``_gen2``). After the first ERDY
                                 the host waits for quiet before it resends, so no NRDY, second
                                 ERDY or ACK with Rty may follow that ERDY. At least one round
                                 must draw an NRDY, and every descriptor holds its 3,072 bytes
================================ ==================================================================

The lines of these tests are in a group of their own at the end of the list.
Each of them fails on the RTL before its repair, as below.

================================== =================================================================
Test                               First failure before the repair
================================== =================================================================
``repair_channel_take_small``      IN descriptor queue pointers out of order (bound checker of the
                                   descriptor engine), in the first IN round
``repair_out_disable_small``       ``a_prot_write_free`` of the buffer checker, then no DPP
                                   discarded, descriptor 0 done with 2,100 old bytes
``repair_ep0_out_replaced_small``  EP0 OUT descriptor 0 done with 100 bytes, the replaced data
                                   stage, where the new one has 300
``repair_iso_in_release_small``    a DP whose bytes differ from its queued packet part way through
``repair_stream_out_eot_large``    stream 2 not unloaded within 200 us, STATUS stream 2 in Move
                                   Data, context CONSUMER 0
``repair_in_disable_fill_small``   ``a_dma_fill_free`` of the buffer checker, the data right
``repair_erdy_behind_nrdy_large``  ACK sequence 7 NumP 0, ERDY NumP 1, NRDY, ERDY NumP 2
================================== =================================================================

Gen 2
-----

With ``+gen2`` the host partner trains at Gen 2 and the same host engine runs
over the SuperSpeedPlus link, on the large build. The packet layer then frames
a DP header with DPHSTART and its two length field replicas, numbers headers
modulo 16, and sends a header only while the partner holds a credit of its
type (Type 2 for a DPH whose transfer type has bit 0 clear, Type 1 for every
other header) and fewer than four headers are unacknowledged. On receive it
runs its own 128b/132b block decoder and descrambler beside the partner's,
takes framing sets from data blocks only, and reads a DPP by the length of its
DPH, so payload bytes that look like framing symbols are never taken for an
end set. An ordered set inside a packet cuts it, as at Gen 1. The partner
answers every header with LGOOD and LCRD of the right type, and it keeps its
own receive checks.

Every ``g2_`` test ends with these checks: the link trained at Gen 2 and stayed
in its first U0, the device advertised four credits of each type, no error
class of the error log grew beyond what the test causes, the packet layer saw
no repeated header, no bad DPP and no cut packet, and the LGOOD and LCRD
latency of every header the device received was measured at Gen 2 with none
over 32 cycles and none unanswered.

Gen 2 tests
~~~~~~~~~~~

The tests are in ``dv/tests/core/core_gen2.svh`` and run from
``dv/tests/core/core.list``.

====================== ==============================================================
Test                   Checks
====================== ==============================================================
``g2_control``         GET_DESCRIPTOR of 18 and 600 bytes, a 100-byte control write,
                       SET_ADDRESS 9 with TPF set in the status-stage ACK, then a
                       control read at the new address
``g2_bulk``            6,000 bytes OUT in bursts of 8, 6,500 bytes IN from three
                       descriptors, and 20,780 bytes OUT on EP2 in bursts of 16 with a
                       CRC-32 error on the third packet, which draws an ACK with Rty
                       and one CRC-32 count; the DPs behind the damaged one count as
                       discarded DPPs (15 with seed 371)
``g2_flow``            OUT with starved descriptors until NumP 0 or NRDY and then
                       ERDY, and IN with data arriving in pieces, NRDY, EOB and ERDY
``g2_credit_types``    64 KB each way on EP1 with control transfers on EP0, while the
                       host holds its packets back for 1 us in every 5 us, so that
                       they leave back to back: runs of four or more headers mixing
                       both credit types, four headers unacknowledged, and one
                       Type 2 credit returned for every DPH
``g2_rx_data_fifo``    64 KB each way while the host withholds its credits for 2 us,
                       then a 1,024-byte OUT packet to EP2 with the credits still
                       held: at most eight headers from the device meanwhile, every
                       byte of all three streams checked, no CRC-32 error and no
                       discarded DPP
``g2_throughput_*``    the bulk throughput target, below
====================== ==============================================================

``g2_credit_types`` and ``g2_rx_data_fifo`` are the two Gen 2 cases of the
design review run with real bulk traffic. In ``g2_credit_types`` (seed 381)
the host sent runs of up to 41 headers with no idle between them, six of them
with both credit types, and 67 DPHs drew 67 Type 2 credits. In
``g2_rx_data_fifo`` (seed 382) the device sent six headers while the credits
were withheld and then waited.

The TD6.5 item (Polling.LFPS at the extremes of tBurst and tRepeat) takes the
form of SCD1 and SCD2 bursts at Gen 2, where tRepeat carries the bit: 6 to
9 us for a 0 and 11 to 14 us for a 1. Its four corners are the SCD timings of
``td6_6_scd_a`` (0.6 us bursts, 6 and 11 us), ``_d`` (0.6 us, 9 and 14 us),
``_e`` (1.4 us, 6 and 11 us) and ``_h`` (1.4 us, 9 and 14 us) in
``dv/tests/top.list``, each of which checks that the device reaches
Polling.PortMatch and Polling.RxEQ. The four passed when run for this section.

Bulk throughput at Gen 2
~~~~~~~~~~~~~~~~~~~~~~~~

The target is 1,000 MB/s of bulk payload each way at Gen 2, end to end. Each
``g2_throughput_*`` test streams 262,144 bytes in 1,024-byte packets with
bursts of 16, from 16 KB descriptors at odd byte addresses, through a
16-slot partition of the endpoint buffer. The AXI memory answers after 300 ns,
with ready and response valid each drawn at 90 % per cycle. Every byte is
compared by a scoreboard. A figure under the target fails the test, and each
test prints it on a line starting ``THROUGHPUT``.

An IN figure counts the bytes of the DPs after the first, over the time from
the first DP to the last full one at the host. An OUT figure counts every
byte, over the time from the host's first DP to the write-back of the last
descriptor's status. ``_minus`` runs with the receive clock at -300 ppm and
SSC (-5,300 to -300 ppm), ``_plus`` at +300 ppm and SSC (-4,700 to +300 ppm).

=================================== ========= ========= ============= ============= ==========
Test (``make test``)                IN alone  OUT alone IN, with OUT  OUT, with IN  Target
=================================== ========= ========= ============= ============= ==========
``g2_throughput_*_minus_large``     1,111.5   1,118.7   1,059.6       1,082.1       1,000 MB/s
``g2_throughput_*_plus_large``      1,111.7   1,119.4   1,061.3       1,083.7       1,000 MB/s
=================================== ========= ========= ============= ============= ==========

The figures are in MB/s, from the CI run on the final RTL (commit 03d3769). Each test also prints
what the ports show of each stage, so that a missed figure can be traced to
the stage that limits it. The observations below come from the earlier
release run and were not read again on that commit:

======================== ========================================= =====================================
Observation              IN alone (OUT alone)                      Both at once
======================== ========================================= =====================================
device transmit idle     3.1 % of data-block symbols (96.7 %)      7.1 to 8.4 %
host transmit idle       91 % (0.3 %)                              6.5 to 7.7 %
SKP ordered sets         444 (433) in about 240 us                 487 to 490 in about 265 us
host link idle for want  0 cycles (0)                              43 to 83 cycles
of a credit
host link idle for want  0 cycles (0)                              631 to 2,083 cycles
of an LGOOD
AXI beats                24 % of core cycles read (24 % write)     22 % read and 22 % write
ACK NumP from the device none (15 in every ACK)                    15 in every ACK
IN flow control          1 NRDY, 3 ERDY, 2 EOB                     1 NRDY, 28 to 197 ERDY, 27 to
                                                                   196 EOB
======================== ========================================= =====================================

At 1,024-byte packets the link carries at most about 1,140 MB/s of payload,
because a DP takes 1,060 symbols with its DPH, replicas and framing, and SKP
ordered sets take about 2.5 % of the blocks. Each direction alone stays within
3 % of that. With both directions at once each stream loses 53 to 59 MB/s.
The IN stream shares the device's transmit with the ACK TPs and link commands
for the OUT stream, and its bursts end with EOB more often while the DMA
shares AXI between reads and writes. The OUT stream shares the host's transmit
with the ACK TPs and link commands for the IN stream, and for up to 2,083 link
cycles (6.7 us) the host had four headers unacknowledged and nothing else to
send. The LGOOD and LCRD latency of every header stayed within the limit:

=================================== ======== ======= ===================== ======================
Test                                Headers  Exempt  Worst LGOOD (cycles)  Worst LCRD (cycles)
=================================== ======== ======= ===================== ======================
``g2_throughput_in_minus_large``    263      257     13                    15
``g2_throughput_out_minus_large``   258      9       15                    17
``g2_throughput_both_minus_large``  713      691     14                    16
``g2_throughput_in_plus_large``     263      255     16                    18
``g2_throughput_out_plus_large``    258      8       16                    18
``g2_throughput_both_plus_large``   544      520     14                    16
=================================== ======== ======= ===================== ======================

The figures are from the tree merged with main at 20:46 UTC. A second run of
that tree and a run on main of 21:36 UTC gave the same figures. Each throughput test took 20 to 86 s of
run time, depending on the load from other runs on the machine.

Link errors at Gen 2
~~~~~~~~~~~~~~~~~~~~

``traffic_errors`` runs at Gen 2 with ``+gen2``, with the traffic, error kinds
and reference reactions of `Link error verification <verification_errors.rst>`_.
Six reactions differ at Gen 2, and ``gen2_reaction`` in
``dv/tests/core/core_gen2.svh`` applies them on top of the Gen 1 table:

=========================================== ================================================
Error, from the host                        Reaction at Gen 2
=========================================== ================================================
CRC-5 on one word of an LGOOD               CRC-5, exactly 1, no Recovery, because one good
                                            word is enough at Gen 2 (both words bad: as at
                                            Gen 1)
two bad DPPEND symbols                      CRC-32, exactly 1, no Recovery, because the DPP
                                            ends by its length
two bad HPSTART, DPHSTART or DPPSTART       as at Gen 1, and framing tolerated 0 to 1: the
symbols                                     DPP is then skipped by searching for its end
                                            set, and its last CRC-32 byte can match the
                                            first END symbol
K symbol in a header                        LBAD sent and LRTY received 0 to 1 each: Gen 2
                                            has no K symbols, and the byte put in place of
                                            one can equal the byte it replaces
every LCRD withheld until Recovery          CREDIT_HP_TIMER 1 to 2, one for each credit type
PHY bit error, lost alignment               block header 0 to 64 (at least 1 for lost
                                            alignment) in place of decode and disparity
=========================================== ================================================

The packet layer holds new headers back while the partner still has resends
queued after Recovery. Without this, a Type 1 credit that arrived before the
Type 2 credit of a resent DPH let a new TP overtake the resend, and the device
rightly saw a header sequence error.

The runs below are on main of 21:36 UTC with this branch, and the table
above. Besides the reference reactions, the host partner keeps its strict
checks on what the device sends.

================================= ======== ================ ============================= =========
Run                               Errors   Wrong reactions  Partner check failures        Run time
================================= ======== ================ ============================= =========
``traffic_errors_gen2_large``     260      0                0                             136 s
(``make test``), seed 390
``traffic_errors_10k_gen2_0``     2,500    0                2 DPPs without an end set     335 s
``traffic_errors_10k_gen2_1``     2,500    0                0                             354 s
``traffic_errors_10k_gen2_2``     2,500    0                1 DPP without an end set,     294 s
                                                            1 header with LCW 5A5Ah
``traffic_errors_10k_gen2_3``     2,500    0                0                             288 s
================================= ======== ================ ============================= =========

The 10,000-error runs are in ``dv/tests/errors.list`` (``make test-errors``).
Every byte that arrived was right in every run. The partner check failures
came right after a lost block alignment, once after an LBAD with Recovery
during the resends, when the device cut a DPP or a header for Recovery. As
the Gen 2 rules allow, the device completed the cut packet's last block with
idle symbols before the ordered sets. The partner's parser took that fill
into the packet, so a full-length DPP passed its length limit before the
ordered set arrived, and a cut header read as link control word 5A5Ah. These
are faults of the partner's Gen 2 parser, and runs 0 and 2 are listed in
``dv/known_failures.txt`` for them. The packet layer of this document takes
such a DPP as bad and drops such a header.

On main of 20:46 UTC run 3 also had five wrong reactions, all after an LBAD
with Recovery during the resends: the partner lost its resends when the
device's advertisement arrived while the partner was still in Recovery.Idle.
The partner keeps them since, and run 3 passes.

Gen 2 training at the low end of SSC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``g2_training_minus_373_large`` runs ``g2_control`` with seed 373 at -300 ppm
and SSC. Before the receive changes merged at 20:46 UTC it failed: after
8,192 TSEQ from each side the host sent TS1 and then TS2 for 180 us, the
device sent 13,433 TS1 and never a TS2, and the link timed out into
eSS.Inactive. Seed 373 trained without the clock offset, at -300 ppm without
SSC and at +300 ppm with SSC, so the failure took the bit offset that the seed
draws together with the low end of SSC. It passes on the merged tree, whose
receive path changed its block search and lock rules meanwhile. Which change
cured it was not isolated. The test stays in the list as a regression test.

Limits
------

Interrupt endpoints are not exercised here, and Gen 2 runs on the large build
only. ``td7_37_packet_pending`` and ``iso_service`` also run at Gen 2 on the
large build (``_gen2_large``). The isochronous test sends its ITPs faster than
one per 125 us, because the device finds its service intervals from the ITP's
bus interval counter and not from time. The host partner sets the PP flag of the
host's headers as they go out and makes their CRC-16 again, so the host engine
needs no change for TD7.37. An endpoint stall appears only in ``pending_responses``.
AXI error responses appear in ``error_log`` (buffer writes), ``in_halt_handback`` (a
status write) and ``out_halt_park`` (a descriptor fetch), so no top-level test answers
a buffer read with an error.

The AXI memory takes the place of the quiet slave of the testbench top by
forcing the controller's AXI inputs from the test module.

The pending-response pairs ACK with Rty then ACK, NRDY then STALL, STALL then
STALL, and the EP0 ERDY with a STATUS TP are not exercised. The test cannot
tell from outside whether a response waited in the protocol layer or in the
transmit header crossing, so it checks merging only where twelve packets make
it certain. No test makes two events of one class in one cycle, so that
rule of the error log is left to the unit tests. The error log
test produces the descriptor and AXI classes, and the link classes are
produced and counted by the link tests and ``traffic_errors``. The ECC classes
are produced by ``ecc_buffers`` (`Verification <verification.rst>`_).

In the small build the 16 KB partition of ``review_slots`` is the whole OUT
buffer, so it overlaps the EP0 OUT partition. No control write runs during
that test, so the overlap is not exercised.

