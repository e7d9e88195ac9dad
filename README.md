# Skimmia-FBC

Skimmia-FBC is a lossless framebuffer compression controller for a mobile GPU and its display pipeline. It sits
between the GPU writer and the display reader (one 256-bit AXI4 slave port) and the interconnect (one 256-bit AXI4
master port), with an APB4 register port, on one clock at 333 MHz in ASAP7. Surfaces are compressed in 16x16-pixel
superblocks (SBs) of sixteen 4x4 tiles, each tile delta-coded per channel, and each SB is stored as a header, a body
slot and sixteen tile CRC-32 signatures that let an unchanged SB skip its writes.

```
                 +------------------------------- skf_top --------------------------------+
  AXI4 slave     |  skf_wr_front --> skf_sig, skf_enc_xform --> skf_enc_pack              |
  (GPU writes,   |   (assembly      |                                |                     |
   display  ---->|    buffers) <----+---- in-place packed body <-----+                     |
   reads)        |        |         +--> skf_sig_cache (prefetch, elimination, header)     |
                 |        |                     |                                          |
                 |        +-------------> skf_wr_engine (body, signatures, header last) -->|--+
                 |                                                                         |  |
                 |  skf_rd_front --> skf_rd_buf <-- skf_dec <-- skf_hdr_cache (headers,  ->|--+--> skf_mst_arb --> AXI4
                 |   (split,          (8 SB slots,   (32 B a      MSHRs, body fetch)       |       master
                 |    hazards)         per-ID return) cycle)                               |
                 |                                                                         |
  APB4 --------->|  skf_regs (16 descriptors with shadows, FRAME, counters, interrupt) ---> irq_o
                 +-------------------------------------------------------------------------+
```

## Features

- Six pixel formats: R8, RG8, RGB565, RGBA8, RGB10A2 and RGBA16F, with the reversible YCoCg-R transform and an
  order-preserving map for half floats. The bit-level format is in `doc/format.rst`.
- Per-channel left/above prediction with one residual width per channel and tile, a raw escape for tiles that do
  not compress, and header-only solid SBs.
- Transaction elimination from per-tile CRC-32 signatures, guarded by a signature digest, the descriptor epoch and
  the body base kept in the header.
- Header-last commit into alternating body halves, so every SB in memory is wholly old or wholly new.
- Pass-through of addresses outside every surface, with whole-part write buffering.
- 16 surface descriptors with shadow copies applied by FRAME, INVALIDATE, per-surface counters and an interrupt.

The ports and registers are specified in `doc/interface.rst`, the microarchitecture in `doc/architecture.rst`,
and the plan's review in `doc/design_review.rst`. Software uses `sw/skf_regs.h`.

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator (`-Wall`) and slang on both shipped builds (`rtl/skf.f` with behavioural RAMs,
`rtl/skf_macro.f` with the PDK register-file macros). `make test` runs the reference model's self-checks, the unit
testbenches and the top-level testbench in Verilator and Icarus Verilog and in the team's simulator, from the list
`dv/tests.txt`, and ends with one line `N passed, N failed`. `make elab` runs the synthesis tool's lint for
latches, loops and undriven or multiply driven nets. `make model` runs the two Murphi protocol models (Debian
package rumur), outside CI. `.ci/run` installs what CI needs and runs the test command.

Everything that names the team's own synthesis, layout, simulation and equivalence tools is in `tools/`, with its
own README.

## Measured results

Results are filled in from the make targets that measured them; a figure without its target was not measured.

| target | requirement | measured | make target |
|---|---|---|---|
| DRAM bytes written, testsrc2 256x256 RGBA8 | at most 60% | 24.0% (reference model) | `python3 dv/ref/gen_case.py frame_rgba8_testsrc2` |
| DRAM bytes written, smptebars 256x256 RGBA8 | at most 60% | 17.6% (reference model) | `python3 dv/ref/gen_case.py frame_rgba8_smptebars` |

## Known issues

See `dv/known_issues.txt` for the tests that fail today, each with its reason. Features not yet built and targets
not yet met are listed here.
