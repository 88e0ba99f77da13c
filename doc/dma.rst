DMA
===

The DMA moves endpoint data between the endpoint buffers and system memory
through the AXI master. Each endpoint direction has a ring of 16-byte
descriptors in memory that you fill and announce through a doorbell. The DMA
fetches descriptors, moves the data of each, writes its status back into the
descriptor and then advances ``CONSUMER``. Register and descriptor formats
are given in `Interface <interface.rst>`_.

Rings and doorbells
-------------------

A ring is ``2^LOG2_SIZE`` descriptors at ``RING_BASE``, which must be 16-byte
aligned. You own the producer index and the DMA owns the consumer index, both
running modulo 2^16. To queue work, write the descriptors into the ring slots
from the current producer index on, then write the new producer index to
``DOORBELL``. The descriptor memory must be written before the doorbell
register, because the DMA may fetch a slot in the cycle after the doorbell.
Never let the producer index run more than the ring size ahead of
``CONSUMER``, because the DMA cannot tell a full ring from an empty one.

For EP0 the doorbell also carries the SETUP tag, and a doorbell whose tag
differs from ``SETUP_TAG`` is ignored, so a stale data stage cannot start
after a new SETUP packet. A new SETUP stops both EP0 rings as an abort does,
but it does not halt them. The descriptors in progress complete with the
aborted code and the bytes moved, and the DMA then writes the aborted code
with length 0 into every other descriptor queued before the SETUP, one at a
time after the channels' own completions, before it serves the ring again.
The SETUP ends the halt of the previous control transfer too. If
``STATUS.HALTED`` of an EP0 ring reads 1 when the SETUP is stored, the SETUP
clears that halt in the same cycle as ``CMD.CLEAR_HALT`` would, so HALTED and
``HALT_CAUSE`` read 0 before ``CONSUMER`` moves, and the queued descriptors
are then written as on a ring that was not halted. A halt that does not show
yet when the SETUP arrives stays set, and it shows once those descriptors are
written.

An endpoint is served only while its ``CFG.ENABLE`` bit is set and its ring is
not halted. An IN ring is served when its fill slot in the IN buffer is free,
and an OUT ring when the OUT buffer holds a packet for it.

Descriptor fetch and write-back
-------------------------------

The DMA has one descriptor channel for IN rings and one for OUT rings. A
channel serves one ring at a time and picks the next ring with work in
round-robin order. It fetches descriptors in groups of up to four, in one read
burst that ends at the ring end or a 4 KB boundary, and it keeps at most four
descriptors of the ring fetched or in progress. After the first group a channel
gives its ring up at the next packet boundary if another ring of the same
direction has work.

The descriptor engine ``az_dma_desc`` places each channel in an instance of
``az_dma_desc_chan``. The ring indices, halts and status reports are kept in
``az_dma_desc_index``, the status writes of parked and retired descriptors are
made by ``az_dma_desc_parked``, and the held isochronous IN completions by
``az_dma_desc_iso``. ``az_dma_desc`` arbitrates the fetch and write-back ports
between them.

An IN ring that waits for software never holds its channel. When every
fetched descriptor of the ring is complete and its producer index equals the
fetch index, the channel gives the ring up, even in the middle of a packet.
The DMA keeps the place in the packet for each IN endpoint: the bytes already
in the buffer slot and the bytes still held in the byte packer. When you queue
the next descriptor, the ring competes for the channel again and the packet
continues where it stopped.

An OUT ring that waits for software does not hold its channel either. When a
packet runs past the ring's last descriptor, so that every descriptor you
queued is complete, the channel gives the ring up in the middle of the
packet. It does the same at the end of a descriptor inside a packet when its
turn is over and another OUT ring has work. The rest of the packet stays in the
OUT buffer, and the DMA keeps the place in the packet for each OUT endpoint.
When the ring next gets the channel, the packet continues at the first byte of
its next descriptor.

An OUT ring whose descriptor in progress waits for the host's next packet
gives up the OUT channel when another OUT ring has a packet to move. The DMA
parks the descriptor. It keeps the descriptor's place (the next byte address,
the bytes left and the bytes already written), fetches the descriptor again
when the ring next gets the channel, and continues it from that place.

