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
                 |   (split,          (8 SB slots,   (32 B a      MSHRs, body fetch)        |  |    master
                 |    hazards)         per-ID return) cycle)                                |  |
                 |  skf_pool (free rings of the page pool: blocks to the commit decision, ---->|--+
                 |            frees from the write engine, ring refills)                    |
  APB4 --------->|  skf_regs (16 descriptors with shadows, FRAME, counters, interrupt) ----> irq_o
                 +--------------------------------------------------------------------------+
```

## Features

- Six pixel formats: R8, RG8, RGB565, RGBA8, RGB10A2 and RGBA16F, with the reversible YCoCg-R transform and an
  order-preserving map for half floats, 32 bytes a cycle through the encoder and the decoder in every format.
- YUV 4:2:0 video surfaces, 8-bit (NV12-style) and 10-bit (P010-style), with a luma and an interleaved chroma
  plane in one descriptor, each compressed in superblocks of its own size. SURF_PLANE places the chroma plane, and
  10-bit tiles whose words carry low bits are stored raw, so every byte round-trips.
- Per-channel left/above prediction with one residual width per channel and tile, a raw escape for tiles that do
  not compress, and header-only solid SBs.
- Transaction elimination from per-tile CRC-32 signatures, guarded by a signature digest, the descriptor epoch and
  the body base kept in the header.
- Header-last commit into alternating body halves, so every SB in memory is wholly old or wholly new.
- Tile-level partial elimination (`SURF_CFG.tile_elim`): body slots of three regions and fixed tile reservations,
  so a commit rewrites only the tiles whose signatures changed, each into the region that does not hold it, and
  the header still lands last. Reads fetch a partly rewritten SB in up to four runs (sixteen for any header that
  software writes), and TILE_ELIM counts the tiles left unwritten.
- Body compaction (`SURF_CFG.compact`): a compacted surface keeps no body buffer. Each SB body lives in a block of
  a page pool that every compacted surface shares, in ten block classes from 64 B to 2 KB, handed out from free
  rings in memory that `skf_pool` prefetches, and the old block returns to its ring once the new header has
  landed. The surface's footprint is its headers, its signatures and its live blocks.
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
| `make mutants` | the planted RTL faults of `dv/mutants/table.csv` (30 drawn across the units, three of them redrawn when their lines were rewritten, six more from the lines of video surfaces and six from those of partial elimination), each in a copy of the tree against its test |
| `make coverage` | line and branch coverage of the RTL over the Verilator runs, and the cover points of `doc/test_plan.rst`; exclusions with their reasons are in `dv/coverage_exclusions.txt` |

`.ci/run` installs what CI needs (ffmpeg and pytest), makes the simulation builds side by side and runs `make ci`.
The hazard testbench is built once, with line coverage and the cover points, for both `make test` and `make
coverage`. Outside CI, `make model` runs the two Murphi protocol models (Debian package rumur), and `make
formal-sva` runs the formal properties as assertions in the team's simulator. The sign-off targets also run outside
CI:

| target | what it runs |
|---|---|
| `make synth` | synthesis of the macro build at the slow corner, with the 50 worst paths by unit (`SYNTH_TOP=unit` for one unit) |
| `make pnr` | synthesis, then the stock OpenROAD flow with `syn/config.mk` and `syn/skf_top.sdc` to a routed layout at the WC and BC corners, then `syn/pnr_summary.py` (`PNR_TOP=unit` for one unit) |
| `make eq` | equivalence of the synthesized netlist, or of a routed one given as `NETLIST=file`, to the RTL, with the register-file macros compared at their pins (`EQ_TOP=unit` for one unit) |
| `make gate-sim` | the case `elim_four_sbs` on the synthesized netlist, or on `NETLIST=file`, in the four-state simulator from X, failing if any valid, ready, PREADY, PSLVERR or `irq_o` is unknown out of reset |

Everything that names the team's own synthesis, layout, simulation and equivalence tools is in `tools/`, with its
own README.

## Release 1.2

This is release 1.2, release 1.1 with tile-level partial elimination. The feature is specified, its commit
protocol is model-checked, it is built in every unit it touches and tested at the top level, and the whole block is
laid out again at 333 MHz. Every net is routed with no router DRC violation and no negative setup or hold slack at either corner, the routed netlist is proved equivalent to the RTL and passes the four-state netlist run. The known issues below hold no data corruption and no hang. The
requirements' targets are those of RGBA8, and the figures of the other formats, of video surfaces and of
partially rewritten surfaces are reported beside them. With `tile_elim` clear a surface behaves exactly as in
release 1.1, and every release 1.1 case passes unchanged.

## Measured results

Every simulation figure comes from the make target named beside it, on the regression's fixed seeds, against the
DRAM model with 60-cycle latency. The encoder and the decoder move 32 B a cycle in every format, but a client sees
less in R8, RG8 and RGB565, whose small SBs do not cover the header and body round trips with one SB per buffer
("Microarchitecture", section "Rates per format").

| target | requirement | measured | make target |
|---|---|---|---|
| write path accepts full-SB RGBA8 writes, testsrc2, no master backpressure | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgba8_testsrc2` |
| the same on incompressible noise (reported, no target) | | 92.42% | `make sim-verilator TEST=write_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA8 | at least 90% of 32 B a cycle | 92.41% | `make sim-verilator TEST=scan_throughput CASE=frame_rgba8_testsrc2` |
| first data after the SB's last body beat | at most 14 cycles | 12 cycles | same as above |
| the same scan on noise (reported, no target) | | 89.86% | `make sim-verilator TEST=scan_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB R8 writes, no master backpressure (reported, no target) | | 39.42% | `make sim-verilator TEST=write_throughput CASE=frame_r8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed R8, and first data after the SB's last body beat (reported, no target) | | 42.60% of 32 B a cycle, 14 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_r8 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RG8 writes, no master backpressure (reported, no target) | | 76.86% | `make sim-verilator TEST=write_throughput CASE=frame_rg8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RG8, and first data after the SB's last body beat (reported, no target) | | 79.49% of 32 B a cycle, 26 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rg8 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGB565 writes, no master backpressure (reported, no target) | | 76.20% | `make sim-verilator TEST=write_throughput CASE=frame_rgb565 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGB565, and first data after the SB's last body beat (reported, no target) | | 79.47% of 32 B a cycle, 26 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rgb565 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGB10A2 writes, no master backpressure (reported, no target) | | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgb10a2 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGB10A2, and first data after the SB's last body beat (reported, no target) | | 92.40% of 32 B a cycle, 12 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rgb10a2 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGBA16F writes, no master backpressure (reported, no target) | | 99.99% | `make sim-verilator TEST=write_throughput CASE=frame_rgba16f SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA16F, and first data after the SB's last body beat (reported, no target) | | 92.04% of 32 B a cycle, first R beat 1 cycle before the last body beat | `make sim-verilator TEST=scan_throughput CASE=frame_rgba16f SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8 | at most 60% | 24.04% | `make sim-verilator CASE=frame_rgba8_testsrc2` |
| DRAM bytes written, smptebars 256x256 RGBA8 | at most 60% | 17.55% | `make sim-verilator CASE=frame_rgba8_smptebars` |
| identical second frame | no header or body bytes | 0 header, 0 body, 0 signature beats | `make sim-verilator CASE=elim_second_frame` |
| pass-through reads, 16-beat bursts, one slave ID (reported, no target) | | 100% of 32 B a cycle | `make sim-verilator CASE=pt_read_rates` |
| the same with four slave IDs alternating every burst | within 3 points of one ID | 100% | same as above |
| display scan beside full-SB writes, memory taking one AR in 20 cycles and one AW in 8 (reported, no target) | | scan 39.52% of 32 B a cycle, 63.51 commit W beats per 512-cycle window against a floor of 40 | `make sim-verilator CASE=qos_floor` |
| DRAM bytes written, NV12 testsrc2 256x256, then the same frame again (reported, no target) | | 52,480 bytes for a 98,304-byte frame (53.4%), 0 header, body and signature beats for the second | `make sim-verilator CASE=frame_nv12_testsrc2` |
| DRAM bytes written, P010 testsrc2 256x256 with bits 5:0 clear, then the same frame again (reported, no target) | | 58,144 bytes for a 196,608-byte frame (29.6%), 0 header, body and signature beats for the second | `make sim-verilator CASE=frame_p010_testsrc2` |
| the same P010 frame as ffmpeg converts it, bits 5:0 copied from the top bits (reported, no target) | | 126,816 bytes for a 196,608-byte frame (64.5%) | `make sim-verilator CASE=frame_p010_direct` |
| write path accepts full-SB NV12 writes, Y and UV plane (reported, no target) | | Y 39.41%, UV 72.11% of cycles | `make sim-verilator TEST=write_throughput CASE=frame_nv12_testsrc2 SIM_ARGS=+targets_advisory` |
| display scan of NV12, Y and UV plane, and first data after the SB's last body beat (reported, no target) | | Y 42.60% of 32 B a cycle and 14 cycles, UV 80.50% and 30 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_nv12_testsrc2 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB P010 writes, Y and UV plane (reported, no target) | | Y 77.61%, UV 99.90% of cycles | `make sim-verilator TEST=write_throughput CASE=frame_p010_testsrc2 SIM_ARGS=+targets_advisory` |
| display scan of P010, Y and UV plane, and first data after the SB's last body beat (reported, no target) | | Y 79.67% of 32 B a cycle and 29 cycles, UV 92.38% and 32 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_p010_testsrc2 SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8, lavfi frame 1 after frame 0, tile_elim set and clear (reported, no target) | | 39,808 bytes with tile_elim, 40,064 without (63,008 for frame 0 in both) | `make sim-verilator CASE=tile_frame_testsrc2` |
| write path accepts full-SB RGBA8 writes on a tile_elim surface, testsrc2 | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=tile_frame_testsrc2` |
| linear display scan of a compressed RGBA8 tile_elim surface | at least 90% of 32 B a cycle, first data at most 14 cycles | 92.41%, 12 cycles | `make sim-verilator TEST=scan_throughput CASE=tile_frame_testsrc2` |
| display scan of a partially rewritten RGBA8 surface, 121 SBs in four runs (reported, no target) | | 91.74% of 32 B a cycle, first data 9 cycles | `make sim-verilator TEST=scan_throughput CASE=tile_rescan_testsrc2 SIM_ARGS=+targets_advisory` |
| line and branch coverage of the RTL | at least 90% | 97.9% lines (3,326 of 3,396), 96.6% branches (1,369 of 1,417), 67 of 67 cover points hit, over 129 Verilator tests | `make coverage` |

