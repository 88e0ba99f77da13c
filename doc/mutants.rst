Mutation tests
==============

A mutant is a one-line fault in the RTL, such as ``&&`` turned into ``||`` or
an ``if`` condition negated. Each one is run against the unit test that should
catch it. A mutant that the test fails to catch points at a missing check in
the testbench, or at a line whose change makes no difference.

These are deliberate test bugs. Each is applied to a copy of ``rtl/``,
``dv/`` and ``tools/`` in the build folder, never to the repository and never
through a switch in the design.

Running the mutants
-------------------

``make mutants`` runs every row of the units in CI and ends with a line
``N passed, N failed``, in which a killed mutant counts as passed. It exits
non-zero while any row survives without a waiver, or cannot run. To run a few
rows, or to keep the copies elsewhere, call the runner directly::

   python3 dv/mutants/run.py --ids M12 M15 --build /tmp/mutants --jobs 2

For each row the runner copies the sources to ``BUILD/mutants/ID/src``,
checks that the old text is still on its line, replaces it with the new text
and runs the named test alone with ``dv/bin/run_tests.py`` from the copy, which
builds the copy once in the simulator and runs that test only. If the old text
has moved, the nearest line that holds it is used and the result says so. The
result is one of the following.

=========== =============================================================== ========
Result      Meaning                                                         Counts as
=========== =============================================================== ========
killed      the test failed on a check, an assertion or its cycle watchdog  passed
equivalent  the test passed, and eqy proved the mutated module equal to the passed
            original
survived    the test passed                                                 failed
waived      survived, with a reason in ``dv/mutants/waivers.tsv``           failed,
                                                                            exit 0
no-build    the copy does not build, or the test failed with no report from failed
            a check, an assertion or the watchdog
line gone   the old text is no longer in the file                           failed
time-out    the test ran past its wall-clock limit                          failed
crash       the simulator ended on a signal                                 failed
=========== =============================================================== ========

A build error, a wall-clock time-out or a crash is never a kill. A failed run
counts as killed only when its log holds an error line of a check, an
assertion or the watchdog. A run whose log names the mutated line, or that has
no result at all, is a build error. A row that does not build, or whose line
is gone, is removed from the table with a note in this document, and a later
draw adds a row in its place.

Drawing the lines
-----------------

``dv/mutants/draw.py`` draws the lines and appends them to
``dv/mutants/mutants.tsv``. The table is committed before any run, and later
draws only add rows. For each unit the script lists the lines that carry
logic, splits them into control and data, shuffles each list with ``shuf``
fed from a fixed seed (``aizawl-usb3-mutants``) and takes the first lines of
each. The same seed and the same sources give the same draw.

The pool leaves out comments, declarations without a value, port connections,
loop headers, generate labels and the reset branch of every register. A line
is control when it is an ``if`` or ``case`` condition, or when it sets a
one-bit signal or a state register. Lines inside functions and every other
assignment are data.

Each line gets one fault, chosen with ``shuf`` from the operators below that
apply to it. The list is fixed. Bit selects, replication counts and sized
constants other than ``1'b0`` and ``1'b1`` are left alone.

============ ===================== ============
Operator     Old                   New
============ ===================== ============
eq, ne       ``==``, ``!=``        ``!=``, ``==``
and, or      ``&&``, ``||``        ``||``, ``&&``
lt, gt       ``<``, ``>``          ``<=``, ``>=``
le, ge       ``<=``, ``>=``        ``<``, ``>``
one, zero    ``1'b1``, ``1'b0``    ``1'b0``, ``1'b1``
add, sub     ``+``, ``-``          ``-``, ``+``
bitand       ``&``                 ``|``
bitor        ``|``                 ``&``
invert       ``~``                 removed
xor          ``^``                 ``|``
not          ``!``                 removed
if           ``if (c)``            ``if (!(c))``
============ ===================== ============

Shares
~~~~~~

The 30 mutants are split across the units by their lines of code (blank and
comment lines left out), with half of them in control logic.

