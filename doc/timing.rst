Timing
======

The controller is synthesized for ASAP7 at the slow corner, with the RVT cells
and the ``fakeram7_2048x39`` macro that the RAM wrapper uses. The core clock is
1,739 ps (575 MHz) and the link and receive clocks are 3,200 ps (312.5 MHz).
Every time on this page is in picoseconds and every area is in square
micrometres. The tools and their versions are listed in ``tools/README.rst``.

Running synthesis
-----------------

Run every command from the repository root. Results go to
``build/synth/<top>``, with ``_<variant>``, ``_large`` or ``_small`` appended
where it applies. Give ``BUILD=<folder>`` to use another folder in place of
``build``. Each result folder holds the netlist,
``summary.txt``, the worst endpoints (``endpoints.rpt``), the five worst paths
in full (``paths.rpt``), the worst path into each clock
(``clock_<clock>.rpt``), the latest paths of the layout estimate
(``estimate.rpt``), the cell usage and the log. ``summary.txt`` gives the
worst slack with ideal clocks for the design and for each clock, and the worst
slack of the layout estimate for the design.

To synthesize one module with the file lists of its unit::

   make synth-unit UNIT=prot TOP=az_prot

``UNIT`` selects the sources (``rtl/common/common.f`` and
``rtl/<unit>/<unit>.f``, and for ``prot`` also ``rtl/epbuf/epbuf.f``) and the
constraints (``syn/units/<top>.sdc`` where it exists, else
``syn/units/<unit>.sdc``). To synthesize another build of a unit, give its
parameters and a name for the result folder::

   make synth-unit UNIT=prot TOP=az_prot PARAMS="GEN2_EN=0 IN_EPS=4 OUT_EPS=4 BUF_BANKS=1" VARIANT=small

To synthesize the whole design at the large and the small build, with
``syn/az_usb3_dev.sdc``::

   make synth

A run fails if the sources, the libraries or the constraints can't be read,
or if no path is timed. A missed clock does not fail the run. It shows as
``setup failed`` in ``summary.txt`` and on the last line of the log.

Reading the results
-------------------

Synthesis trades spare time for area, so a unit that meets its clock shows a
small positive slack, and a slack near zero is not a warning in itself. Two
slacks are given for each run:

* the layout estimate, which includes estimated wires, the clock tree and port
  buffers, and which synthesis builds against;
* ideal clocks, with wire loads from fan-out alone.

The second can be negative where the first is met. Such paths are listed below
and must be checked again after placement.

Unit constraints
----------------

A unit is timed alone with its own clock on its clock port. Ports that face
another unit get a quarter of the period on each side, because the other unit
drives or captures them from its own registers. Ports that are also ports of
the chip keep the budgets of the chip constraints: 60% of the core period for
APB, AXI and the interrupt, and 50% of the link period for the PHY. Resets are
false paths before layout, because they are unbuffered until then, and the
asynchronous LFPS input goes straight to a synchronizer. The bridge and the
elastic buffer cut the paths between their clocks. The bridge ports have no
delays, so only its paths between registers of one domain are timed.

Results
-------

Every row was measured with the make target in its first column. The rows of
both builds (``make synth``) were measured on the current RTL, in which the
endpoint table selects among counts worked out from registers (see below),
and the unit rows on earlier revisions of their units, before bulk streams
and this release's changes. The rows of the receive descrambler and the
protocol layer are of the current RTL. The small build of the protocol layer took the parameters
of the example above.

======================================================== =============== ========= ========= ======== =========
Make target                                              Clock           Slack,    Slack,    Cells    Area
                                                                         estimate  ideal