Sign-off of release 1.2, on the RTL of commit d5e6359 (later commits change tests and documents only) with the
constraints of `syn/skf_top.sdc`:

| check | requirement | measured | make target |
|---|---|---|---|
| synthesis at 3.0 ns, slow corner, ideal clocks | worst slack at least 0 | +314.5 ps, TNS 0, 453,016 cells, 94,659 flops, 68 register-file macros | `make synth` |
| layout of `skf_top` whole, 410 x 410 um die | every net routed, no router DRC violation | 521,920 of 521,920 nets routed, 0 DRC, 530,535 cells (11,550 of them hold buffers), 68 macros placed, 47.9% utilization | `make pnr` |
| setup at the WC corner after routing | WNS at least 0 | +597.0 ps, TNS 0 | `make pnr` |
| hold at the BC corner after routing | WNS at least 0 | +12.9 ps | `make pnr` |
| equivalence of the routed netlist to the RTL | proved | equivalent, 745 outputs and 9,792 macro pins compared, 10 min | `make eq NETLIST=build/pnr/skf_top/results/asap7/skf_top/base/6_final.v` |
| synthesized netlist, four-state, from X | case passes, every control output known out of reset | pass, `elim_four_sbs` | `make gate-sim` |
| routed netlist, four-state, from X | case passes, every control output known out of reset | pass, `elim_four_sbs` | `make gate-sim NETLIST=build/pnr/skf_top/results/asap7/skf_top/base/6_final.v` |