An abort of the ring (``CMD.ABORT``, a disable, a hot or warm reset or a link
down) and every halt of it, whatever the cause, drop the kept IN or OUT packet
of the ring and the place of its parked OUT descriptor. The rest of a dropped
OUT packet is never written (Abort). The parked OUT descriptor is completed
like one in progress: its status gets the aborted code and the bytes already
written, ``CONSUMER`` moves past it and its ``IOC`` is honoured. The exception
is an error response to the fetch of the parked descriptor itself, which halts
the ring with ``HALT_CAUSE`` 1 without a status write, so ``CONSUMER`` stays on
the descriptor and the bytes already written to its buffer are not reported.
After you clear the halt, the descriptor at ``CONSUMER``, or a new one that you
write into its slot, takes the next packet from the first byte of its buffer.

When a descriptor completes, the DMA writes its ``STATUS`` word (bytes 12 to
15) with a single-beat write with byte strobes, so the rest of the descriptor
is left as you wrote it. ``CONSUMER`` advances when the write response of the
status returns, so a descriptor whose index is below ``CONSUMER`` has its
status in memory unless its status write got an error response (Errors). If the
descriptor has ``IOC`` set, the endpoint bit in ``EP_IRQ_IN`` or ``EP_IRQ_OUT``
is set at the same time.

=========== ======================= =============================================
Code        Name                    Meaning
=========== ======================= =============================================
1           success                 the whole buffer was moved
2           short packet            OUT only: a short or zero-length packet ended
                                    the transfer, and the actual length is less
                                    than ``LENGTH``
3           aborted                 the ring was aborted, the actual length is
                                    what was moved before
4           data error              an uncorrectable ECC error in the OUT buffer
5           AXI error               a read or write of the buffer got SLVERR or
                                    DECERR
6           descriptor error        ``LENGTH`` is 0 on an OUT ring, or 0 without
                                    ``EOT`` on an IN ring, or above the maximum
                                    packet size on an isochronous IN ring, or,
                                    on a stream IN ring, shorter than an eighth
                                    of the maximum packet size without ``EOT``
7           missed interval         isochronous IN only: the packet was dropped
                                    at the end of its service interval
8           stream unloaded         OUT stream rings only: the stream was
                                    unloaded with the descriptor partly
                                    written, and the actual length is the bytes
                                    written
=========== ======================= =============================================

IN transfers
------------

The descriptors of an IN ring form a byte stream that is cut into packets of
``CFG.MAX_PACKET`` bytes (1,024 when the field is 0 or larger). A packet may
take its bytes from several descriptors. A descriptor with ``EOT`` ends the
transfer: the DMA sends the remaining bytes as a short packet, or a
zero-length packet when the transfer length is a multiple of the maximum
packet size. A descriptor with ``LENGTH`` 0 and ``EOT`` therefore sends a
zero-length packet on its own. An IN descriptor completes with success once
all its bytes are in the IN buffer, except on a stream ring (see Bulk
streams).

The DMA starts the reads of a packet only when the endpoint has a free fill
slot, so a host that stops polling an endpoint never blocks the AXI read
channel. This also means the next packet of an endpoint waits for the
previous one to be committed, which costs one AXI latency per packet.

The IN engine takes a descriptor only when it can start filling a packet for
it: a packet of the endpoint is open or kept, or the endpoint has a free fill
slot and the engine's last packet has been committed. A ring whose next
descriptor waits for a fill slot gives up the IN channel at the packet boundary
when another IN ring has work, and the descriptor is fetched again when the
ring next gets the channel. A descriptor that the engine has started and that
waits for a fill slot between two of its packets, or before its zero-length
packet, is handed back in the same way when another IN ring has work. It stays
parked with the number of bytes it has moved, and it resumes at its next packet
when it is fetched again. Its completion gives the whole length. This holds for
bulk, interrupt, EP0 and stream rings, but a descriptor of an isochronous ring
is never handed back once started. An abort of the ring, any halt of it (a
fetch error of the descriptor itself included) and, for EP0, a new SETUP
complete a handed-back descriptor with the aborted code and the bytes it has
moved, as for a descriptor in progress.

