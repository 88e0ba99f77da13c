# Aizawl-USB3

Aizawl-USB3 is a USB 3.2 Gen 2x1 device (upstream-port) controller in
Verilog-2005. It connects a PHY through a raw 32-bit SerDes interface, moves
endpoint data through a 64-bit AXI4 DMA master, and is programmed over APB4.
The design targets ASAP7 with a 575 MHz core clock and 156.25 or 312.5 MHz
link clocks.

```
 receive domain                 link domain                                       core domain

 phy_rx_data ─► align ─► 8b/10b or block lock ─► elastic ─► descramble ─► link_rx ══► bridge ══► prot_rx ─► epbuf OUT ─► dma_out ─┐
                                                 buffer        │             │                     lmp, prot_ep, prot_ctrl        ├─► AXI4
 LFPS, eidle ◄──────────► lfps, lbpm ◄──► ltssm, ltssm_lp ◄────┘         link_tx ◄══ bridge ◄══ prot_tx ◄─ epbuf IN ◄── dma_in ◄──┘
 phy_tx_data ◄── gearbox ◄── 8b/10b or 128b/132b blocks ◄── scramble ◄── tx_path ◄─┘                 apb_regs, irq, errlog ◄─► APB4
```

## Features

The following work and are covered by the top-level and unit tests listed in
[doc/verification.rst](doc/verification.rst),
[doc/verification_core.rst](doc/verification_core.rst) and
[doc/verification_errors.rst](doc/verification_errors.rst):

- Link training at Gen 1 (5 Gb/s) and, in the large build, at Gen 2
  (10 Gb/s): Polling.LFPS with SCD1, Polling.LFPSPlus with SCD2,
  Polling.PortMatch and Polling.PortConfig with LBPM, Gen 2 TSEQ, TS1, TS2,
  SYNC and SDS, the fallback to Gen 1 and the PortMatch retry, scaled and at
  full length (524,288 TSEQ at Gen 2, 65,536 at Gen 1).
- Recovery, Hot Reset from Polling and from U0, warm reset detection,
  Compliance with every pattern of both rates (CP7 and CP8 as raw bits past
  the 8b/10b encoder) and its de-emphasis or preset output, advanced by
  Ping.LFPS and left by warm reset, eSS.Disabled after a Polling timeout or
  eight failed receiver detections, eSS.Inactive with receiver detection,
  and U1, U2 and U3 with the
  LFPS exit and wake handshakes started by either side, Packet Pending
  (TD7.37) and software low-power requests under traffic, at both rates, with
  a reset of each clock domain alone in U1, U2 and U3.
- Receive front end with polarity inversion, 8b/10b decode, 128b/132b block
  lock at every bit offset and all sixteen symbol offsets, relock on SKP
  ordered sets, no error counted from electrical idle until relock, and
  elastic buffers that remove and add SKP symbols for -5,300 to +300 ppm with
  spread-spectrum clocking at both rates.
- Transmit path with SKP and SYNC scheduling, both scramblers, 8b/10b and
  128b/132b coding and their gearboxes.
- Link layer at both rates: framing with one bad symbol tolerated, a DPP
  whose DPPSTART is damaged after an accepted DPH skipped by the DPH length, CRC-5,
  CRC-16 and CRC-32, the SuperSpeedPlus sequence range and Type 1 and Type 2
  credits at Gen 2, LBAD, LRTY and resend from a four-entry retry buffer,
  PENDING_HP_TIMER, CREDIT_HP_TIMER, keepalive, and LGO_Ux acceptance and
  rejection with LAU, LXU and LPMA.
- Link/core bridge with four crossing FIFOs, and a header order checker bound
  to it in every top-level test.