======================================================== =============== ========= ========= ======== =========
``synth-unit UNIT=prot TOP=az_prot``                     1,739           34.9      -14.5     80,107   37,870.5
``synth-unit UNIT=prot TOP=az_prot ... VARIANT=small``   1,739           2.8       31.6      28,939   17,454.6
``synth-unit UNIT=ltssm TOP=az_ltssm``                   3,200           820.3     788.9     391      52.3
``synth-unit UNIT=ltssm TOP=az_ltssm_os``                3,200           987.6     936.0     1,330    166.6
``synth-unit UNIT=ltssm TOP=az_lfps``                    3,200           1,371.8   1,491.5   341      48.9
``synth-unit UNIT=ltssm TOP=az_timebase``                3,200           2,189.0   2,198.4   30       4.6
``synth-unit UNIT=rx TOP=az_rx_align``                   3,200           1,407.4   1,373.1   920      138.7
``synth-unit UNIT=rx TOP=az_rx_8b10b_dec``               3,200           1,395.5   1,370.5   727      77.7
``synth-unit UNIT=rx TOP=az_rx_elastic``                 3,200           522.6     378.9     3,561    506.2
``synth-unit UNIT=rx TOP=az_rx_descramble``              3,200           642.9     588.0     1,550    200.8
``synth-unit UNIT=tx TOP=az_tx_path``                    3,200           726.4     615.4     1,486    223.5
``synth-unit UNIT=link TOP=az_link_rx``                  3,200           190.0     384.4     3,501    551.6
``synth-unit UNIT=link TOP=az_link_tx``                  3,200           665.7     683.1     3,476    543.2
``synth-unit UNIT=link TOP=az_link_retry``               3,200           1,320.8   1,457.6   1,669    277.6
``synth-unit UNIT=link TOP=az_link_pm``                  3,200           1,967.9   1,980.1   157      18.5
``synth-unit UNIT=link TOP=az_link_bridge``              1,739 and 3,200 431.6     424.8     22,101   3,353.9
``synth-unit UNIT=regs TOP=az_apb_regs``                 1,739           9.5       51.8      17,260   2,789.6
``synth-unit UNIT=regs TOP=az_errlog``                   1,739           136.6     -16.2     5,779    877.3
``synth-unit UNIT=dma TOP=az_dma``                       1,739           12.1      -11.8     40,207   6,243.0
``synth-unit UNIT=dma TOP=az_dma_desc``                  1,739           33.9      47.9      17,174   2,592.5
``synth-unit UNIT=dma TOP=az_dma_in``                    1,739           53.6      -31.5     8,420    1,268.2
``synth-unit UNIT=dma TOP=az_dma_out``                   1,739           18.1      -160.4    13,785   2,065.3
``synth-unit UNIT=dma TOP=az_axi_rd``                    1,739           285.3     197.3     834      128.0
``synth-unit UNIT=dma TOP=az_axi_wr``                    1,739           5.0       171.1     2,241    350.0
``synth-large``                                          1,739 and 3,200 35.3      -65.4     225,325  59,943.9
``synth-small``                                          1,739 and 3,200 50.6      36.5      101,096  28,731.4
======================================================== =============== ========= ========= ======== =========

The large protocol layer holds eight ``fakeram7_2048x39`` macros (26,830.9 of
its area) and the small one four (13,415.4). The whole design holds the same
macros as its protocol layer.