Isochronous IN
--------------

On an isochronous IN ring every descriptor is one packet. The IN engine ends
the packet at the end of the descriptor and adds no zero-length packet after
a full one, and the descriptor engine completes a descriptor longer than the
maximum packet size with the descriptor error code.

A successful completion of such a descriptor is held. The descriptor engine
advances the ring's dequeue index and counts the descriptor as held, keeps
its ``IOC`` in a table of 32 bits per ring, and frees the channel at once.
The buffer reports each packet that leaves, and for each report the engine
writes the status of the oldest held descriptor: code 1 with the packet's
length when it was sent, code 7 with length 0 when it was dropped. These
writes share the status port after the channels' completions and the
aborted parked descriptors, and ``CONSUMER`` advances with their responses as
for any write-back, so it never passes a held descriptor.

Any other completion of the ring (aborted, AXI error or descriptor error)
waits until no descriptor is held, to keep the statuses in ring order. An
abort, a disable, a hot or warm reset, a link down, or such a completion
waiting behind held descriptors starts a retire of the ring: the buffer
drops the ring's packets without reports while the retire lasts, the held
descriptors complete with the aborted code and length 0, and the retire ends
once nothing is held and the channel has let the ring go. A report that
arrives for a ring with nothing held belongs to a packet whose descriptor was
already completed as aborted, and it is discarded. The held descriptors keep
``STATUS.HALTED`` from showing, as every completed descriptor does.

OUT transfers
-------------

Each packet in the OUT buffer is written to the current descriptor's buffer
at the next free byte. A packet that does not fit continues in the next
descriptor. A descriptor completes with success when it is full and with
short packet when a short or zero-length packet arrives first. A zero-length
packet completes the current descriptor even if it is still empty, so you
must have a descriptor queued for it.

Unaligned buffers
-----------------

Buffers may start at any byte address and have any length. Reads and writes
use 8-byte beats, and the DMA realigns the data in a byte packer between the
AXI port and the 8-byte words of the endpoint buffers. A write of a partial
beat carries byte strobes, so no byte outside the buffer is written. A read
may fetch up to seven bytes before and after the buffer, which must therefore
be readable memory.

AXI bursts
----------

Every burst is an INCR burst of 8-byte beats on ID 0. A data burst ends at the
next 256-byte boundary of the buffer address or at the end of the packet or
buffer, whichever comes first, so a burst is at most 32 beats and never crosses
a 4 KB boundary. Bursts after the first of an aligned buffer are full 256-byte
bursts. At most four read bursts and four write bursts are outstanding, which
the read and write channels each share between descriptor traffic and data.
The DMA pairs each write response with its own burst, also when several arrive
in consecutive cycles. Status write-backs go ahead of data writes, and
descriptor fetches ahead of data reads.

Abort
-----

An endpoint ring is aborted by ``CMD.ABORT``, by clearing ``CFG.ENABLE``, and
for every ring at once by a hot reset, a warm reset or a link down. A ring that
is idle and has no queued descriptors loses only a packet kept for it
(Descriptor fetch and write-back) and does not halt. Otherwise the DMA stops
issuing bursts for the ring, waits for the bursts that are outstanding,
discards their read data and completes every descriptor in progress with the
aborted code. An OUT packet whose write has begun is first written to its end,
so that a descriptor holds all of a packet or none of it. When you clear
``CFG.ENABLE``, the OUT buffer discards that packet at once. If the DMA has not
read all of it by then, the descriptor's length ends where the packet began,
and the bytes not yet read are never written, because the DMA issues no further
burst for the packet and sends the rest of a burst already started with no byte
strobes. A descriptor that the packet filled before the disable keeps its
bytes. A partly filled IN packet is dropped, and the rest of an OUT packet that
runs past the end of its descriptor is released from the OUT buffer unwritten.
The ring is then halted with ``HALT_CAUSE`` 4. Descriptors that were fetched
but not started stay queued in memory with their status untouched. Write
``CMD.CLEAR_HALT`` to resume the ring from ``CONSUMER``.

