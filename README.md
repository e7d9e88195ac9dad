# Skimmia-FBC

Skimmia-FBC is a lossless framebuffer compression controller for a mobile GPU and its display pipeline. It sits
between the GPU writer and the display reader (one 256-bit AXI4 slave port) and the interconnect (one 256-bit AXI4
master port), with an APB4 register port, on one clock at 333 MHz in ASAP7. Surfaces are compressed in 16x16-pixel
superblocks (SBs) of sixteen 4x4 tiles, each tile delta-coded per channel, and each SB is stored as a header, a body
slot and sixteen tile CRC-32 signatures that let an unchanged SB skip its writes.

```
                 +------------------------------- skf_top ---------------------------------+
  AXI4 slave     |  skf_wr_front --> skf_sig, skf_enc_xform --> skf_enc_pack               |
  (GPU writes,   |   (assembly      |                                |                      |
   display  ---->|    buffers) <----+---- in-place packed body <-----+                      |
   reads)        |        |         +--> skf_sig_cache (prefetch, elimination, header)      |
                 |        |                     |                                           |
                 |        +-------------> skf_wr_engine (body, signatures, header last) --->|--+
                 |                                                                          |  |
                 |  skf_rd_front --> skf_rd_buf <-- skf_dec <-- skf_hdr_cache (headers, --->|--+--> skf_mst_arb --> AXI4
                 |   (split,          (8 SB slots,   (32 B a      MSHRs, body fetch)        |       master
                 |    hazards)         per-ID return) cycle)                                |
                 |                                                                          |
  APB4 --------->|  skf_regs (16 descriptors with shadows, FRAME, counters, interrupt) ----> irq_o
                 +--------------------------------------------------------------------------+
```

## Features

- Six pixel formats: R8, RG8, RGB565, RGBA8, RGB10A2 and RGBA16F, with the reversible YCoCg-R transform and an
  order-preserving map for half floats, 32 bytes a cycle through the encoder and the decoder in every format.
- Per-channel left/above prediction with one residual width per channel and tile, a raw escape for tiles that do
  not compress, and header-only solid SBs.
- Transaction elimination from per-tile CRC-32 signatures, guarded by a signature digest, the descriptor epoch and
  the body base kept in the header.
- Header-last commit into alternating body halves, so every SB in memory is wholly old or wholly new.
- Partial writes merged through the decoder, reads ordered against writes in flight, pass-through of addresses
  outside every surface with whole-part write buffering.
- 16 surface descriptors with shadow copies applied by FRAME, INVALIDATE, per-surface counters and an interrupt.

The bit-level format is in `doc/format.rst`, the ports and registers in `doc/interface.rst`, the
microarchitecture in `doc/architecture.rst` and the review of the plan in `doc/design_review.rst`. Software uses
`sw/skf_regs.h`. The RTL is in `rtl/` (`rtl/skf.f` with behavioural RAMs for simulation, `rtl/skf_macro.f` with the
PDK register-file macros for synthesis), the testbenches, reference model and regression list in `dv/`, and the
timing constraints and layout settings in `syn/`.

## Building and testing

The test command is:

```
make ci
```

It runs, in order:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds; waivers with their reasons are in `rtl/lint.vlt` and at the lines they cover |
| `make test` | the list `dv/tests.txt`: the reference model's self-checks, the unit testbenches, the top-level and hazard testbenches in Verilator, and a part of them in Icarus Verilog and in the team's simulator; it ends with `N passed, N failed` |
| `make elab` | the synthesis tool's lint: no latch, combinational loop, undriven or multiply driven net, in both builds |
| `make formal` | the SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the 30 planted RTL faults of `dv/mutants/table.csv`, each in a copy of the tree against its test |
| `make coverage` | line and branch coverage of the RTL over the Verilator runs, and the cover points of `doc/test_plan.rst`; exclusions with their reasons are in `dv/coverage_exclusions.txt` |