Both builds meet every clock by the layout estimate. With ideal clocks the
small build meets every clock and the large build misses the core clock by
65.4 ps inside the DMA's IN restart count, from ``done_ep_q`` to
``restart_q``, a module added for the rewind of refused IN streams. The run
before it gave -60.6 ps inside the DMA's stream module, from ``wr_base_q`` to
``wr_high_next_q``.
A run on the revision before the IN release was worked out once gave
-206.8 ps (large, inside the endpoint buffer) and -113.1 ps (small, inside
the DMA's OUT aligner), also in units that were not changed. The next worst
endpoint of the large build, in the descriptor engine, has a slack of
-1.8 ps, and every endpoint of the endpoint table, the receive decode and
the endpoint buffer has a slack of at least 13.2 ps. The two paths that
missed in the run before, from the DP register of the endpoint table to its
drop flag (-17.4 ps, large) and from the read pointer of the receive crossing
into the SETUP data (-55.8 ps, small), are no longer among the worst hundred
endpoints of either build. Synthesis of
the large build moved by up to about 200 ps between runs on nearly the same
RTL during this release (one run gave -39.2 ps, with its worst path into the
stream module), so a single figure says little about a margin of that size. The paths that come closest in either view, or miss,
are these. They come from runs on earlier revisions of this release, the
first six rows from one ``make synth`` run with the worst path of each clock.
The synthesis inside ``make pnr`` on the final RTL is given under Layout:

================================ =========== ======== ======== ===========================================================
Make target                      Clock       Slack    View     Path
================================ =========== ======== ======== ===========================================================
``synth-large``                  core        -65.4    ideal    ``u_dma.u_desc.u_restart.done_ep_q[0]`` to ``u_dma.u_desc.u_restart.restart_q[14][24]``
``synth-large``                  link        103.4    ideal    ``u_link_bridge.u_sync.link_status_q[5]`` to ``u_link_rx.u_dpp.queue_q[0][0]``
``synth-large``                  receive     597.7    ideal    ``u_rx_align.g_gen2.u_align_g2.ptr_q[4]`` to ``u_rx_align.g_gen2.u_align_g2.rxa_g2_data[23]``
``synth-small``                  core        36.5     ideal    ``u_prot.u_epbuf.in_ack_q[3][2]`` to ``u_dma.u_in.info_q[5][1]``
``synth-small``                  link        353.4    ideal    ``u_link_rx.u_frame.align_q[0]`` to ``u_link_rx.u_header.crc16_q[3]``
``synth-small``                  receive     764.3    ideal    ``u_rx_elastic.run_in_q`` to ``u_rx_elastic.sym_mem[48][8]``
``synth-large``                  core        -60.6    ideal    ``u_dma.g_streams.u_stream.wr_base_q`` to ``u_dma.g_streams.u_stream.wr_high_next_q[43]``
``synth-large``                  core        -17.4    ideal    ``u_prot.u_prot_ep.dp_ep_q`` to ``u_prot.u_prot_ep.g_in[13].drop_wait_q``
``synth-small``                  core        -55.8    ideal    ``u_link_bridge.u_rx_data.rd_bin_q`` to ``u_prot.u_prot_rx.prx_setup_data[50]``
``synth-large``                  core        -161.4   ideal    ``apb_paddr`` to ``u_apb_regs.g_group[23].value_q``
``synth-small``                  core        49.1     ideal    ``u_dma.u_desc.g_chan[0].take_q`` to ``u_dma.u_desc.cause_q``
``synth-large``                  core        -39.2    ideal    ``u_prot.u_prot_rx.hdr_q`` to ``u_prot.g_streams.u_prot_stream.g_slot[12].g_ep.state_q``
``UNIT=prot TOP=az_prot``        core        -14.5    ideal    ``u_prot_rx.prx_in_ep`` to ``u_epbuf.in_filled_idle_q[10][4]``
``UNIT=prot ... VARIANT=small``  core        31.6     ideal    ``reg_doorbell_stream`` to ``g_streams.u_prot_stream.g_slot[18].g_ep.refused_q``
``UNIT=regs TOP=az_apb_regs``    core        -55.7    ideal    ``apb_paddr`` to ``block_q``
``UNIT=regs TOP=az_errlog``      core        -16.2    ideal    ``err_step`` to ``err_first_detail``
``UNIT=dma TOP=az_dma_in``       core        -31.5    ideal    ``abort_ep`` to ``u_align.hold_data_q``
``UNIT=dma TOP=az_dma_out``      core        -160.4   ideal    ``wd_ready`` to ``head_meta_q``
================================ =========== ======== ======== ===========================================================

A register read takes four cycles and a write three. The setup phase
registers the address, the direction, the write data and strobes, and no
logic stands between those inputs and their flops. These registers load in
every cycle in which no transfer is held, so ``apb_psel`` and ``apb_penable``
feed only the flag that holds the transfer, and each other APB input reaches
a single flop through one multiplexer. This keeps the hold buffers that
layout puts on the inputs off the register logic. In the first access cycle
the register block decodes the error flag from the held address, and the
read pipeline (``az_apb_read``) picks, with the held address, the block word,
the error counter and one word of each group of four endpoint slots, and
registers each beside a flag that says whether the address falls in its
region. In the second it joins the flagged words into the register that
drives ``apb_prdata``, and the third completes the transfer, so a read takes
two wait states. A write is decoded from the held fields and takes effect in
its second access cycle, which completes it, so ``apb_pslverr`` leaves the
error flop for both directions.
``make synth-unit UNIT=regs TOP=az_apb_regs`` meets the core clock by
157.9 ps with ideal clocks and by 2.5 ps with the layout estimate, whose
latest path runs from the held address through the write decode to the
interrupt output flop.

The DMA computes its next address page, the ring geometry and the OUT
packet's remaining bytes a cycle ahead, compares the three limits of an IN
burst side by side with the room left in the 256-byte page kept in a
register, registers the OUT packer's input and the oldest OUT burst record,
carries the IN byte count a cycle late, and right-aligns packer input in a
stage of its own. The descriptor engine takes the IN fill space a cycle late
in its choice of ring and keeps the isochronous flags of its IN channel in
registers. The buffer keeps the OUT free counts in registers computed from
the next pointer values and each send slot's length in a register. It also
keeps two IN filled counts for each endpoint, one with and one without a DP
start in the cycle, computed from the next pointer values, and the registered
DP start picks one of them. The transmitter's DP start, which arrives late,
therefore never meets an adder in the buffer, and the endpoint table's ready
count starts a mux after a register. The buffer loads the isochronous report
fields in every cycle in which it holds no report, so the late check that the
report still waits sets only the valid flag. The
endpoint table counts a DP a cycle after it is sent, keeps its ready flags
and the count of unacknowledged packets in registers, offers ERDY from the
registered ready flag, and finds the packets left after an acknowledgement
in one subtraction from the send sequence number, so the transmitter leaves
two cycles between DPs. At the isochronous interval step the table works out
the owed share and the late count for both outcomes of the DP in hand from
registers, so the registered DP and the step only select one. An IN
acknowledgement works out each candidate window beside the compare of the
requested sequence number, which then selects one, and the release for the
buffer is worked out once from the registers of the acknowledged endpoint,
picked by the registered ACK. The SETUP data register
is loaded without looking at the end record, which comes late from the
bridge's read port. An end record below 8 bytes ends a SETUP that is never
good, so the data that it writes is never used.

The slacks moved by about 100 ps between runs as the design changed, and paths
that were met in one run failed in the next, so each figure holds for its run
only. In the ten runs of ``make synth`` made for these changes, the large
build's worst slack with ideal clocks ranged from -214.0 to -18.2 ps before
the last one, and the small build's from -108.3 to +2.2 ps, the worst paths
moving between the register read, the descriptor engine's write-back, the
endpoint table and the buffer.

The outputs to APB and AXI set the limit of the whole design, because the chip
constraints leave them 40% of the core period.

Layout
------

``make pnr`` takes each build whole through synthesis, the stock
OpenROAD-flow-scripts flow on ASAP7 with the router (``syn/pnr/config.mk``,
with the chip constraints of ``syn/az_usb3_dev.sdc``), and then checks the
result. A build passes when the flow ends, the router reports no DRC
violation, OpenSTA finds no negative setup or hold slack at the slow (WC) or
the fast (BC) corner on the routed netlist with its parasitics
(``syn/pnr/corners.tcl``), the routed netlist is proved equal to the RTL, and
the synthesized netlist, started from X, trains to U0 at full length in the
simulator with every control output known after reset
(``dv/tb/gate/az_usb3_dev_gate.sv``). Run ``make pnr-large`` or
``make pnr-small`` for one build. Results go to ``build/pnr/<build>``.

The figures below were measured by ``make pnr-large`` and ``make pnr-small``
on ten revisions of this release, on an eight-core machine shared with
other jobs, with three or four threads for the large build and two or three
for the small one. Revision D is the RTL at the start of the last round of
changes. Revision E adds the APB fields held from the setup phase, the held
stream release taken a cycle late, the buffer's IN enable that waits for the
DMA and the Gen 1 elastic buffer's partial word drop. Revision F adds the AXI
read entry and response registers that load without the valid inputs and the
abort halt of a stream ring with held completions. Revision G adds the sequence number reset after an abort of an ending stream,
which is inside the stream logic that the small build leaves out, so the
small build of revision F stands for G. Revision H adds the hand-back of a
started IN descriptor at a packet boundary and the aborted status of a
handed-back descriptor, the OUT packet voided by a disable, and the widened
LFPS receive windows. Revision I adds to H only the APB error flag decoded
from the held address in the first access cycle, with the write wait state,
and was laid out on the large build alone with ``make pnr-layout-large``,
which stops after the slack check. Revision J (commit 5fa4397) adds the Gen 1
descrambler's kind decision at TSEQ symbol 16, the OUT void packet that
issues no further burst and is left out of the length, the EP0 IN hand-back,
the hand-back before a zero-length packet, the completion of a handed-back
descriptor on an abort in the hand-back cycle and on a halt, and the channel
that starts no fetch in the cycle in which it releases its ring. Revision K
(commit 5263cbe) adds the hand-back of started stream IN descriptors with the
EOT fence in the IN channel, the OUT engine's queue of held write responses,
the halt that shows only after a handed-back descriptor's status, the drop of
parked OUT places and kept packets on every halt, the stop of a ring's
descriptors on a fetch or status write error, the EP0 halt cleared by a new
SETUP and the OUT ring that gives up its channel inside a packet. Revision L
(commit e4014ec) adds the write master's count of open bursts taken from the
registered response and a valid flag per write data entry. Revision M (commit
03d3769) is the final RTL. It adds the EP0 halt held back in the cycle of a new
SETUP, the retire of a stream IN ring's held completions on every halt and on
an error completion, with the acknowledged count set again after them, the
abort that leaves the held completions to a rewind requested before it,
``CMD.CLEAR_HALT`` taken only once the halt shows, and the no-status halt of a
parked OUT descriptor limited to its own fetch.

========== ======== ========= ========= ========= ========= ============ ============== ===========
Build      Cells    WC setup  WC hold   BC setup  BC hold   Router DRC   Equivalence    Gate-level
                    slack     slack     slack     slack     violations                  training
========== ======== ========= ========= ========= ========= ============ ============== ===========
large, D   236,033  -1.73     48.66     375.05    12.21     0            not run        not run
small, D   106,067  118.20    58.03     433.84    7.84      0            proved         U0, 679 s
large, E   234,458  -40.11    55.13     312.19    7.63      0            not run        not run
small, E   106,128  170.31    58.30     442.52    5.89      0            proved         U0, 624 s
large, F   233,418  88.64     55.63     376.42    8.20      0            proved         U0, 2,084 s
small, F   106,233  178.62    56.33     422.64    7.93      0            proved         U0, 1,158 s
large, G   232,815  0.90      52.31     365.01    19.11     0            proved         U0, 1,737 s
large, H   233,020  -21.00    49.14     373.83    9.82      0            not run        not run
small, H   108,724  164.10    56.55     424.20    9.42      0            proved         U0, 850 s
large, I   233,615  49.33     53.38     376.95    10.14     0            not run        not run
large, J   234,713  62.64     51.90     364.75    13.83     0            proved         U0, 996 s
small, J   109,262  165.83    58.31     423.82    13.29     0            proved         U0, 447 s
large, K   236,077  -8.23     56.82     353.67    13.17     0            not run        not run
small, K   110,974  205.23    57.90     436.78    10.53     0            proved         U0, 661 s
large, L   236,263  -2.45     43.12     323.64    10.62     0            not run        not run
small, L   110,801  205.01    59.28     440.99    14.50     0            not run        not run
large, M   239,531  73.20     50.57     358.75    9.87      0            proved         U0, 1,075 s
small, M   111,561  177.72    54.13     427.09    12.78     0            proved         U0, 394 s
========== ======== ========= ========= ========= ========= ============ ============== ===========

The cell counts are those of synthesis, and the gate-level times are wall
times on the loaded machine. A revision that misses a corner stops at the
slack check, so its routed netlist is neither proved nor run. Revision D
missed setup at the slow corner on the path from ``apb_psel`` to the
register block's held address, and revision E on the path from
``axi_rvalid`` to the AXI read entry's data flops (with ``axi_bvalid`` to the
response error flag at -16.50 ps and the ``axi_wdata`` outputs at
-11.74 ps). Each path holds a few cells of logic and up to about 780 ps of
the hold buffers that layout puts on every input, because the capturing
flop's clock arrives about 300 ps after the port's reference while the
minimum input delay is 5% of the period, and a valid or select input that
enabled many flops carried the buffers of its shortest sink to all of them.
Revision F keeps those inputs off wide enables. A layout of the APB change
alone had +222.06 ps on its worst APB input path, from ``apb_paddr`` to the
error flag that its small decode sets in the setup phase, and on revision G
that same path is the worst of the design at +0.90 ps, and on revision H
it misses by 21.00 ps, the only failing endpoint (next worst ``axi_wlast``,
+76.96 ps). The slow-corner setup slack of the large build is the smallest
figure in the table and moves by about 100 ps between revisions that do not
touch its path: revision G, which changed only the stream logic, has
+0.90 ps against +88.64 ps for revision F. From revision I on, the error
flag is decoded from the held address in the first access cycle, so every
APB input reaches a single flop with no logic before it, and the large build
meets the slow corner by 49.33 ps (I) and 62.64 ps (J). Revision K missed
it by 8.23 ps from ``axi_bvalid`` to the write master's count of open bursts
and by 7.05 ps from ``axi_wready`` to its count of write data entries, again
with about 800 ps of hold buffers on each input. Revision L takes both counts
off those inputs and misses by 2.45 ps on the ``axi_wdata`` outputs, whose
write data entry is selected by a read pointer that fans out to every data
bit. The small build of revision L stopped before its equivalence and
gate-level runs finished, when the layout of the next revision began. The
final revision M meets both corners on both builds, the large build by
73.20 ps, with the ``axi_wdata`` output paths unchanged from L, which shows
again how far this figure moves between runs.

