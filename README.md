# Skimmia-FBC

Skimmia-FBC is a lossless framebuffer compression controller for a mobile GPU and its display pipeline. It sits
between the GPU writer and the display reader (one 256-bit AXI4 slave port), the GPU's texture units (a second,
read-only slave port) and the interconnect (one 256-bit AXI4 master port), with an APB4 register port, on one clock
at 333 MHz in ASAP7. Surfaces are compressed in 16x16-pixel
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
                 |  skf_pool (free rings of the page pool: blocks to the commit decision, ->|--+
                 |            frees from the write engine, ring refills)                    |  |
  AXI4 slave     |  skf_rd_front --> skf_tex_buf <-- skf_dec <-- skf_hdr_cache (texture --->|--+
  (texture  ---->|   (windows,        (32 window     (masked     instance, 32 headers,      |
   reads)        |    tile masks)      slots)         tiles)     masked runs)               |
                 |  skf_tex_wr_sink (texture port writes: W drained, B SLVERR)              |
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
- A texture read port: a second, read-only AXI4 slave with a read path of its own (read front, 32-header cache,
  decoder and a return buffer of 32 window slots). It splits reads at every 256-byte window, fetches and decodes
  only the tiles a read touches, keeps the no-stale-read rule of the display port, and shares only the master port,
  where an aged texture read ranks with display reads (TEX_AR_AGE).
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

`.ci/run` calls it as `make -k -j$(nproc) --output-sync=target ci`, so its stages run side by side and share the
make jobserver (the test, mutant and proof scripts take one slot a job). It runs:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds; waivers with their reasons are in `rtl/lint.vlt` and at the lines they cover |
| `make test` | the list `dv/tests.txt`: the reference model's self-checks, the unit testbenches, the top-level and hazard testbenches in Verilator, and a part of them in Icarus Verilog and in the team's simulator; it ends with `N passed, N failed` |
| `make elab` | the synthesis tool's lint: no latch, combinational loop, undriven or multiply driven net, in both builds |
| `make formal` | the SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the planted RTL faults of `dv/mutants/table.csv` (30 drawn across the units, four of them redrawn when their lines were rewritten, six more from the lines of video surfaces, six from those of partial elimination, eight from those of body compaction, eight from those of the texture read port, eight from the lines written since, in the texture turns, the timing fixes and the shared slot sub-module, six from the read front's start after reset, the APB setup phase, display slots in error and the display busy time, and one from the write front's idle flag in reset), each in a copy of the tree against its test |
| `make coverage` | line and branch coverage of the RTL over the Verilator runs, and the cover points of `doc/test_plan.rst`; exclusions with their reasons are in `dv/coverage_exclusions.txt` |

`.ci/run` installs what CI needs (ffmpeg and pytest), makes the simulation builds side by side and runs `make ci`. The
hazard testbench is built once, with line coverage and the cover points, for both `make test` and `make coverage`.
Under `make ci` every Verilator build keeps only its binary and its record of the sources once it is linked, and `make
mutants` removes each copy of the tree as soon as its verdict is known. `.ci/run` prints the free space of the disk
first and the size of `build/` last, and stops before building anything when less than 2 GB plus 0.6 GB a core is
free. A test or mutant that fails because the disk filled up or a process was killed says so on its FAIL line and at
the end of its log. Outside CI, `make model` runs the Murphi protocol models (Debian package rumur) in six runs, `make
model-faults` runs them on copies with one deliberate fault each (`dv/protocol/fault_copies.rst`), and `make
formal-sva` runs the proof harnesses in the team's simulator on random stimulus. That run also checks the RTL's own
assertions, which the proofs leave out. The sign-off targets also run outside CI:

| target | what it runs |
|---|---|
| `make synth` | synthesis of the macro build at the slow corner, with the 50 worst paths by unit; the top keeps the units of `UNITS` as modules of their own (`SYNTH_TOP=unit` for one unit) |
| `make pnr` | synthesis, then the stock OpenROAD flow with `syn/config.mk` and `syn/skf_top.sdc` to a routed layout at the WC and BC corners, then `syn/pnr_summary.py` (`PNR_TOP=unit` for one unit) |
| `make eq` | equivalence of the synthesized netlist, or of a routed one given as `NETLIST=file`, to the RTL, with the register-file macros compared at their pins (`EQ_TOP=unit` for one unit) |
| `make eq-units` | equivalence of the top's synthesized netlist to the RTL unit by unit: each unit instance against its RTL with the top's parameters, and the top's own logic with the units as boxes |
| `make eq-layout`, `make eq-routed` | the routed netlist against the synthesized one that the layout took in, registers paired by name; `eq-routed` runs `eq-units` on that netlist first |
| `make gate-sim` | the cases `elim_four_sbs` (display port) and `tex_formats` (texture port) on the synthesized netlist, or on `NETLIST=file`, in the four-state simulator from X, failing if any valid, ready, PREADY, PSLVERR or `irq_o` is unknown out of reset (`GATE_CASES=...` for another list) |

Everything that names the team's own synthesis, layout, simulation and equivalence tools is in `tools/`, with its
own README.

## Release 1.4