=========== ============================================ ======= ==== ==== =================
Unit        Files                                        Lines   Ctrl Data Status
=========== ============================================ ======= ==== ==== =================
rx          ``rtl/rx``                                   917     1    2    in CI
tx          ``rtl/tx``                                   556     1    1    in CI
link        ``az_link_rx``, ``az_link_bridge``,          1,487   2    2    in CI
            ``az_crc5``, ``az_crc16``, ``az_crc32``,
            ``az_link_err_count``
linktx      ``az_link_tx``, ``az_link_retry``            812     1    1    in CI
prot        ``rtl/prot``                                 1,673   3    2    in CI
epbuf       ``rtl/epbuf``                                545     1    1    in CI
dma         ``rtl/dma``                                  2,144   3    4    in CI
regs        ``rtl/regs``                                 773     1    1    in CI
ltssm       ``rtl/ltssm``                                940     2    1    in CI
Total                                                    9,847   15   15
stream      ``az_prot_stream``, ``az_dma_stream``        991     2    2    in CI, added
rest        the 38 files listed below                            8    8    in CI, added
=========== ============================================ ======= ==== ==== =================

The stream modules were written after the 30 rows were drawn, so four rows
were added for them with ``python3 dv/mutants/draw.py stream`` (M33 to M36),
two in control logic. They name ``stream_prot_random`` and
``stream_dma_random`` from ``dv/unit/stream/tests.list``.

The link transmit share was drawn with ``python3 dv/mutants/draw.py linktx``
once the link transmit unit tests passed, as M29 and M30, which name
``linktx_retry`` from ``dv/unit/linktx/tests.list``.

The training unit's first rows name top-level tests from
``dv/tests/top.list``: ``td7_1_1_bringup_large`` for M27 and
``recovery_counts_large`` for M26. M32 names ``lfps_scd_tx`` of the LFPS
engine's unit tests. Every named test passes on the unmutated design, and
the ltssm rows run in CI with the others.

Files without a row
~~~~~~~~~~~~~~~~~~~

Many files were written or split after the first draw, and others got no line
in it, so a further draw of 16 rows covers every RTL file that had no row. Run
it with ``python3 dv/mutants/draw.py rest``. Its pool lists these files by
name in ``draw.py``, so a later split does not change it:

* ``rtl/common``: ``az_async_fifo``, ``az_ram_sp``, ``az_reset_sync``,
  ``az_round_robin``, ``az_sync_bit``, ``az_sync_pulse``
* ``rtl/dma``: ``az_axi_rd``, ``az_dma``, ``az_dma_align``
* ``rtl/epbuf``: ``az_secded_enc``
* ``rtl/link``: ``az_crc5``, ``az_crc16``, ``az_crc32``, ``az_link_bridge``,
  ``az_link_err_count``, ``az_link_err_first``, ``az_link_pm``,
  ``az_link_session``, ``az_link_tx``
* ``rtl/ltssm``: ``az_lbpm``, ``az_ltssm_lp``, ``az_ltssm_ssp``,
  ``az_timebase``
* ``rtl/prot``: ``az_lmp``, ``az_prot``, ``az_prot_tx``
* ``rtl/regs``: ``az_errlog``, ``az_irq``
* ``rtl/rx``: ``az_rx_align``, ``az_rx_align_g2``, ``az_rx_descramble_g2``,
  ``az_rx_elastic_g2``, ``az_rx_event_merge``
* ``rtl/top``: ``az_usb3_dev``
* ``rtl/tx``: ``az_tx_8b10b_enc``, ``az_tx_block``, ``az_tx_path``,
  ``az_tx_scramble_gen2``

The line rules above are unchanged and do not exclude the RAM wrapper or the
clock gate. The clock gate (``az_clock_gate``) alone is left out, because no
module instantiates it, so no test can reach a fault in it. ``az_sync_bit``
has no line that the rules take, so it is in the pool but cannot be drawn.
The draw has its own seed, ``aizawl-usb3-mutants-rest``, and the same
operators. It took 8 control and 8 data lines from the 1,281 candidate lines
(886 control) as M37 to M52, with the unit name ``rest``. ``draw.py`` names a
test for every file of the pool and stops if one is missing from its list.
The 16 rows were committed before any of them was run.

Results
-------

