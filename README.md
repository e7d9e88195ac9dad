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
timing constraints in `syn/`.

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
Murphi protocol models (Debian package rumur), `make synth` synthesizes and times the full design at the slow
corner, and `make formal-sva` runs the formal properties as assertions in the team's simulator. `make eq` proves
the synthesized netlist, or a routed one given as `NETLIST=file`, equivalent to the RTL (`EQ_TOP=unit` for one
unit), and `make gate-sim` plays the case `elim_four_sbs` on the netlist in the four-state simulator from X,
failing if any valid, ready, PREADY, PSLVERR or `irq_o` is unknown out of reset. Team tools, sections Equivalence
and Gate-level simulation, gives their settings and results.

Everything that names the team's own synthesis, layout, simulation and equivalence tools is in `tools/`, with its
own README.

## Measured results

Every figure below comes from the make target named beside it, on the regression's fixed seeds, against the
DRAM model with 60-cycle latency.

| target | requirement | measured | make target |
|---|---|---|---|
| write path accepts full-SB RGBA8 writes, testsrc2, no master backpressure | at least 95% of cycles | 99.98% | `make sim-verilator TEST=write_throughput CASE=frame_rgba8_testsrc2` |
| the same on incompressible noise (reported, no target) | | 92.42% | `make sim-verilator TEST=write_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| linear display scan of compressed RGBA8 | at least 90% of 32 B a cycle | 93.10% | `make sim-verilator TEST=scan_throughput CASE=frame_rgba8_testsrc2` |
| first data after the SB's last body beat | at most 14 cycles | 11 cycles | same as above |
| the same scan on noise (reported, no target) | | 90.70% | `make sim-verilator TEST=scan_throughput CASE=noise_rgba8 SIM_ARGS=+targets_advisory` |
| DRAM bytes written, testsrc2 256x256 RGBA8 | at most 60% | 24.04% | `make sim-verilator CASE=frame_rgba8_testsrc2` |
| DRAM bytes written, smptebars 256x256 RGBA8 | at most 60% | 17.55% | `make sim-verilator CASE=frame_rgba8_smptebars` |
| identical second frame | no header or body bytes | 0 header, 0 body, 0 signature beats | `make sim-verilator CASE=elim_second_frame` |
| line and branch coverage of the RTL | at least 90% | 98.3% lines, 95.6% branches, 40 of 40 cover points hit | `make coverage` |
| worst setup slack at 3.0 ns, slow corner, before placement (381,845 cells, 79,027 flops, 64 register-file macros) | at least 0 | +18.6 ps | `make synth` |

## Known issues

Tests that fail today are listed in `dv/known_issues.txt`, each with its reason.
Open points, missed targets and parts not built:

- `make pnr` (place and route of every block) is not written yet, so no figure after placement exists. The
  synthesis figure above uses ideal clocks and fan-out wire estimates.
- A master error on the old header read of the write side makes the new body go to half 0, which may be the live
  half. A reset or a write error before the new header lands can then leave that SB neither wholly old nor wholly
  new.
- A format change that keeps the same body buffer cannot keep every SB wholly old or wholly new across a reset,
  because SB k of the new format can overlap the body slot of SB k of the old one. Software must move a surface to
  new buffers when it changes the format, or wait for IDLE after FRAME before a reset.
- Pass-through reads of different slave IDs are serialized through one return queue, which limits pass-through
  read bandwidth when IDs alternate.
- One mutant (m22) is waived with its reason in the table. The bounded formal proof of W order in the write
  engine reaches depth 18, not an unbounded result.
- The hazard testbench runs in Verilator only in CI, because Icarus Verilog takes 9 to 16 minutes a test; the
  top-level testbench runs in all three simulators.