The crossing paths bounded by ``syn/pnr/corners.tcl`` have, at the slow
corner, 408.49 ps of max-delay slack (core to link clock) and 65.86 ps of
min-delay slack (receive to link clock) on the large build of revision F and
464.86 and 63.10 ps on the small build, and 1,118.51 and 29.24 ps, and
1,144.67 and 28.66 ps at the fast corner. On revision H they are 389.61 and 62.18 ps (large) and 333.84 and
66.21 ps (small, phy_tx_clk to core_clk for the minimum), and 1,109.25 and
28.55 ps, and 1,084.51 and 29.59 ps at the fast corner. On revision J they are 402.95 and
66.26 ps (large) and 338.29 and 65.92 ps (small), and 1,116.72 and 27.80 ps,
and 1,091.37 and 29.68 ps at the fast corner, and on revision I (large)
361.98 and 66.15 ps, and 1,097.33 and 29.23 ps. On revision K they are 348.52
and 65.30 ps (large) and 427.49 and 64.65 ps (small), and 1,091.93 and
29.56 ps, and 1,128.53 and 28.97 ps at the fast corner. On revision L they are
389.68 and 63.14 ps (large) and 413.13 and 65.34 ps (small), and 1,117.49 and
28.64 ps, and 1,123.36 and 29.31 ps. On revision M they are 374.37 and
62.12 ps (large) and 406.00 and 66.08 ps (small), and 1,097.70 and 28.25 ps,
and 1,122.71 and 29.56 ps at the fast corner.