`make pnr` lays out `skf_top` whole, not unit by unit. On this machine (8 cores, 24 GiB, shared with other work)
it took 34 minutes with synthesis, at a peak of 7.1 GB. Setup at BC and hold at WC are also printed by the summary
(+1129.2 ps and +52.5 ps), as is the clock tree's latency at the registers (397 to 466 ps at WC, 232 to 277 ps at
BC).

The constraints of this release give the outputs' hold as a -min delay of -20 ps and take the SoC clock latency
from the early end of the release 1.1 tree (see the known issues). On the release 1.1 RTL they gave, in `make
pnr`, +655.5 ps WC setup, +14.2 ps BC hold and 11,172 hold buffers, against +708.2 ps, +12.5 ps and 11,863 with the
earlier constraints.

Timing work in RTL for this release: the signature cache registers the old header beat before its checks and forms
the body addresses of the three-region slot a cycle after the other slot fields, the header cache checks a header
in three stages instead of two, and the write engine forms the region addresses of a partial commit when the entry
is allocated, so its AW path has no adder. No path failed in synthesis or after routing, and no timing exception
was added.

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`, each with its reason (the list is empty at present).
A WRAP burst that starts inside an SB and wraps back to it makes two pieces of that SB, and the two may see
different write prefixes, as the interface specification states.
Open points and limits:

- One mutant (m22) is waived with its reason in the table. Rows m11, m25 and m35 left the table because their
  lines are gone (the write engine's B tracking, the decoder's own width table and the W skid room were rewritten),
  and three rows drawn across the units took their place (m43 to m45). The bounded formal proof of W order in the
  write engine reaches depth 18, and the proofs with partial commits reach depth 17 (W order, strobes inside the
  reservations) and 16 (header after every B), not an unbounded result. An unbounded run of the header-last proof
  with partial commits did not finish in 20 minutes and is not part of `make formal`.
- The Murphi protocol models (`make model`, outside CI, 1,477,393 states in 94 s and 546,612 states in 102 s)
  model three-region slots at two tiles per SB. Both are cut to stay under five minutes, and "Microarchitecture",
  section "Protocol models", lists what each leaves out. Neither covers the body FIFO credits of PE1, the counters,
  tile_elim toggles or the beat-level gather, and turning off the format, epoch or body page compare alone goes
  unseen in them, because every descriptor change in their runs also fails another compare.
- The hazard testbench runs in Verilator only in CI, because Icarus Verilog takes 9 to 16 minutes a test. The
  top-level testbench runs in all three simulators, but most cases run in Verilator only. Icarus Verilog also runs
  `solid_sbs`, `pt_mixed_reads`, `hdr_read_error_reset`, `yuv_solid_raw` and `yuv_empty_planes`, and the team's
  simulator `frame_rgba8_testsrc2`, `corrupt_header`, `frame_nv12_testsrc2` and `yuv_corrupt_header`.
- The per-surface counter test cannot reach a carry into SAVED's high word (2^32 saved bytes), so a torn 48-bit
  read across that carry is not exercised at the top level.
- Pass-through reads of all slave IDs share one master ID, so one slow target delays the pass-through reads of
  every ID issued after it.
- The port delays count from the SoC registers' clock, modelled as two virtual clocks whose source latency is the
  early end of the release 1.1 layout's tree, 423 ps at WC for the -max delays and 246 ps at BC for the -min
  delays. The figures are not taken anew from each layout (`make pnr` prints the ranges of the current one), and a
  first try that gave each virtual clock both ends of the range failed hold on 254 outputs, because the built tree
  came out earlier than the range it was given.
- A P010 frame that ffmpeg converts from 8-bit testsrc2 carries copies of the top bits in bits 5:0, so nearly every
  tile of it is stored raw by the low-bit rule. The P010 figures above come from a frame converted through
  yuv420p10le, whose bits 5:0 are clear, and `frame_p010_direct` keeps the direct frame.
- First data after the last body beat is 29 cycles in the P010 Y plane and 32 in its UV plane, against 12 in
  RGBA8, whose SBs have the size of the UV10 ones. The RG8 case was traced to the in-order decoder working on the
  SBs ahead ("Microarchitecture", section "Rates per format"), but the P010 figures were not traced. They are
  reported figures, and the 14-cycle target is set on RGBA8.
- Verilator counts no `case` arm whose statement is a `return`, so the package and unit functions written that way
  show as missed lines and branches in `make coverage` although the unit tests reach them.
- RD_HDR_ERR is raised by the header check of a read. A later read that attaches to a decompressed SB buffer still
  holding the faulty SB returns the same SLVERR without raising it again, as the interface specification states.
- A partial write whose old header is corrupt, or cannot be read on either attempt, fills its holes with zeros and
  raises MERGE_HDR_ERR or MST_RD_ERR. Reads then return OKAY with zeros in those bytes, as the interface
  specification states, because the old bytes are unknown.
- After FRAME changes the format of a surface on the same body buffer, its old-format image is given up, as the
  software rules of the interface specification state. Software that must keep it moves the surface to new
  buffers.
- On testsrc2 frame 1 after frame 0, only one of the 98 SBs that change is committed in part. Of the others, 35
  were solid before, 27 have a tile that outgrows its reservation, 19 are solid now, 10 exceed the run limit and 6
  fail the beat rule (the reference model's count), so tile_elim saves 256 bytes on that frame.
- The reset-in-mid-traffic test runs on a tile_elim surface with full commits only (`top_reset_mid_traffic_tile`),
  because its check takes the first frame written as the old image. Resets between the writes of a partial commit
  are covered by `top_tile_reset_cuts`, and resets under random partial traffic by the hazard testbench.
- The header cache's run planner and the decoder's run plan compute the start offsets of the runs with the same
  logic, each in its own pipeline stage. It was left in both places after the layout had been run.