`.ci/run` installs what CI needs (ffmpeg and pytest) and runs `make ci`. Outside CI, `make model` runs the two
Murphi protocol models (Debian package rumur), and `make formal-sva` runs the formal properties as assertions in the
team's simulator. The sign-off targets also run outside CI:

| target | what it runs |
|---|---|
| `make synth` | synthesis of the macro build at the slow corner, with the 50 worst paths by unit (`SYNTH_TOP=unit` for one unit) |
| `make pnr` | synthesis, then the stock OpenROAD flow with `syn/config.mk` and `syn/skf_top.sdc` to a routed layout at the WC and BC corners, then `syn/pnr_summary.py` (`PNR_TOP=unit` for one unit) |
| `make eq` | equivalence of the synthesized netlist, or of a routed one given as `NETLIST=file`, to the RTL, with the register-file macros compared at their pins (`EQ_TOP=unit` for one unit) |
| `make gate-sim` | the case `elim_four_sbs` on the synthesized netlist, or on `NETLIST=file`, in the four-state simulator from X, failing if any valid, ready, PREADY, PSLVERR or `irq_o` is unknown out of reset |

Everything that names the team's own synthesis, layout, simulation and equivalence tools is in `tools/`, with its
own README.

## Release 1.0

This is release 1.0. Every unit and feature of the requirements' first release is built and tested at the top
level, the whole block is laid out at 333 MHz with every net routed, no router DRC violation and no negative setup
or hold slack at either corner, its synthesized and routed netlists are proved equivalent to the RTL, and the
known issues below hold no data corruption and no hang.

## Measured results

Every simulation figure comes from the make target named beside it, on the regression's fixed seeds, against the
DRAM model with 60-cycle latency.

| target | requirement | measured | make target |
|---|---|---|---|
| write path accepts full-SB RGBA8 writes, testsrc2, no master backpressure | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgba8_testsrc2` |
| the same on incompressible noise (reported, no target) | | 92.42% | `make sim-verilator TEST=write_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA8 | at least 90% of 32 B a cycle | 92.41% | `make sim-verilator TEST=scan_throughput CASE=frame_rgba8_testsrc2` |
| first data after the SB's last body beat | at most 14 cycles | 12 cycles | same as above |
| the same scan on noise (reported, no target) | | 89.86% | `make sim-verilator TEST=scan_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8 | at most 60% | 24.04% | `make sim-verilator CASE=frame_rgba8_testsrc2` |
| DRAM bytes written, smptebars 256x256 RGBA8 | at most 60% | 17.55% | `make sim-verilator CASE=frame_rgba8_smptebars` |
| identical second frame | no header or body bytes | 0 header, 0 body, 0 signature beats | `make sim-verilator CASE=elim_second_frame` |
| pass-through reads, 16-beat bursts, one slave ID (reported, no target) | | 100% of 32 B a cycle | `make sim-verilator CASE=pt_read_rates` |
| the same with four slave IDs alternating every burst | within 3 points of one ID | 100% | same as above |
| display scan beside full-SB writes, memory taking one AR in 20 cycles and one AW in 8 (reported, no target) | | scan 39.52% of 32 B a cycle, 63.51 commit W beats per 512-cycle window against a floor of 40 | `make sim-verilator CASE=qos_floor` |
| line and branch coverage of the RTL | at least 90% | 98.4% lines, 95.6% branches, 40 of 40 cover points hit | `make coverage` |

Sign-off of the RTL at commit 99863df. Later commits change comments, assertions and two named terms of one
expression, and the routed netlist was proved equivalent to the RTL of the release commit as well:

| check | requirement | measured | make target |
|---|---|---|---|
| synthesis at 3.0 ns, slow corner, ideal clocks | worst slack at least 0 | +113.0 ps, TNS 0, 387,243 cells, 80,564 flops, 68 register-file macros | `make synth` |
| layout of `skf_top` whole, 410 x 410 um die | every net routed, no router DRC violation | 456,617 of 456,617 nets routed, 0 DRC, 460,592 cells, 68 macros placed, 48.4% utilization | `make pnr` |
| setup at the WC corner after routing | WNS at least 0 | +513.5 ps, TNS 0 | `make pnr` |
| hold at the BC corner after routing | WNS at least 0 | +11.1 ps | `make pnr` |
| equivalence of the synthesized netlist to the RTL | proved | equivalent, 745 outputs and 9,792 macro pins compared, 9 min | `make eq` |
| equivalence of the routed netlist to the RTL | proved | equivalent, same outputs and pins, 5 min | `make eq NETLIST=build/pnr/skf_top/results/asap7/skf_top/base/6_final.v` |
| synthesized netlist, four-state, from X | case passes, every control output known out of reset | pass, `elim_four_sbs`, every control output known from the first edge out of reset, 10 s | `make gate-sim` |
| routed netlist, four-state, from X | the same | pass, 7 s | `make gate-sim NETLIST=build/pnr/skf_top/results/asap7/skf_top/base/6_final.v` |

`make pnr` lays out `skf_top` whole, not unit by unit. On this machine (8 cores, 24 GiB, shared with other work)
it took 22 minutes with synthesis, at a peak of 6.4 GB. Setup at BC and hold at WC are also printed by the
summary (+1110.5 ps and +54.8 ps).

Timing work in RTL for this release, from the 50 worst synthesis paths (`build/synth/skf_top/paths.rpt`): the
encoder decodes the format and the beat position ahead of its input register (the worst path at +18.6 ps), the
decoder registers its field offsets apart from the field shift, which adds one field-extraction stage and one
cycle of read latency (11 to 12 cycles against the budget of 14), and each surface's byte counter has its own
adder. No timing exception was added. The 50 worst synthesis paths now lie in `skf_rd_front` (+113 ps and up).

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`, each with its reason (the list is empty at present).
Open points and limits:

- One mutant (m22) is waived with its reason in the table. The bounded formal proof of W order in the write
  engine reaches depth 18, not an unbounded result.
- The Murphi protocol models (`make model`, outside CI, 65 s and 188 s) cover the old header read retry and the
  poisoned header in the pipeline model only, cut to stay under five minutes: a master error and a FRAME never meet
  in one run, and errors on the signature prefetch, the merge body read and client header reads are left out. Both
  models check the older form of the write-after-read rule, which the RTL reaches by another route.
- The hazard testbench runs in Verilator only in CI, because Icarus Verilog takes 9 to 16 minutes a test; the
  top-level testbench runs in all three simulators, the cases added in this release in Verilator only, except
  `pt_mixed_reads` and `hdr_read_error_reset`.
- The per-surface counter test cannot reach a carry into SAVED's high word (2^32 saved bytes), so a torn 48-bit
  read across that carry is not exercised at the top level.
- Pass-through reads of all slave IDs share one master ID, so one slow target delays the pass-through reads of
  every ID issued after it.
- The layout inserts about 17,000 hold buffers, mostly on input and reset paths, because the port delays count from
  the clock at the pin while the registers see about 400 ps of clock tree latency. A virtual clock that follows
  the tree would model the SoC side more closely.
- RD_HDR_ERR is raised by the header check of a read. A later read that attaches to a decompressed SB buffer still
  holding the faulty SB returns the same SLVERR without raising it again, as the interface specification states.
- A partial write whose old header is corrupt, or cannot be read on either attempt, fills its holes with zeros and
  raises MERGE_HDR_ERR or MST_RD_ERR. Reads then return OKAY with zeros in those bytes, as the interface
  specification states, because the old bytes are unknown.
- After FRAME changes the format of a surface on the same body buffer, its old-format image is given up, as the
  software rules of the interface specification state. Software that must keep it moves the surface to new
  buffers.