The synthesis runs inside these targets gave, with ideal clocks on the core,
link and receive clocks, -149.2, -51.9 and +360.7 ps (large, D) and
+10.0, +156.5 and +794.2 ps (small, D); -69.9, -101.2 and +409.7 ps (large, E)
and +9.0, +77.3 and +606.6 ps (small, E); -37.6, +93.0 and +500.2 ps (large,
F) and -62.2, +65.7 and +715.6 ps (small, F); -157.9, +31.1 and +419.0 ps
(large, G); -9.7, +12.3 and +416.8 ps (large, H) and -168.1, +80.5 and
+746.8 ps (small, H); -118.1, -256.2 and +633.5 ps (large, I); and -75.0,
-35.8 and +394.7 ps (large, J) and +7.1, -52.2 and +907.8 ps (small, J);
-136.2, -21.5 and +398.1 ps (large, K) and -5.8, -41.3 and +654.5 ps
(small, K); -230.7, -42.7 and +477.3 ps (large, L) and +22.0, +82.5 and
+887.3 ps (small, L); and -287.6, +19.2 and +408.9 ps (large, M) and +13.8,
+25.3 and +748.7 ps (small, M). The worst core paths were the DMA's IN
restart count (large, D,
F and H), the protocol receiver's NRDY hold (large, G), the AXI write data
outputs (small, F) and the IN channel's take pointer into the OUT engine's
segment registers (small, H), the OUT aligner's pad stage (large, I) and
the buffer's IN acknowledgement count into the IN engine's parked byte
counts (large, J), the select of the stream restart count that sets it
again after an aborted status (large, M), and the engine's descriptor byte
count into the stream restart logic's load offset (small, M). Those of
revisions E, K and L were not recorded. The link clock misses of K and L
(large and small) were not traced. None of the link or bridge logic changed
from H to M. The link clock
misses of revisions I and J run from the crossing FIFO memories of the
bridge through the read selection into the link transmitter's frame and
CRC logic (large, I, and small, J), bounded by the core period as every
crossing path is, and from the link receiver's frame alignment into its DPP
queue (large, J).
Every run met the layout estimate of synthesis but the large build of
revision M, which missed it by 4.9 ps and met both corners after layout.

The RTL holds x constants and indexed reads that it leaves undefined out of
range (the findings of the reference list them), so the equivalence check lets
an x of the RTL take any value in the netlist. It proves the registers free
(not paired one to one) from power-up, and it does not look for glitches on
clocks and resets.