- Protocol layer with the LMP exchange (Port Capability fields as USB 3.2
  places them, checked against a dual-role partner's tiebreaker values), control transfers, SetAddress with
  the TPF bit at Gen 2, bulk IN and OUT with bursts, NumP, retry, NRDY and
  ERDY, bulk streams (up to 32 per endpoint, selected by either side, with
  NoStream, Prime, abort, the end of an OUT transfer at its EOT descriptor,
  a refused OUT stream drained and unloaded, an OUT descriptor cut by an
  unload completed with its length, and a refused IN stream unloaded and
  resumed at its first unacknowledged byte), isochronous IN and OUT with ITPs, service
  intervals, each IN DP counted for the interval in which it was chosen, missed
  intervals reported and counted and late IN packets dropped, and one
  PING_RESPONSE per PING; endpoint buffers with SECDED, with single and
  double errors injected at the top level.
- DMA with descriptor rings that give up their channel while they wait for
  software, the host or a free IN fill slot (a started IN descriptor of any
  ring but an isochronous one too, at a packet boundary), stream context
  arrays, unaligned buffers, abort and error halts, and an AXI4 master with
  four bursts outstanding each way; APB registers, link power-management
  registers and events, interrupts, and an error log that counts every event
  and captures the first error of every class with its detail.

Loopback (later work) is not built. A stream IN descriptor without EOT must
hold at least an eighth of the maximum packet size
([doc/interface.rst](doc/interface.rst), Refused IN streams). Loopback, the three
failing tests of `make test`, every missed figure and the known weaknesses
are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Builds

| Parameter | Large build | Small build |
|---|---|---|
| `GEN2_EN` | 1 | 0 (no 128b/132b path, SCD or LBPM) |
| `IN_EPS`, `OUT_EPS` | 15, 15 | 4, 4 |
| `STREAMS_EN` | 1 (32 streams per bulk endpoint) | 0 |
| `BUF_BANKS` | 2 (32 KB each way) | 1 (16 KB each way) |

The top is `az_usb3_dev`. The large build reads `rtl/top/top_large.f`, and
the small build reads `rtl/top/top_small.f` and sets the parameters above.
Both lists hold the same files, and the Gen 2 logic is left out of the small
build by `GEN2_EN`.

## Running

The test command is `make ci`, which `.ci/run` calls on a clean clone.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests in the simulator |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis elaboration check for latches, loops and undriven or multiply driven nets |
| `make test-long` | full-length trainings at `TIMER_SCALE=0`, Gen 1 on both builds and Gen 2 on the large build |
| `make test-errors` | the 10,000-error runs under full traffic, outside CI |
| `make mutants` | the mutant table of [doc/mutants.rst](doc/mutants.rst) |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage with Verilator |
| `make synth` | synthesis of both builds at the slow corner |
| `make pnr` | layout of both builds, slack at both corners, equivalence of the routed netlist and a gate-level training from X (outside CI); see [doc/timing.rst](doc/timing.rst) |
| `make ci` | lint, elab, test, mutants, formal, coverage and test-long, each run whole on as many jobs as `nproc` gives cores (the full-length trainings beside the short checks on a quarter of them when there are four or more), with the wall and CPU time of each and one summary line |
| `make model` | Murphi models of the link retry and credit protocol (outside CI) |

The tools, their versions and which one runs each step are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| LGOOD_N and LCRD_X after the last symbol of a good header | 32 cycles | worst 22 (LGOOD) and 24 (LCRD) in the Gen 1 tests and 17 and 19 in the Gen 2 tests, over 68,645 headers of 446 top-level test runs (6,335 at Gen 2, 47,404 exempt behind a packet already started), including bulk traffic at -5,300 and +300 ppm with SSC; none over 32 and none unanswered | `make test` |
| Full-length training to U0 | reaches U0 | Gen 1 on both builds and Gen 2 (524,288 TSEQ) on the large build reach U0 | `make test-long` |
| Bulk IN and OUT payload at Gen 2 | 1,000 MB/s | IN 1,111.5, OUT 1,118.7, both at once 1,059.6 IN and 1,082.1 OUT (MB/s, -5,300 to -300 ppm with SSC); IN 1,111.7, OUT 1,119.4, both 1,061.3 and 1,083.7 (-4,700 to +300 ppm); 1,024-byte packets, bursts of 16, unaligned buffers, 300 ns AXI latency, 90% ready and valid | `make test` (`g2_throughput_*`) |
| 10,000 injected errors under full traffic, no payload lost, duplicated or reordered | every error gets its reaction | 10 of 12 runs pass on the final RTL (commit 03d3769): 10,000 errors at Gen 1 on each build and 10,000 at Gen 2 on the large build, in runs of 2,500, with no byte lost, duplicated or reordered in any run. Two runs of the small build fail on one reference reaction of the testbench, a CRC-5 on LGOOD that hit the host partner's advertisement after Recovery, where the device counted the LCRD order error that the link rules require ([doc/known_issues.rst](doc/known_issues.rst)); 1,996 s and 3,935 CPU seconds with `JOBS=3` beside a CI run and two layouts on an eight-core machine | `make test-errors` |
| Layout of both builds | every net routed, no DRC violation, no negative slack at either corner | both builds of the final RTL (commit 03d3769) pass whole. Large: WC setup +73.20 ps, hold +50.57 ps, BC setup +358.75 ps, hold +9.87 ps. Small: WC setup +177.72 ps, hold +54.13 ps, BC setup +427.09 ps, hold +12.78 ps. No DRC violation, crossing bounds met, routed netlists proved equal to the RTL, and the synthesized netlists train to U0 at full length from X with every control output known. Two earlier layouts of this round's repairs missed the slow corner on the large build, by 8.23 ps and 2.45 ps on AXI write paths ([doc/timing.rst](doc/timing.rst)) | `make pnr` |
| Core clock at the slow corner | 575 MHz | met after layout on both builds of the final RTL (+73.20 ps large, +177.72 ps small); with ideal clocks missed by 287.6 ps (large) and met by 13.8 ps (small) ([doc/known_issues.rst](doc/known_issues.rst)) | `make pnr` |
| Link clocks at the slow corner | 312.5 MHz | met after layout on both builds; with ideal clocks the link clock is met by 19.2 ps (large) and 25.3 ps (small) and the receive clock by 408.9 and 748.7 ps | `make pnr` |
| Line and branch coverage of `rtl/` | 90% each | 97.7% of lines (3,598 of 3,681) and 97.9% of branches (2,658 of 2,716) over the unit lists and the top-level tests of `dv/coverage/top.tests`, from 335 merged runs; 112 of 113 cover points hit, the other (the Loopback state, not built) listed ([doc/coverage.rst](doc/coverage.rst)) | `make coverage` |
| Mutants | 30 killed or proved equivalent, at most two waived | 50 rows (30 drawn across the units at first, 4 added for the stream modules and 16 drawn over the files that had none): 49 killed, 1 proved equivalent, none waived | `make mutants` |
| Formal proofs | every proof passes | 11 of 11 pass, unbounded, 244 s with the proofs side by side on six jobs (542 CPU seconds) | `make formal` |
| Murphi models | no error | all 15 runs (message and pipeline models at Gen 1 and Gen 2 parameters, and the runs with planted faults) give their expected result, in 5 minutes (measured on an earlier release; the models did not change since) | `make model` |

## CI run time

`make ci` runs every check whole and prints the wall and CPU time of each.
The last `.ci/run` on a clean clone of commit `f4555a2` (the final RTL), with
an empty `HOME`, on the eight-core machine with other jobs beside it, took
2,654 s and 12,712 CPU seconds (user plus system of every process). Every
check passed but coverage, which failed on `stream_dma_in_hand_back_random`
alone, a test that fails under Verilator only and is now listed among the
known failures of the coverage run
([doc/known_issues.rst](doc/known_issues.rst)). Its summary line counts the
three listed failing tests of `make test` as failed:

| Check | Jobs | Wall | CPU |
|---|---|---|---|
| lint | 6 | 20 s | 14 s |
| elab | 6 | 2 s | 1 s |
| mutants (50 rows) | 6 | 40 s | 103 s |
| formal (11 proofs side by side) | 6 | 244 s | 542 s |
| test-long (beside the four above) | 2 | 146 s | 136 s |
| test (811 tests) | 8 | 1,736 s | 8,431 s |
| coverage (337 runs) | 8 | 610 s | 3,480 s |

`make test` compiles each testbench configuration once for all of its lists.
The project's budget of 8,000 CPU seconds for the whole `make ci` is not met,
and no run pinned to two cores was made. At this CPU time a two-core machine
needs more than 100 minutes (see [doc/known_issues.rst](doc/known_issues.rst)).
A test costs more CPU time when eight run at once on a loaded machine than
when it runs alone, so these figures are of a machine at full load.

## Documents

[Interface](doc/interface.rst), [microarchitecture](doc/microarchitecture.rst),
[link training](doc/link_training.rst), [power management](doc/power.rst),
[design review](doc/design_review.rst), [known issues](doc/known_issues.rst),
and one page per unit in `doc/`. The C register header is
`sw/az_usb3_regs.h`.