Release 1.4 is release 1.3 with the texture read port. The port is specified, the message and pipeline protocol
models take a second header cache and a texture reader, and it is built in every unit the plan names: the texture
instances of `skf_rd_front`, `skf_hdr_cache` and `skf_dec`, the new units `skf_tex_buf` and `skf_tex_wr_sink`, the
per-ID return logic in `skf_rd_return` and the slot logic in `skf_rd_slot_ctrl` for both read buffers, and the
arbiter, register, write front and top changes. It is tested by a texture client in the top-level testbench,
texture reads and writes beside the random hazard tests, and unit testbenches of the texture buffer, the header
cache and the arbiter. With the texture port idle, every case of release 1.3 passes unchanged and the requirements'
RGBA8 targets hold (99.98% write accept, 97.15% scan, 11 cycles first data, 24.04% DRAM bytes).

Synthesis keeps the top's units as modules of their own (`UNITS` in the Makefile), so that the netlist is proved
equal to the RTL unit by unit (`make eq-units`). Release 1.3's flat netlist never got a verdict against the RTL.

The release 1.4 RTL was repaired after its first layout (commit e426e78). The read fronts accept no AR while `rst_ni`
is low, an APB access set up in the first cycle after reset is served, STATUS reads IDLE set from the first cycle
after reset, the pool's slot window assertion holds for rings smaller than its queue, display read buffer slots in
error take no hits, and the display header cache paces body reads by the decoder's busy time (see
"Microarchitecture", section "Read path"). The design was laid out again, with no ECO, and every sign-off check was
run again. Sign-off of release 1.4, on the RTL, constraints and layout settings of commit 67efd54 (later commits
change tests and documents only):

| check | requirement | measured | make target |
|---|---|---|---|
| synthesis at 3.0 ns, slow corner, ideal clocks | worst slack at least 0 | +43.7 ps worst slack, TNS 0, on `u_tex_front/outstanding_q` (the least margin outside it is +49.7 ps in `u_pool`); 709,894 cells, 145,689 flops, 96 register-file macros | `make synth` |
| layout of `skf_top` whole, 567 x 567 um die (`CORE_UTILIZATION` 40) | every net routed, no router DRC violation | 809,753 of 809,753 nets routed, 0 DRC, 0 slew or capacitance violations, 818,094 cells (17,876 of them hold buffers), 96 macros placed, 42.6% utilization | `make pnr` |
| setup at the WC corner after routing | WNS at least 0 | +577.3 ps, TNS 0 | `make pnr` |
| hold at the BC corner after routing | WNS at least 0 | +10.8 ps | `make pnr` |
| synthesized netlist against the RTL | proved | proved: 19 of 19 EQUIVALENT, the 18 unit instances and the top with the units as boxes, 14.2 minutes with two checks of four threads at a time held to two cores beside the layout (`u_dec` 730 s, `u_tex_dec` 566 s, the rest under 70 s each) | `make eq-units` |
| routed netlist against the synthesized one that the layout took in | proved | proved: EQUIVALENT in 19 s, 377,449 points compared (1,019 outputs, 13,824 register-file pins, the rest flop inputs), 145,244 registers paired by name | `make eq-layout` (with the step above, `make eq-routed`) |
| synthesized netlist, four-state, from X | cases pass, every control output known out of reset | pass, `elim_four_sbs` and `tex_formats` (804 texture reads, 11,274 beats checked, none differing) | `make gate-sim` |
| routed netlist, four-state, from X | cases pass, every control output known out of reset | pass, the same two cases and figures | `make gate-sim NETLIST=build/pnr/skf_top/results/asap7/skf_top/base/6_final.v` |

`make pnr` lays out `skf_top` whole, from the netlist that keeps its units as modules, which the flow flattens. It
took 14.6 minutes with synthesis, with four cores given to the layout while other jobs ran, at a peak of 9.8 GB in
detailed routing. The core is sized for 40% utilization because global routing of the whole top overflowed at 45%
beside the display read buffer's macros, at the die edge. Setup at BC and hold at WC are also printed by the summary
(+1130.7 ps and +47.6 ps), as is the clock tree's latency at the registers (456 to 550 ps at WC, 279 to 342 ps at
BC).

The constraints are those of release 1.2, with the texture port in the slave port group: the outputs' hold is a
-min delay of -20 ps, and the SoC clock latency is the early end of the release 1.1 tree (see the known issues).

Timing work in RTL for this release: the texture paths that missed 3.0 ns in synthesis (the pass-through order
count of the texture return buffer, the pool's queue count from the arbiter's write credits, the texture header
cache's MSHR waiter update, the write engine's burst length from the entry pick) were fixed in RTL without a change
of cycle timing. No timing exception was added.

Release 1.3 is release 1.2 with body compaction into a page pool (`skf_pool`). With `compact` clear a surface
behaves exactly as in release 1.2, and every release 1.2 case passes unchanged, apart from one crafted header of
the partial elimination faults that set bit 238, which is now the compacted bit (it sets the one reserved bit
left, 239, instead).

## Measured results

Every simulation figure comes from the make target named beside it, on the regression's fixed seeds, against the
DRAM model with 60-cycle latency. The encoder and the decoder move 32 B a cycle in every format, but a client sees
less in R8, RG8 and RGB565, whose small SBs do not cover the header and body round trips with one SB per buffer
("Microarchitecture", section "Rates per format").