Whole packets already in the IN buffer are still sent. The partly filled
packet that is dropped can hold the end of descriptors that have already
completed with success. Whole packets in the OUT buffer stay and are written
into the descriptors served after ``CMD.CLEAR_HALT``. Clearing ``CFG.ENABLE``
discards them, so clear it before you resume an OUT ring after a hot, warm or
link reset.

``STATUS.HALTED`` is set only when the ring has left its channel and the status
of every completed descriptor is in memory, including the aborted status of a
handed-back or parked descriptor that the halt completes, after an abort and
after an error alike. A ``CMD.CLEAR_HALT`` written before HALTED reads 1 is
ignored. Once HALTED reads 1, ``CONSUMER`` does not move until you clear the
halt, or on EP0 until a new SETUP clears it (Rings and doorbells), so you can
reuse the ring from ``CONSUMER`` at once.

Errors
------

A SLVERR or DECERR response to a buffer read or write completes the descriptor
with the AXI error code, completes the other descriptors in progress with the
aborted code and halts the ring with ``HALT_CAUSE`` 1. The data of an
erroneous read is discarded. An error response to a descriptor fetch or a
status write-back halts the ring with ``HALT_CAUSE`` 1 without a status write
for that descriptor, unless the fetch is that of an IN descriptor handed back
after its start (IN transfers). ``CONSUMER`` still moves past a descriptor
whose status write-back got the error, and its status word is left as software
wrote it. A malformed descriptor is completed with the descriptor error code
and halts the ring with ``HALT_CAUSE`` 2. Each of these events counts once in
the AXI error or descriptor error class of the error log.

A fetch or status write error stops the ring's descriptors in progress as an
abort does. They complete with the aborted code and the bytes moved, and a
partly filled IN packet is dropped, so the halt shows without waiting for the
host to read or send a packet. A malformed descriptor drops a partly filled IN
packet of its ring in the same way. The other IN rings go on.

Bulk streams
------------

On a stream endpoint the ring is that of the loaded stream, which
``az_dma_stream`` reads from its stream context at the load and writes back
at the unload (see `Protocol layer <protocol.rst>`_, Bulk streams, and
`Interface <interface.rst>`_). Three rules differ from an ordinary ring. An
OUT descriptor with ``EOT`` that is filled ends the stream's transfer, and the
DMA reports the end to the protocol layer as it issues the status write. This
holds for each such descriptor, also when the engine has already taken the
descriptor of the next transfer. The packets of an aborted OUT
stream that are in the OUT buffer are released without being written.

An OUT stream ring can also be unloaded in the middle of a descriptor, after
the host refused the stream or after packets that went past the descriptor
with ``EOT``. Because the engine's parked place belongs to the endpoint and
the next stream must not resume it, ``az_dma_stream`` asks the descriptor
engine to complete such a descriptor before it writes the context back. The
engine writes the status with code 8 and the bytes written, honours ``IOC``
and moves ``CONSUMER`` past it, as for an aborted parked descriptor, but it
does not halt the ring. A parked descriptor with no byte written is left
alone and is fetched again at the next load. The context write-back then
carries the new ``CONSUMER``, so every byte of the stream lands once.

An IN stream ring that the host refuses is rewound instead, so its descriptors
must stay ahead of CONSUMER until the host has acknowledged them. A successful
completion of a stream IN ring is therefore held like that of an isochronous
ring: the dequeue index advances, the ``IOC`` bit is kept, and the length goes
into a queue of nine per endpoint in ``az_dma_desc_restart``. An abort, or a
completion of the ring with an error code, writes the held completions with
the aborted code and length 0, as on an isochronous ring, and an abort that
finds held completions halts the ring with ``HALT_CAUSE`` 4 even when no
descriptor is in progress or queued. The one whose
status write the held-status writer has already begun is still written with
success, because the host has acknowledged it, and it no longer counts
against the emptied queue. For each IN endpoint
the same module counts the bytes that the host has acknowledged from the start
of the oldest descriptor whose status is not written. The load sets the count
to the context's OFFSET, and each acknowledgement adds the released packets
times the maximum packet size, because every packet of a transfer but its last
is full and the last ends the transfer. Once the count reaches the length of
the oldest held descriptor, its status is written by the held-status writer,
after the channels' completions. In the cycle after that write the count goes
down by its length and the descriptor leaves the queue, and the ring releases
no other descriptor in that cycle. A completion of the ring with an error or
aborted code, and a held completion that an abort or halt writes as aborted,
is written only after its partly filled packet is dropped, and the next
descriptor starts in a fresh packet. Each such write therefore sets the count
to minus the bytes that the host will still acknowledge for the ring's whole
packets in the IN buffer, at the maximum packet size each. A stream that
``CMD.CLEAR_HALT`` resumes while it is still loaded then counts from the first
byte of its next descriptor. An abort or halt that writes no completion leaves
the count as it is, so an offset that no descriptor has taken is kept.