The results are those of ``make mutants`` in the ``.ci/run`` of this release
on an eight-core machine, which took 26 s and 139 CPU seconds on six jobs: of
the 50 rows, 49 were killed and one proved equivalent. The line of each row
is the line that was run.

.. list-table::
   :header-rows: 1
   :widths: 5 6 16 7 30 30 12 8

   * - Id
     - Unit
     - Line
     - Kind
     - Old
     - New
     - Test
     - Result
   * - M01
     - rx
     - ``az_rx_elastic.v:254``
     - control
     - ``wire write_word = rxd_valid && !recentre_q && !recentre_start;``
     - ``wire write_word = rxd_valid || !recentre_q && !recentre_start;``
     - rx_slow
     - killed
   * - M02
     - rx
     - ``az_rx_descramble.v:222``
     - data
     - ``os_left = os_left - {{(OS_COUNT_W - 1) {1'b0}}, 1'b1};``
     - ``os_left = os_left - {{(OS_COUNT_W - 1) {1'b0}}, 1'b0};``
     - rx_slow
     - killed
   * - M03
     - rx
     - ``az_rx_8b10b_dec.v:178``
     - data
     - ``(four == 4'b0001 && (six == 6'b110100 || six == 6'b101100 || six == 6'b011100 || k28));``
     - ``(four == 4'b0001 || (six == 6'b110100 || six == 6'b101100 || six == 6'b011100 || k28));``
     - rx_errors
     - killed
   * - M04
     - tx
     - ``az_tx_scramble.v:77``
     - control
     - ``txs_in_os = 1'b0;``
     - ``txs_in_os = 1'b1;``
     - tx_link
     - equivalent
   * - M05
     - tx
     - ``az_tx_gearbox.v:84``
     - data
     - ``txg_residue_bytes_d = txg_residue_bytes_q + 1'b1;``
     - ``txg_residue_bytes_d = txg_residue_bytes_q - 1'b1;``
     - tx_training
     - killed
   * - M06
     - link
     - ``az_link_rx_dpp.v:303``
     - control
     - ``if (end_in_hold) begin``
     - ``if (!(end_in_hold)) begin``
     - link_rx_errors
     - killed
   * - M07
     - link
     - ``az_link_rx_header.v:216``
     - control
     - ``hdr_bad_q <= 1'b0;``
     - ``hdr_bad_q <= 1'b1;``
     - link_rx_errors
     - killed
   * - M08
     - link
     - ``az_link_rx_dpp.v:308``
     - data
     - ``push_entry1 = {1'b1, 3'd0, 29'd0, end_status};``
     - ``push_entry1 = {1'b0, 3'd0, 29'd0, end_status};``
     - link_rx_errors
     - killed
   * - M09
     - link
     - ``az_link_rx_header.v:244``
     - data
     - ``hdr_count_q <= hdr_count_q + 2'd1;``
     - ``hdr_count_q <= hdr_count_q - 2'd1;``
     - link_rx_errors
     - killed
   * - M10
     - prot
     - ``az_prot_ep.v:325``
     - control
     - ``retry_q <= 1'b1;``
     - ``retry_q <= 1'b0;``
     - prot_bulk_out
     - killed
   * - M11
     - prot
     - ``az_prot_ctrl.v:102``
     - control
     - ``status_flow_q <= 1'b1;``
     - ``status_flow_q <= 1'b0;``
     - prot_control
     - killed
   * - M12
     - prot
     - ``az_prot_ep.v:344``
     - control
     - ``if (out_cmd_stall) begin``
     - ``if (!(out_cmd_stall)) begin``
     - prot_ep_stall
     - killed
   * - M13
     - prot
     - ``az_prot_rx.v:122``
     - data
     - ``wire [15:0] out_exists = 16'hFFFF >> (15 - OUT_EPS);``
     - ``wire [15:0] out_exists = 16'hFFFF >> (15 + OUT_EPS);``
     - prot_bulk_out
     - killed
   * - M14
     - prot
     - ``az_prot_rx.v:121``
     - data
     - ``wire [15:0] in_exists = 16'hFFFF >> (15 - IN_EPS);``
     - ``wire [15:0] in_exists = 16'hFFFF >> (15 + IN_EPS);``
     - prot_bulk_in
     - killed
   * - M15
     - epbuf
     - ``az_secded_dec.v:57``
     - control
     - ``wire syndrome_in_range = (syndrome < 6'd39);``
     - ``wire syndrome_in_range = (syndrome <= 6'd39);``
     - prot_ecc_triple
     - killed
   * - M16
     - epbuf
     - ``az_epbuf.v:399``
     - data
     - ``in_send_q[ep] <= (!in_enable_q[ep]) ? {PTR_W{1'b0}} : in_fill_q[ep];``
     - ``in_send_q[ep] <= (!in_enable_q[ep]) ? {PTR_W{1'b1}} : in_fill_q[ep];``
     - prot_bulk_in
     - killed
   * - M17
     - dma
     - ``az_dma_desc_chan.v:329``
     - control
     - ``flushing_q <= 1'b0;``
     - ``flushing_q <= 1'b1;``
     - dma_transfer
     - killed
   * - M18
     - dma
     - ``az_dma_out.v:486``
     - control
     - ``if (!seg_empty) begin``
     - ``if (seg_empty) begin``
     - dma_transfer
     - killed
   * - M19
     - dma
     - ``az_axi_wr.v:124``
     - control
     - ``end else if (axi_awready) begin``
     - ``end else if (!(axi_awready)) begin``
     - dma_transfer
     - killed
   * - M20
     - dma
     - ``az_dma_out.v:231``
     - data
     - ``wire [8:0] step_end = {1'b0, addr_low_q} + step_q;``
     - ``wire [8:0] step_end = {1'b0, addr_low_q} - step_q;``
     - dma_transfer
     - killed
   * - M21
     - dma
     - ``az_dma_out.v:432``
     - data
     - ``wire [PTR_W-1:0] data_used = data_wr_q - data_rd_q;``
     - ``wire [PTR_W-1:0] data_used = data_wr_q + data_rd_q;``
     - dma_transfer
     - killed
   * - M22
     - dma
     - ``az_dma_desc_chan.v:431``
     - data
     - ``assign fetch_beats = {2'b00, fetch_count_q, 1'b0};``
     - ``assign fetch_beats = {2'b00, fetch_count_q, 1'b1};``
     - dma_transfer
     - killed
   * - M24
     - regs
     - ``az_apb_regs.v:434``
     - control
     - ``link_req_valid_q <= 1'b0;``
     - ``link_req_valid_q <= 1'b1;``
     - regs_large
     - killed
   * - M25
     - regs
     - ``az_apb_ep_regs.v:99``
     - data
     - ``((SLOT_EP <= IN_EPS) ? 1 : 0);``
     - ``((SLOT_EP < IN_EPS) ? 1 : 0);``
     - regs_large
     - killed
   * - M26
     - ltssm
     - ``az_ltssm_next.v:249``
     - control
     - ``end else if (ts_rx_done && ts2_tx_done) begin``
     - ``end else if (ts_rx_done || ts2_tx_done) begin``
     - recovery_counts_large
     - killed
   * - M27
     - ltssm
     - ``az_ltssm_os_rx.v:257``
     - control
     - ``end else if (pos == 4'd5) begin``
     - ``end else if (pos != 4'd5) begin``
     - td7_1_1_bringup_large
     - killed
   * - M29
     - linktx
     - ``az_link_retry.v:248``
     - control
     - ``lrty_pending_q <= 1'b0;``
     - ``lrty_pending_q <= 1'b1;``
     - linktx_retry
     - killed
   * - M30
     - linktx
     - ``az_link_retry.v:235``
     - data
     - ``resend_q <= {HSEQ_W{1'b0}};``
     - ``resend_q <= {HSEQ_W{1'b1}};``
     - linktx_retry
     - killed
   * - M31
     - dma
     - ``az_dma_in.v:450``
     - data
     - ``ret_remain_q <= ret_remain_q - {5'd0, beat_count};``
     - ``ret_remain_q <= ret_remain_q + {5'd0, beat_count};``
     - dma_transfer
     - killed
   * - M32
     - ltssm
     - ``az_lfps.v:192``
     - data
     - ``gen_bit_q <= gen_bit_q + 2'd1;``
     - ``gen_bit_q <= gen_bit_q - 2'd1;``
     - lfps_scd_tx
     - killed
   * - M33
     - stream
     - ``az_prot_stream.v:517``
     - control
     - ``if (event_hit && event_verdict == VERDICT_REFUSE) begin``
     - ``if (!(event_hit && event_verdict == VERDICT_REFUSE)) begin``
     - stream_prot_random
     - killed
   * - M34
     - stream
     - ``az_dma_stream.v:584``
     - control
     - ``if (want_load[scan] && stream_ring[scan]) begin``
     - ``if (!(want_load[scan] && stream_ring[scan])) begin``
     - stream_dma_random
     - killed
   * - M35
     - stream
     - ``az_prot_stream.v:197``
     - data
     - ``wire [15:0] in_exists = 16'hFFFF >> (15 - IN_EPS);``
     - ``wire [15:0] in_exists = 16'hFFFF >> (15 + IN_EPS);``
     - stream_prot_random
     - killed
   * - M36
     - stream
     - ``az_dma_stream.v:232``
     - data
     - ``{reg_ep_in_ring_size[32*ring+5+:27], 1'b0, log2_q[ring]} :``
     - ``{reg_ep_in_ring_size[32*ring+5+:27], 1'b1, log2_q[ring]} :``
     - stream_dma_random
     - killed
   * - M37
     - rest
     - ``az_axi_rd.v:92``
     - control
     - ``wire take = take_fetch | take_data;``
     - ``wire take = take_fetch & take_data;``
     - dma_transfer
     - killed
   * - M38
     - rest
     - ``az_link_tx_frame.v:282``
     - control
     - ``end else if (start_hdr) begin``
     - ``end else if (!(start_hdr)) begin``
     - linktx_basic
     - killed
   * - M39
     - rest
     - ``az_ltssm_lp.v:110``
     - control
     - ``assign u2_enabled = (u2_value_q != 8'd0) && (u2_value_q != U2_TIMER_OFF);``
     - ``assign u2_enabled = (u2_value_q == 8'd0) && (u2_value_q != U2_TIMER_OFF);``
     - lp_u2_timer
     - killed
   * - M40
     - rest
     - ``az_lbpm.v:171``
     - control
     - ``if (rx_fall) begin``
     - ``if (!(rx_fall)) begin``
     - lfps_lbpm_rx_gap
     - killed
   * - M41
     - rest
     - ``az_link_pm.v:152``
     - control
     - ``wire pending_known = rx_settle_q == SETTLE_LAST;``
     - ``wire pending_known = rx_settle_q != SETTLE_LAST;``
     - link_pm_packet_pending
     - killed
   * - M42
     - rest
     - ``az_rx_elastic_g2.v:314``
     - control
     - ``end else if (rd_read && rd_entry[E_SKPEND]) begin``
     - ``end else if (!(rd_read && rd_entry[E_SKPEND])) begin``
     - rx_g2_slow
     - killed
   * - M43
     - rest
     - ``az_link_tx_timers.v:84``
     - control
     - ``{{(TIMER_W - KEEPALIVE_W) {1'b0}}, keepalive_q} == KEEPALIVE_LAST;``
     - ``{{(TIMER_W - KEEPALIVE_W) {1'b1}}, keepalive_q} == KEEPALIVE_LAST;``
     - linktx_timers
     - killed
   * - M44
     - rest
     - ``az_link_tx_frame.v:318``
     - control
     - ``gen_valid = 1'b1;``
     - ``gen_valid = 1'b0;``
     - linktx_basic
     - killed
   * - M45
     - rest
     - ``az_dma_align.v:67``
     - data
     - ``wire [3:0] place = hold_count_q + {1'b0, stage_pad_q};``
     - ``wire [3:0] place = hold_count_q - {1'b0, stage_pad_q};``
     - dma_transfer
     - killed
   * - M46
     - rest
     - ``az_round_robin.v:16``
     - data
     - ``if (bits[bit_index]) first_set = {1'b1, bit_index[4:0]};``
     - ``if (bits[bit_index]) first_set = {1'b0, bit_index[4:0]};``
     - stream_prot_random
     - killed
   * - M47
     - rest
     - ``az_link_tx_frame.v:380``
     - data
     - ``wire [WORDS_W-1:0] offer_words = offer_len[LEN_W-1:2] +``
     - ``wire [WORDS_W-1:0] offer_words = offer_len[LEN_W-1:2] -``
     - linktx_gen2_dpp_odd
     - killed
   * - M48
     - rest
     - ``az_link_pm.v:315``
     - data
     - ``lpm_err_event <= {ERR_CLASSES{1'b0}};``
     - ``lpm_err_event <= {ERR_CLASSES{1'b1}};``
     - link_pm_accept
     - killed
   * - M49
     - rest
     - ``az_prot_tx.v:504``
     - data
     - ``inflight_q <= inflight_q + {2'd0, issue} - {2'd0, epb_in_rdata_valid};``
     - ``inflight_q <= inflight_q + {2'd0, issue} + {2'd0, epb_in_rdata_valid};``
     - prot_iso_itp_race
     - killed
   * - M50
     - rest
     - ``az_rx_align_g2.v:175``
     - data
     - ``hist_bad = {{(HIST_COUNT_W - 1) {1'b0}}, !header_valid};``
     - ``hist_bad = {{(HIST_COUNT_W - 1) {1'b0}}, header_valid};``
     - rx_g2_lock
     - killed
   * - M51
     - rest
     - ``az_reset_sync.v:18``
     - data
     - ``chain_q <= {chain_q[STAGES-2:0], 1'b1};``
     - ``chain_q <= {chain_q[STAGES-2:0], 1'b0};``
     - link_bridge_seed1
     - killed
   * - M52
     - rest
     - ``az_link_tx_frame.v:170``
     - data
     - ``{{(WORDS_W - 1) {1'b0}}, rty_hdr_len[1:0] != 2'b00};``
     - ``{{(WORDS_W - 1) {1'b1}}, rty_hdr_len[1:0] != 2'b00};``
     - linktx_basic
     - killed

Survivors
~~~~~~~~~

The first run left six rows alive. Each was handled as follows, and the table
above shows the test that catches each row now.

M10, M14 and M16 were caught by another test of the same list, which the
table names instead: ``prot_bulk_out`` for M10 (the first test was
``prot_bulk_in``), and ``prot_bulk_in`` for M14 and M16 (the first test was
``prot_bulk_out``).

M12 negates the STALL command of an OUT endpoint. No test gave an OUT endpoint
a command, so ``prot_ep_stall`` was added. It sends RESET_SEQ, STALL and
CLEAR_STALL with RESET_SEQ to OUT endpoint 4 and checks STALLED, SEQ, the
STALL answer to a data packet and the ACK once the halt is cleared.

M15 lets syndrome 39 count as a correctable single error. Only one-bit and
two-bit errors were injected, so ``prot_ecc_triple`` was added. It flips data
bits 0, 1 and 26 of one IN buffer word (Hamming positions 3, 5 and 33), which
gives syndrome 39 with odd parity. No bit of the word sits at position 39, so
the test expects the DPP to be poisoned and one uncorrectable count.

Of the ltssm rows, M26 and M28 survived their first run with the bring-up
test, and M28 was waived until its line went (see Removed rows). M26 lets
Recovery.Configuration end on either of its two counts. The
bring-up test has no Recovery, so ``recovery_counts`` was added. In its first
Recovery the host sends two TS2 and then 48 TS1, which last longer than 16 TS2.
The mutant sent idle symbols while the host had sent no TS2 since the TS1, and
the check of eight consecutive TS2 before the first idle symbol failed.

M29 sets ``lrty_pending_q`` in the cycle of ``ltssm_link_init`` or of a rate
change instead of clearing it. That pulse comes only on entry to Polling, warm
reset or hot reset, and the rate changes only while the link is down, so the
link is not active and the next cycle clears the flag before any header or
LRTY can be offered. The row was waived until the retry proof's concurrent
checker was bound into the link transmit unit tests. That checker holds the
unit's LRTY request to its reference in every cycle (``a_lrty``), so the
one-cycle request of the fault now fails ``linktx_retry``.

M04 sets the default of ``txs_in_os`` in ``az_tx_scramble`` to 1. The
variable is written on every path before it is read, so the change cannot be
seen. eqy proved every partition of ``az_tx_scramble`` with the fault equal
to the original, with its registers matched by name and the SAT strategy at
depth 5. The proof is
listed in ``dv/mutants/equivalent.tsv`` and is run again by ``make mutants``
whenever the row survives its test.

The first run of the rest draw left seven of its 16 rows alive. Three were
caught by another test of the same list, which the table names instead:

* M39 makes the U2 inactivity timer count only while its value is 0. The
  U2 timer test ``lp_u2_timer`` catches it (the first test was
  ``lp_exit_port``).
* M41 inverts ``pending_known`` of the link power manager. The packet pending
  test ``link_pm_packet_pending`` catches it through the bound checker (the
  first test was ``link_pm_accept``).
* M43 sets the upper bits of the keepalive compare, so LUP is never sent.
  ``linktx_timers`` catches it (the first test was ``linktx_basic``).

The other four needed a new test or a sharper check:

* M40 clears the idle counter of the LBPM receiver in every cycle without a
  falling edge, so a long gap never drops a message. No test had such a gap,
  so ``lfps_lbpm_rx_gap`` was added. It sends a delimiter, four bits, 4 us of
  idle, four more bits and a delimiter, then a whole byte, and expects only
  the last byte.
* M42 clears the starved flag of the Gen 2 elastic buffer in every cycle, so
  an empty read slot no longer adds a SKP word at the next SKPEND. The fill
  level usually adds one anyway, so the counts did not show it.
  ``tb_rx_g2`` now checks that the first SKP ordered set whose SKPEND leaves
  after an empty read slot carries more SKP words than were sent, unless the
  write side removed some. ``rx_g2_slow`` catches it. Of the seven Gen 2
  tests that were run with the check, six checked 16 to 115 such sets each,
  and ``rx_g2_fast`` had no empty read slot.
* M47 rounds the word count of a Gen 2 DPP down, which is used only when the
  rest of a DPP is filled with zero bytes. Every poisoned DPP in the tests had
  a length of whole words, so ``linktx_gen2_dpp_odd`` was added, with
  poisoned DPPs of 203, 13, 6 and 1,021 bytes and a good one of 41. Its
  checker expects each aborted DPP at its full length.
* M49 adds the returned reads to ``inflight_q`` of the protocol transmitter
  instead of subtracting them. The count then returns to 0 only after a
  multiple of four payload words, and the DPs of ``prot_bulk_in``,
  ``prot_bulk_in_eob``, ``prot_nump16``, ``prot_in_retry_race`` and
  ``prot_iso`` all had such lengths. ``prot_iso_itp_race``, added for the
  isochronous drop race, sends packets of 60 to 83 bytes and catches it.

Waivers
~~~~~~~

No row is waived, and ``dv/mutants/waivers.tsv`` holds none. No more than
two may be.

Removed rows
~~~~~~~~~~~~

Two rows were removed because their lines are gone, and two rows were drawn
in their place with the same seed (``python3 dv/mutants/draw.py dma ltssm``):

* M23 (``az_dma_align.v``, the mask merge of the packer) went when the
  packer's input moved into a stage register of its own to meet the core
  clock. M31 replaces it.
* M28 (``az_lfps.v``, the reset of the Polling.LFPS phase counter) went when
  the LFPS engine was rebuilt for SCD, LBPM and the exit handshakes. Its
  waiver went with it. M32 replaces it.

M32 survived its first run with ``td7_1_1_bringup_large``, which ``draw.py``
named for every LFPS engine line, because that partner answers at Gen 1 and
reads no SCD bits. ``lfps_scd_tx`` of the LFPS engine's own tests kills it,
and both the row and ``draw.py`` now name that test.

The line numbers of the rows follow the RTL. When edits move a drawn
statement, its row is set to the statement's new line, found by matching the
file at the commit that last set the row against the current file, because
the old text of several rows also appears on reset lines that the runner
would otherwise pick.