| target | requirement | measured | make target |
|---|---|---|---|
| write path accepts full-SB RGBA8 writes, testsrc2, no master backpressure | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgba8_testsrc2` |
| the same on incompressible noise (reported, no target) | | 92.25%. A raw RGBA8 SB commits 35 master W beats (32 body, 2 signature, 1 header) for the client's 32, so no design accepts noise writes on more than 32/35 (91.4%) of cycles. The figure is higher because it counts from the first AW to the last client W beat, and the commits of the SBs still held in the four assembly buffers at that point fall after it | `make sim-verilator TEST=write_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA8 | at least 90% of 32 B a cycle | 97.15% | `make sim-verilator TEST=scan_throughput CASE=frame_rgba8_testsrc2` |
| first data after the SB's last body beat | at most 14 cycles | 11 cycles | same as above |
| the same scan on noise, 16 pages, and first data | at least 90% of 32 B a cycle, first data at most 14 cycles | 97.02%, first R beat 16 cycles before the last body beat | `make sim-verilator TEST=scan_throughput CASE=noise_rgba8` |
| the same scan of 256 noise SBs from a cold header cache | at least 90% of 32 B a cycle, first data at most 14 cycles | 96.98%, first R beat 16 cycles before the last body beat | `make sim-verilator TEST=scan_throughput CASE=scan_noise_cold` |
| the same scan of a 256x256 frame whose first SBs have bodies of 5 to 11 beats, from a cold header cache | at least 90% of 32 B a cycle, first data at most 14 cycles | 96.63%, 10 cycles | `make sim-verilator TEST=scan_throughput CASE=scan_short_first` |
| the same scan of 64 SBs whose first three are solid and the rest noise, from a cold header cache | at least 90% of 32 B a cycle, first data at most 14 cycles | 97.99%, 4 cycles | `make sim-verilator TEST=scan_throughput CASE=scan_solid_first` |
| write path accepts full-SB R8 writes, no master backpressure (reported, no target) | | 37.43% | `make sim-verilator TEST=write_throughput CASE=frame_r8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed R8, and first data after the SB's last body beat (reported, no target) | | 42.21% of 32 B a cycle, 14 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_r8 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RG8 writes, no master backpressure (reported, no target) | | 73.20% | `make sim-verilator TEST=write_throughput CASE=frame_rg8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RG8, and first data after the SB's last body beat (reported, no target) | | 79.13% of 32 B a cycle, 13 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rg8 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGB565 writes, no master backpressure (reported, no target) | | 72.96% | `make sim-verilator TEST=write_throughput CASE=frame_rgb565 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGB565, and first data after the SB's last body beat (reported, no target) | | 79.01% of 32 B a cycle, 13 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rgb565 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGB10A2 writes, no master backpressure (reported, no target) | | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgb10a2 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGB10A2, and first data after the SB's last body beat (reported, no target) | | 97.11% of 32 B a cycle, 11 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_rgb10a2 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGBA16F writes, no master backpressure (reported, no target) | | 99.99% | `make sim-verilator TEST=write_throughput CASE=frame_rgba16f SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA16F, and first data after the SB's last body beat (reported, no target) | | 98.34% of 32 B a cycle, first R beat 1 cycle before the last body beat | `make sim-verilator TEST=scan_throughput CASE=frame_rgba16f SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8 | at most 60% | 24.04% | `make sim-verilator CASE=frame_rgba8_testsrc2` |
| DRAM bytes written, smptebars 256x256 RGBA8 | at most 60% | 17.55% | `make sim-verilator CASE=frame_rgba8_smptebars` |
| identical second frame | no header or body bytes | 0 header, 0 body, 0 signature beats | `make sim-verilator CASE=elim_second_frame` |
| pass-through reads, 16-beat bursts, one slave ID (reported, no target) | | 100% of 32 B a cycle | `make sim-verilator CASE=pt_read_rates` |
| the same with four slave IDs alternating every burst | within 3 points of one ID | 100% | same as above |
| display scan beside full-SB writes, memory taking one AR in 20 cycles and one AW in 8 (reported, no target) | | scan 39.86% of 32 B a cycle, 64.06 commit W beats per 512-cycle window against a floor of 40 | `make sim-verilator CASE=qos_floor` |
| DRAM bytes written, NV12 testsrc2 256x256, then the same frame again (reported, no target) | | 52,480 bytes for a 98,304-byte frame (53.4%), 0 header, body and signature beats for the second | `make sim-verilator CASE=frame_nv12_testsrc2` |
| DRAM bytes written, P010 testsrc2 256x256 with bits 5:0 clear, then the same frame again (reported, no target) | | 58,144 bytes for a 196,608-byte frame (29.6%), 0 header, body and signature beats for the second | `make sim-verilator CASE=frame_p010_testsrc2` |
| the same P010 frame as ffmpeg converts it, bits 5:0 copied from the top bits (reported, no target) | | 126,816 bytes for a 196,608-byte frame (64.5%) | `make sim-verilator CASE=frame_p010_direct` |
| write path accepts full-SB NV12 writes, Y and UV plane (reported, no target) | | Y 37.43%, UV 68.91% of cycles | `make sim-verilator TEST=write_throughput CASE=frame_nv12_testsrc2 SIM_ARGS=+targets_advisory` |
| display scan of NV12, Y and UV plane, and first data after the SB's last body beat (reported, no target) | | Y 42.21% of 32 B a cycle and 14 cycles, UV 79.44% and 10 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_nv12_testsrc2 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB P010 writes, Y and UV plane (reported, no target) | | Y 73.86%, UV 99.90% of cycles | `make sim-verilator TEST=write_throughput CASE=frame_p010_testsrc2 SIM_ARGS=+targets_advisory` |
| display scan of P010, Y and UV plane, and first data after the SB's last body beat (reported, no target) | | Y 79.18% of 32 B a cycle and 14 cycles, UV 96.92% and 9 cycles | `make sim-verilator TEST=scan_throughput CASE=frame_p010_testsrc2 SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8, lavfi frame 1 after frame 0, tile_elim set and clear (reported, no target) | | 39,808 bytes with tile_elim, 40,064 without (63,008 for frame 0 in both) | `make sim-verilator CASE=tile_frame_testsrc2` |
| write path accepts full-SB RGBA8 writes on a tile_elim surface, testsrc2 | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=tile_frame_testsrc2` |
| linear display scan of a compressed RGBA8 tile_elim surface | at least 90% of 32 B a cycle, first data at most 14 cycles | 97.15%, 11 cycles | `make sim-verilator TEST=scan_throughput CASE=tile_frame_testsrc2` |
| display scan of a partially rewritten RGBA8 surface, 121 SBs in four runs (reported, no target) | | 97.32% of 32 B a cycle, first data 10 cycles | `make sim-verilator TEST=scan_throughput CASE=tile_rescan_testsrc2 SIM_ARGS=+targets_advisory` |
| write path accepts full-SB RGBA8 writes on a compacted surface, testsrc2 and smptebars | at least 95% of cycles | 99.98% and 99.98% | `make sim-verilator TEST=write_throughput CASE=pool_rgba8_testsrc2` (and `CASE=pool_rgba8_smptebars`) |
| linear display scan of a compacted RGBA8 surface, testsrc2 and smptebars | at least 90% of 32 B a cycle, first data at most 14 cycles | 97.15% and 96.92%, 11 cycles in both | `make sim-verilator TEST=scan_throughput CASE=pool_rgba8_testsrc2` (and `CASE=pool_rgba8_smptebars`) |
| DRAM bytes written to a compacted surface, pool traffic included, testsrc2 and smptebars 256x256 RGBA8 | at most 60% | 24.04% (63,008 bytes) and 17.55% (46,016 bytes) | `make sim-verilator CASE=pool_rgba8_testsrc2` (and `CASE=pool_rgba8_smptebars`) |
| footprint of a compacted surface against the raw 262,144 bytes: headers, signatures and live blocks (reported, no target) | | testsrc2 26.22% (8,192 + 16,384 + 44,160 bytes in 118 blocks, 5,728 of them class waste), smptebars 18.85% (8,192 + 16,384 + 24,832 bytes in 100 blocks, 3,392 of them class waste) | same as above |
| identical second frame on a compacted surface | no header or body bytes | 0 header, body, signature and free beats | `make sim-verilator CASE=pool_second_frame` |
| write path accepts full-SB R8 writes on a compacted surface, refills included (reported, no target) | | 36.89% (37.43% with compact clear) | `make sim-verilator TEST=write_throughput CASE=pool_frame_r8 SIM_ARGS=+targets_advisory` |
| random 64-byte RGBA8 texture reads from 16 IDs on 32 SBs, header hits (reported, no target) | | 0.262 reads a cycle, 1.96 master R beats a read (all body), 14 cycles from the last body beat to the first R beat | `make sim-verilator CASE=tex_random_hits` |
| the same on 1,024 SBs, header misses (reported, no target) | | 0.124 reads a cycle, 3.05 master R beats a read (0.96 header, 2.09 body), 14 cycles | `make sim-verilator CASE=tex_random_misses` |
| sequential texture scan of RGBA8 in 1 KB bursts (reported, no target) | | 87.9% of 32 B a cycle, 6.92 master beats per SB (1 header, 5.92 body) against 4.69 body beats per SB in the display scan | `make sim-verilator CASE=tex_scan` |
| linear display scan of RGBA8 beside texture reads at 0.079 a cycle (reported, no target) | | 97.14% of 32 B a cycle (97.15% with the texture port idle) | `make sim-verilator CASE=tex_display_scan SIM_ARGS=+targets_advisory` |
| write commits under continuous display reads and texture reads of the same SBs, memory taking one AR in four cycles (reported, no target; the test fails a write whose header lands more than 4,000 cycles after it) | | 203 to 265 cycles from the write to its header, at most 6 display grants in a row while a texture read waits | `make sim-verilator CASE=tex_age_floor` |
| line and branch coverage of the RTL | at least 90% | 97.3% lines (4,313 of 4,433), 96.3% branches (1,720 of 1,787), 104 of 104 cover points hit, over 273 Verilator tests | `make coverage` |

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`, each with its reason.
A WRAP burst that starts inside an SB and wraps back to it makes two pieces of that
SB, and the two may see different write prefixes, as the interface specification states.
Open points and limits:

- One mutant (m22) is waived with its reason in the table. Row m62, which planted m22's fault in the texture return
  buffer's copy of the same line, left the table when both buffers took that line from one slot sub-module. Rows m11,
  m25, m35, m24, m51, m41 and m52 left the table because their lines are gone (the write engine's B tracking, the
  decoder's own width table, the W skid room, the arbiter's preference and the pool log cause were rewritten or moved,
  and the texture port rewrote the decoder's job length and the arbiter's preference again), and rows drawn across the
  units (m43 to m45, m54, m64, m65) or from the lines of body compaction (m55) took their place. Rows m05, m31 and m32
  follow their lines into the return sub-module that both read buffers share, and m18 and m22 into the shared slot
  sub-module. Row m46 mutates an assignment inside a reset branch, which the draw script does not leave out, and m47,
  m50, m53, m67 and m69 to m72 are caught by RTL assertions in the unit builds, not by a testbench compare.
- Formal proofs: W order in the write engine reaches depth 18 and the proofs with partial commits depth 17 (W
  order, strobes inside the reservations) and 16 (header after every B). One further attempt at an unbounded
  header-last proof with partial commits (abc pdr) reached frame 10 in 540 s with no result, so that proof stays
  bounded. The compacted commit proofs of the write engine reach depth 18 (frees only after the header's B, in
  retirement order) and 14 (W beats). On `skf_pool`, with one 8-entry ring, the tail passing only OKAY entries is
  proved unbounded without pointer reloads, to depth 14 with RING_TAIL written back and to depth 18 with a
  reprogramming that leaves RING_TAIL alone. Single hand-out, refills below the tail, no write into a full ring,
  distinct free entries and port stability are proved to depth 14, and all of them to depth 10 with two classes.
  The single hand-out proof does not reach the second-lap case of CP3 (about 17 steps); the unbounded tail proof
  covers it. The 28 proofs of `make formal` take 1,452 s of proof time in all, the longest (`pool_tail_okay`) 282 s.