The IN channel takes no descriptor of a stream ring after the one with ``EOT``
until the stream is unloaded or rewound. A started descriptor of a stream IN
ring, the one with ``EOT`` included, is handed back like that of a bulk ring
(IN transfers). The ring stays loaded and does not report itself idle while the
descriptor is handed back, so the stream is not unloaded and competes for the
IN channel again. The kept place counts the bytes already placed in the IN
buffer, while OFFSET counts the bytes that the host has acknowledged. A
refusal, a rewind and an abort treat a handed-back descriptor as one in
progress, so they leave the same bytes, statuses, ``CONSUMER`` and OFFSET as
without the hand-back. A rewind writes no status for it and forgets its place
with the held completions, and the next load starts at OFFSET in a fresh
packet. On an abort or a halt, its aborted status, with the bytes it placed, is
written after every held completion of the ring, so the statuses stay in ring
order.

The IN channel counts the descriptors that the IN engine has taken and not
completed. When these and the held ones of a stream ring reach nine, the ring
is held like a stream that is not ready, also inside a packet, so the channel
takes no further descriptor of it. If the engine then waits between
descriptors with the packet open and another IN ring has work, the channel
sets the packet aside as for a ring that waits for software and lets the
ring go. An acknowledgement that lets the oldest be written frees the ring
again. The channel completes a stream IN descriptor without ``EOT`` that is
shorter than an eighth of the maximum packet size with the descriptor error
code, so an open packet holds the ends of at most eight held descriptors and
the oldest of nine is always in a packet that the host can take. A
completion therefore always finds room in the queue.

While the count is not negative, ``dst_in_rewind_ok`` lets the protocol layer
rewind, except from an abort of the ring, from a completion with an error code
that waits behind held completions, or from any halt of the ring, until the
next load. Such a completion refuses the rewind from the cycle after it first
waits, and the held completions start to be written as aborted a cycle later,
unless a rewind allowed in the first cycle has dropped the completion. An
abort or a halt refuses the rewind from its first cycle, and the held
completions start to be written as aborted a cycle later, unless a rewind
requested before the abort or halt forgets them, in which case none of them
is written. Writing them also empties the queue, so the next stream of the
endpoint starts with no held completion. The rewind request
(``str_in_rewind``) holds the ring, stops the IN engine on it as an abort
does, and takes the completions of the descriptors in progress without writing
them. Acknowledgements and status writes of the ring still go on. Four cycles
after the request, and once no acknowledgement, status write or written
completion of the ring is in flight or still to reach the count, the held
completions are forgotten and the dequeue index moves back over them. The ring
does not report itself idle before that, so the write-back that follows
carries the rewound CONSUMER and the count as OFFSET. At the next load the
first descriptor taken starts OFFSET bytes in, in a fresh packet, and its
completion adds OFFSET to its length. An abort keeps an offset that no
descriptor has taken while the stream stays loaded, so after
``CMD.CLEAR_HALT`` the first descriptor taken still starts OFFSET bytes in.
The unload of the stream and a disable or reset of the endpoint drop it.

Measured throughput
-------------------

The unit testbench measures each direction with 1,024-byte packets, 8 KB
buffers at unaligned addresses, an AXI memory with 300 ns latency and random
back-pressure on every channel (a 30 % chance of a stall per cycle).

========= ========== =================
Direction Target     Measured
========= ========== =================
IN        1,000 MB/s 1,416 MB/s
OUT       1,000 MB/s 1,997 MB/s
========= ========== =================