- The texture proofs are bounded. In the arbiter, every master R beat reaches exactly one output, whose source has
  a read outstanding, to depth 10 (76 s), with reads of all eight sources answered in any order. One attempt at
  an unbounded proof (abc pdr), with the QOS settings still free, reached frame 8 in about 11 minutes with no
  result. The texture return buffer, with two slots, a piece queue of four, two IDs and two SBs, holds one
  decoder job per slot and returns the bursts of each ID in order with their own beats and responses to depth 14
  (64 s), and a burst with another of its ID ahead of it returns at step 9. That proof replaces the RAMs with a
  stand-in whose read data is free, because no property looks at data. The four texture proofs add 159 s of proof
  time.
- The Murphi protocol models (`make model`, outside CI) run six verifiers: `skf_commit` 1,648,302 states in 155 s,
  `skf_commit_tex` 2,052,223 in 163 s, `skf_commit_pool` 306,953 in 46 s, `skf_wrpipe_pool` 336,070 in 60 s,
  `skf_wrpipe` 658,037 in 248 s and `skf_wrpipe_tex` 511,029 in 213 s, measured at a load average of 14 to 28, so
  `skf_wrpipe` runs close to the five-minute limit there (one fault copy of it took 282 s). The message and
  pipeline models are each built a second time with their texture constant set, because reads on both ports in one
  run passed 3.2 million states with over 500,000 still queued. The texture runs read one tile through a texture
  header cache and slot, and leave out display reads, FRAME, slot pressure, several windows and texture
  pass-through. Each model changes exactly one of the format, epoch, body page and layout compares in some runs,
  and `skf_commit` takes the body FIFO credits of PE1. The pool models take one class, three blocks and two SBs,
  with no regions, partial commits or merges, and count a leak on every header write error where the
  specification counts one only when the commit held a block, so their accounting check is a lower bound.
  "Microarchitecture", section "Protocol models", lists what each model leaves out, and `make model-faults` shows
  all 33 deliberate fault copies reported. The two pool models repeat about 190 lines of declarations and message
  rules (the duplicates tool's largest pair), because each model is one file for rumur.
- The hazard testbench runs in Verilator only in CI, because Icarus Verilog takes 9 to 16 minutes a test. Its pool
  tests reach class fallback, exhaustion and discards mostly in their small-pool variants. When POOL_EMPTY rises,
  each compacted SB written since the last quiet point may read back with some of those writes' beats lost, each
  beat whole and never other bytes (a row with more than 256 possible images is checked byte by byte), and every
  such SB is read back whole at the next quiet point (`hazard_pool_small` saw 172 POOL_EMPTY events and 457 loss
  windows, `hazard_pool_video_small` 84 and 475). A lost write can lose part of an INCR burst, because only WRAP
  bursts pin their buffers. The texture client runs beside the pool tests (`hazard_tex_traffic`, `hazard_tex_small`,
  `hazard_tex_video`) and the random and tile tests (`+tex`). With `+tex_writes`, which `hazard_tex_traffic` and
  `hazard_tex_random` set, it also issues write bursts of every kind on the texture port. The top-level testbench
  runs in all three simulators, but most cases run in Verilator only. Icarus Verilog also runs `solid_sbs`,
  `pt_mixed_reads`, `hdr_read_error_reset`, `yuv_solid_raw`, `yuv_empty_planes`, three tile cases and
  `pool_exhaustion`, `pool_cp2_bad_entries` and `pool_write_errors`, and the team's simulator `frame_rgba8_testsrc2`,
  `corrupt_header`, `frame_nv12_testsrc2`, `yuv_corrupt_header`, `pool_exhaustion` and `pool_cp1_frees`. No texture
  case runs in Icarus Verilog or the team's simulator, and the texture buffer's unit testbench runs in Verilator
  only, because Icarus Verilog does not elaborate it.
- POOL_LEAK counts one block for a header write error of a commit that held a block. When the commit held one block
  only and the header did land, that block is also freed by the next commit of the SB, so the count is one too
  high, as the interface specification states. A failed allocation loses its write although the client got OKAY,
  also as specified, and the SB keeps its old image.
- An allocation adds three cycles in the tally stage of the commit decision. Compacted R8 writes are accepted on
  36.89% of cycles against 37.43% with compact clear. Ring refills win AR arbitration even over urgent write-side
  reads. They are bounded by one refill in flight per class and their credits (1 reserved, 3 shared). A refill that
  stops short of its ring beat is prefetched only when the queue is down to 4 entries or an allocation waits, so a
  nearly empty ring can read one beat more than once.
- The reference model runs commits one at a time. A free writes its ring entry at the issue pointer and the tail
  passes it at the next quiet point, and the model refuses a case whose allocation would depend on when a free's B
  returns. `pool_reuse` hands a block freed by one commit to a later SB of the same write and reads it back.
  `pool_check` compares ring memory between head and tail entry by entry with the model's image, except that the
  entries of frees in flight together may be in any order, because the order of commits of different SBs is free
  and memory jitter reorders them. `pool_reset_mid_traffic` zero-fills the headers and carves the pool again after
  its reset; rebuilding the rings from the headers is tested by `pool_reset_cuts` and the hazard pool tests. The
  testbench's block invariant counts only blocks it has seen in a ring or a header, and its pool checks track at
  most 512 pages. The memory model's read and write sides are separate processes, so a read and a write of one
  pool beat in the same cycle are unordered in it.
- No refill is issued in the cycle of a FRAME load, because it could land in the queue that the load drops and
  two SBs would then share a block. `top_pool_reprogram_refill` runs the case, and the assertion `a_slot_window` of
  `skf_pool` requires every valid queue slot of a class to lie between its head and its refill pointer. The pool
  unit testbench drops HOLD in the cycle after a load, as the top does, and two of its cases keep a refill waiting
  through a load, one for another class and one for the class reloaded. A copy of the unit test with HOLD low in
  the load cycle and without `a_load_no_refill` stops at `a_slot_window`.
- `skf_wr_engine.sv` holds about 586 lines of logic, after its pool part moved into `skf_wr_engine_pool.sv` and its
  entry order, write-after-read wait and AW choice into `skf_wr_engine_issue.sv`. Both splits were proved with the
  equivalence target on the new tree and with Yosys's equivalence checks of the old RTL against the new. For the
  first split, the equivalence tool's own comparison of the old netlist with the new RTL gave no answer, because it
  matched no partners for 757 registers.
- Both read buffers take their slot state, hit and LRU choice, stale marking, header lookups and write-after-read
  flag from `skf_rd_slot_ctrl.sv`. The move was proved with Yosys's equivalence checks of the old RTL against the
  new (equiv_simple, then equiv_induct, with the moved registers paired by name and the slot RAMs compared at their
  pins): `skf_tex_buf` in the texture configuration (10,382 points) and `skf_rd_buf` in the display one (7,011).
  The equivalence target also proved the old netlists of both units, each built alone, equal to the new RTL
  (`make eq EQ_TOP=unit NETLIST=...`, 602 s for `skf_tex_buf` and 558 s for `skf_rd_buf`).
- The synthesis tool's lint (`make elab`) gives 12 warnings of an index that can pass the end of an array (SV-276),
  4 of them from release 1.2. They are the ring register decode of `skf_regs`, whose index stays below 10 when the
  address hits a ring register, the pointers of the 3-entry output skid FIFO of `skf_ab_enc` and of the 10-entry
  refill-order FIFO of `skf_pool`, which wrap at the depth, and the region index of `skf_sig_decide`, which stays
  below 3 for every decision that is not partial. None of them can pass the end. The assertions `a_ring_index`,
  `a_pointer_range` and `a_region_index` check this in every run with assertions.

- Release 1.3's routed netlist was never proved equivalent to the RTL: its flat synthesized netlist against the RTL
  gave INCONCLUSIVE in five runs of 60 to 95 minutes. Release 1.4 keeps the top's units as modules in synthesis and
  proves the netlist unit by unit (`make eq-units`), each unit instance against its RTL with the top's parameters
  and the top's own logic with the units as boxes. The verdicts compose because every unit is reset by `rst_ni`
  alone. A check of the top alone passes a netlist whose two instances of one unit are swapped, because the top is
  compared with each instance renamed to its reference box, so only a run of every instance and the top together
  counts. Faults planted in copies of a synthesized netlist (a NAND2 made a NOR2, an inverter made a buffer, two
  port connections swapped, a port tied to a constant, two instances of a unit swapped) all made the run fail
  (`tools/README.rst`).
- CI time. A clean-clone run of `bash .ci/run` with an empty HOME on the machine's eight cores, with little else
  running, took 25.3 minutes on commit f5ad1e2. Lint, elab, `make formal` (32 of 32), `make mutants` (71 killed, one
  waived), `make test` (301 passed, `hazard_tex_tile_toggle` failing as listed) and `make coverage` passed, and the
  run left 605 MB in `build/`. The last two-core run, held to two cores (`taskset -c 6,7`) while other work ran on
  the other six, took 84.2 minutes on commit dd2b2a2, before the sharing described next, and the flow has not been
  timed on two cores since. Under `make ci` the coverage stage's runs of the Verilator tests stand for the test
  stage's. `make test` runs the rest of the list beside coverage and then reports every test of `dv/tests.txt` from
  the two runs, with the known issues applied, so a test that fails in either run, or has no result, fails the test
  stage. `make test` alone still runs the whole list. The test stage keeps runs of its own where the coverage build
  can simulate other stimulus, because some testbenches draw random handshakes in several processes and Verilator
  orders these differently once the cover modules are bound in. In a full eight-core run the two builds gave the same
  log for 199 of 202 top-level runs and 18 of 20 unit runs (apart from the simulator's own timing lines). The kept
  runs are those of the commit and sig_decide unit testbenches, the bus model self-test, every top-level run with
  added backpressure or jitter and the random-init run (`dv/coverage.py`), 45 in all. The two stages also share the
  generated cases, and `make mutants` runs the baselines of tests that make the same testbench one after another in
  one copy of the tree. Each mutant row with a top-level test still builds the whole top-level testbench, because the
  mutated module is compiled into the one model.
- Pass-through reads of all slave IDs of one port share one master ID (0x30 on the display port, 0x31 on the
  texture port), so one slow target delays the pass-through reads of every ID of that port issued after it.
- The source latency of the two virtual SoC clocks is the early end of the release 1.1 layout's tree at each corner
  ("Microarchitecture", section "Pipelines and budgets"). It is not taken anew from each layout, although `make pnr`
  prints the ranges of the current one.
- A P010 frame that ffmpeg converts from 8-bit testsrc2 carries copies of the top bits in bits 5:0, so nearly every
  tile of it is stored raw by the low-bit rule. The P010 figures above come from a frame converted through
  yuv420p10le, whose bits 5:0 are clear, and `frame_p010_direct` keeps the direct frame.
- Verilator counts no `case` arm whose statement is a `return`, so the package and unit functions written that way
  show as missed lines and branches in `make coverage` although the unit tests reach them.
- A partial write whose old header is corrupt, or cannot be read on either attempt, fills its holes with zeros and
  raises MERGE_HDR_ERR or MST_RD_ERR. Reads then return OKAY with zeros in those bytes, as the interface
  specification states, because the old bytes are unknown.
- After FRAME changes the format, tile_elim or compact of a surface on the same buffers, or moves POOL_BASE, the
  old image is given up, as the software rules of the interface specification state. Software that must keep it
  moves the surface to new buffers, and before blocks of a given-up compacted image return to a ring it zero-fills
  the image's headers and writes INVALIDATE.
- On testsrc2 frame 1 after frame 0, only one of the 98 SBs that change is committed in part. Of the others, 35
  were solid before, 27 have a tile that outgrows its reservation, 19 are solid now, 10 exceed the run limit and 6
  fail the beat rule (the reference model's count), so tile_elim saves 256 bytes on that frame.
- The reset-in-mid-traffic test runs on a tile_elim surface with full commits only (`top_reset_mid_traffic_tile`),
  because its check takes the first frame written as the old image. Resets between the writes of a partial commit
  are covered by `top_tile_reset_cuts`, and resets under random partial traffic by the hazard testbench.
- The header cache and the decoder's gather share one package function for the run start offsets
  (`run_spans`). Over rtl/ alone, the duplicates tool finds 336 pairs of places, and 321 of them are alike only in
  shape (port lists, reset branches, handshake assertions and the four-group length prefix sums of `skf_dec` and
  `skf_hdr_cache`). The 15 pairs with identical lines are the ports and connections of units that share an
  interface (the display and texture read buffers and their slot sub-modules, the header cache and its issue stage,
  the write fronts and the texture write sink), the slave and master AXI structs of `skf_pkg`, which differ only in
  the ID width, the stability assertions of several handshakes and the closing lines of nested always blocks.
- Synthesis of the texture design moves by more than 100 ps between runs whose source differs elsewhere, so its
  worst path changes from run to run. The signed-off RTL meets 3.0 ns by +43.7 ps in two runs. Runs on the first
  layout's commit and on commits between it and the signed-off one gave -19.7 ps on the APB read into
  `u_regs/read_data_q`, -5.1 ps on `u_tex_front`, and -165.6 ps on the pool's refill pick from its retry register,
  -66.9 ps on `u_regs/saved_q` and -60.8 ps on the write front's surface decode in one run. Those paths are within
  the run-to-run spread of the signed-off figure, so an RTL change elsewhere can make `make synth` miss again.
  Restructurings of the pool refill pick, the SAVED carry and the surface decode were prototyped, and Yosys's
  equivalence checks proved their registers and outputs unchanged, but they are not merged. About 700 ps of the APB
  path is the fan-out of the PADDR bits, which synthesis times before any buffering and the layout repairs. Decoding
  PADDR into register selects registered in the setup phase, with PRDATA formed from flops in the access phase,
  takes the decode off the input path. A prototype of it gave `skf_regs` alone +1164.2 ps on its APB input paths
  against +376.7 ps and passes the register and counter tests, but it reads counters one cycle later and is not
  merged.
- Random 64-byte texture reads reach 0.262 reads a cycle with header hits (about 0.25 budgeted in the plan) and
  0.124 with misses (about 0.13 budgeted). The texture header cache queues up to 16 pushed jobs ahead of the
  decoder, one per texture read credit, so the credits (and with misses the 8 MSHRs) are the limit. The texture AR
  still waits in 73% and 86% of cycles, with the texture return buffer's piece table full. Synthesized alone at
  3.0 ns, the texture issue unit with that queue takes 4,099 µm² and keeps +562.7 ps slack.
- The aged texture sources take turns through a round-robin arbiter of their own, and the TX2 rule of the interface
  specification holds per AR: at most one display grant between an aged texture AR and the next texture grant, and
  an aged AR waits for at most k display and k - 1 texture grants when k sources are aged, with no other source
  granted twice meanwhile. `unit_mst_arb` and `unit_mst_arb_aged_three` check every texture grant of their age
  cases against these rules (ARs aged together, a few cycles apart and back to back) and see 66, 66 and 66 grants,
  and 84, 83 and 83, in the two back-to-back cases. `tex_age_floor` checks runs of display grants (at most 8) and
  the 4,000-cycle bound on the write-after-read wait.
- `tex_read_during_write`, `tex_merge_busy` and `tex_pool_reuse` compare memory through reads, not as an image,
  because a texture read that closes a FILL buffer commits its beats early and memory can then hold the same
  image in another layout than the model's. On a compacted surface each early commit also takes a block and frees
  one, and the commits of different SBs retire in either order, so `tex_pool_reuse` checks the block invariant,
  POOL_LEAK and the signatures rather than which block each SB holds. A texture burst across surfaces is not
  tested, because the 4 KB rule of AXI and page-sized surfaces rule it out.
- The coverage build warns of circular logic (UNOPTFLAT) on `slot_pick` of both read buffers and `id_request` of
  `skf_rd_return`. Neither is a real loop. The slot field of `slot_pick` is picked by its own hit field, and
  `id_request` is formed in the process that also decodes the arbiter's grant of it.
- A texture grant leaves the round-robin pointer above both display sources alone, so display header fetches and
  body reads keep taking turns at every TEX_AR_AGE. `unit_mst_arb` checks that they alternate in its age cases,
  and assertions check the aged turn.
- A review of the RTL of this release left these points open, none of them a functional fault:
  - The slot choice of both read buffers evicts the least recently used free slot even while empty, stale or failed
    slots sit unused after a flush or stale marking, as the specification says. A prototype that moves dead slots to
    the old end of the order is not merged.
  - The 16-entry texture job queue is 4,256 bits of flops, which stay flops only because the synthesis memory limit
    was raised for the pass-through buffers, and the unit testbench does not fill it.
  - The write engine keeps 7 bits of burst beats per tile where 3 would do (896 flops where 384 would).
  - The LRU order matrix of each slot set stores every bit twice.
  - `a_one_waiter_update` of the header cache tags cannot fail.
  - The credit class vectors of the arbiter use an unnamed width.
- The scan targets are set against memory with 60 cycles of latency, and FETCH_LEAD's reset value of 64 is sized
  for it. A probe of about 60 RGBA8 contents with the reset value (`SIM_ARGS=+dram_latency=N`, reported, no target)
  gave first data of 25 to 36 cycles on cold starts at 40 cycles of latency, where body reads leave early, and
  scans of 79% to 96% at 80 cycles, where the lead is below the round trip. Software sets FETCH_LEAD for the
  memory it has (see "Microarchitecture", section "Rates per format").
- The layout removes 445 flops that nothing reads, which synthesis keeps while the units are modules, 144 of them
  nine bits of every surface descriptor in `u_regs/active_q`.
- The hazard testbench's texture client does not join `frame_mid_traffic` or `mshr_waiter` (both stop with "no
  texture read was accepted"), and `hazard_tex_tile_toggle` fails in the testbench, as `dv/known_issues.txt` says.
  The reference model's case setup never passes a surface's enable bit and the testbench always writes it set, so no
  case disables a surface (`pool_cp4_given_up` disables surface 0 in the model only).
- A write that a texture read splits into parts can keep some parts and lose others to a failed allocation, as the
  interface specification states, and the last part of such a write can stay open in its buffer, holding
  STATUS.IDLE low, until a read, FRAME or INVALIDATE closes it.
- The change of commit bee5714 only narrows `a_slot_window` of `skf_pool` to the slots a small ring can use. No
  test of a correct design can fail without it, because the design never fills the slots it leaves out. A copy
  with a planted fault that fills slot s + 16 beside slot s of an 8-entry ring changes no output and is caught by
  `unit_pool_q32` only with that change. The top-level testbench takes a `PoolQueue` parameter, but CI builds the
  top with the default queue of 16 only, because a second build costs about 5 CPU-minutes. `pool_ring8_rewrites`
  and `pool_ring8_full` passed by hand on a build with a queue of 32 (`SIM_PARAMS=-GPoolQueue=32
  SIM_BUILD=build/tb_q32`).
- The scan probes of `dv/ref/scan_probe_cases.py` give the same figures on the plain, three-region and compacted
  surface of each frame, because their frames are written whole and few SBs end in a partial commit. The scan of a
  partly rewritten surface in the regression, `top_scan_throughput_tile_partial`, runs with `+targets_advisory`.
- The tests whose coverage runs stand for the test stage's under `make ci` keep their own random handshakes, so a
  change of the cover modules can change the stimulus of such a test between `make test` and `make ci`. Both runs
  apply the same checks.
- `dv/mutants/run.py` passes `OPT_FAST=-O0` and its kin to every test command, but the top-level testbench's
  `-CFLAGS -O1` follows them on the compiler's line, so top-level mutant builds are compiled at `-O1`.
- `top_read_prefix_floor` takes "another read of X" in "Requests that meet" to include reads on the other slave
  port, and checks display and texture reads against one prefix floor.
