# Brienz-AE

Brienz-AE is a radiation-tolerant, 64-channel on-detector autoencoder and anomaly
trigger for IHP SG13G2 at 64 MHz. Every calorimeter frame (four 192-bit words, one
every four cycles) is calibrated, run through a 3x3 convolution and a dense layer to
16 six-bit latents, scored for anomalies and sent on a 32-bit trigger link exactly 32
cycles after its last word. Frames wait in a 256-slot latency buffer, and accepted
ones are read out on a second link. A decoder rebuilds the activation grid from the
latents, and its squared reconstruction error can set the anomaly bits in place of the
distance score or together with it. Control state is triplicated, parameters are
scrubbed from SECDED golden copies, and datapath registers carry parity.

```
             fe_* (192 b / cycle)
                  |
   fc_* --> bz_timing ------------------------------+
                  |  slot grid, commands            |
                  v                                 v
   +------------ bz_encoder -------------+    bz_readout <---- bz_latency_buffer
   | bz_capture -> bz_conv -> bz_dense   |     accept ctrl       4 banks + meta
   |      |        -> bz_scorer -> delay |     derandomizer      (SECDED, SRAM)
   +------|------------|--------^----|---+     serializer             ^
          |   latents, |  recon |    | result      |                  |
          |       acts v        |    |             |                  |
          |    +-- bz_decoder ---+   |             |                  |
          |    | dense, trans-   |   |             |                  |
          |    | posed conv,     |   |             |                  |
          |    | error           |   |             |                  |
          |    +-----------------+   |             |                  |
          | raw words                |             |                  |
          +--------------------------|-------------|------------------+
                                     v             v
                              bz_trig_framer   ro_* (32 b, valid/ready)
                                     |
                               trig_* (32 b)

   scl/sda --> bz_i2c_target --> bz_regfile --> bz_weight_store --> encoder parameter flops
                                     |          u_store, u_dec_store   (bz_param_bank, parity)
                                 bz_seu_mgr     golden SRAMs, sweeps,  decoder parameter flops
                                                queues
```

## Features

- Fixed latency of 32 cycles from word 3 to trigger word 0, one frame per slot.
- Capture with pedestal, 10-bit gain, zero suppression and module scale; 8 filters of
  3x3 on 288 multipliers; dense layer on 512 multipliers; weighted squared-distance
  score against two 24-bit thresholds; 10-bit energy sum.
- Fast commands in an (8,4) extended Hamming code; triplicated crossing and period
  counters.
- 128-bit trigger frames with CRC-8, idle frames, alignment and PRBS training.
- 256-slot latency buffer in IHP single-port macros with SECDED, 8-entry
  derandomizer, 27-word records with CRC-16, throttle and flagged drop records.
- I2C target up to 1 Mbit/s with glitch filter, triplicated register file, parameter
  load and readback, configuration and run states.
- Golden parameter copy in SRAM with SECDED, a scrub round of at most 2,560 cycles,
  parity on every working word, and event counters with sticky flags.
- Decoder from the 16 latents back to the 8x8 grid: a dense layer of 16 to 128 on 512
  multipliers, a transposed convolution in scatter form on 264 multipliers, and the
  squared reconstruction error against two 24-bit thresholds. ANOMALY_MODE forms each
  anomaly bit from the distance score, the reconstruction error, either or both, with
  the same 32-cycle latency. The decoder's 2,253 words have their own golden SRAM,
  sweep, counters, sticky flags and bad-address register, and a disabled decoder
  neither sweeps nor counts.

The ports, formats, registers and error behaviour are specified in
`doc/interface.rst`. The unit structure and internal timing are in `doc/design.rst`,
the review findings in `doc/design_review.rst` and the open items in
`doc/known_issues.rst`. The register header for software is `sw/bz_regs.h`.

## Building and testing

The test command is

```
make ci
```

which runs `make lint`, `make elab`, the SymbiYosys proofs of `make formal`, every
unit and top-level test with coverage collected (the random upset campaign
`top-campaign` among them), `make accuracy`, the coverage report with the test plan's
cover points and every mutant, and closes with a count of passed and failed targets.
Targets start as soon as what they depend on has finished, longest first, and all
builds go through one compiler cache. It needs Verilator 5.052, slang, Yosys 0.69
with `read_slang`, SymbiYosys, ccache, Python 3 with NumPy, onnx and onnxruntime, and
`PDK_ROOT` pointing at a PDK tree with `ihp-sg13g2`. Other targets:

| Target | What it does |
|---|---|
| `make unit-<name>` | one unit test in `dv/unit/<name>` |
| `make top-build`, `make top-<name>` | the top-level testbench and one of its tests; the build first lists every flop and memory of the elaborated design as upset targets |
| `make top-campaign` | random single upsets of flops and SRAM bits under full traffic, every frame and record against the model |
| `make campaign-long` | the same on seeds 101 to 104 with 1,500 upsets each, outside `make ci` |
| `make seeds SEEDS="2 3 4 5 6"` | every top-level test on more seeds, outside `make ci` |
| `make accuracy` | latents of the RTL against the floating-point network |
| `make top-full_load_enc0` to `enc3`, `make top-full_load_dec0` to `dec3` | every parameter word of both stores loaded and read back over I2C at 1 Mbit/s, split by address range into eight tests that run side by side |
| `make mutant-<id>`, `make mutants` | one-line RTL faults against the tests that should catch them (`dv/mutants`) |
| `make synth` | synthesis to SG13G2 cells mapped for delay at 64 MHz, the triplication check, design-rule repair and pre-placement timing per unit (OpenROAD); `SYNTH_TOP=<unit>` times one unit alone |
| `make gate` | the netlist of `make synth` in Icarus from X with the project's SRAM models: control outputs known after reset (`GATE_ARGS=+RESET_ONLY`), or the four shifts and the run request over I2C at 1 Mbit/s and the 200 NumPy frames of `dv/tests/cases` compared on the trigger link (`GATE_ARGS=+FRAMES=<n>` takes fewer); `GATE_NETLIST` names another netlist |
| `make gate-rtl` | the testbench of `make gate` on the RTL in Verilator, to check the testbench itself |
| `make pnr` | place and route of single blocks with the OpenROAD flow, `PNR_BLOCK` picks them |

The test plan is `doc/test_plan.rst`.

## Layout

`make pnr` places and routes single blocks with the OpenROAD flow scripts for IHP
SG13G2 at 64 MHz at the slow and fast corners, from `syn/pnr/config.mk` and one
constraint file, `syn/pnr/bz_block.sdc`. It needs `FLOW_HOME` and `PDK_ROOT`, runs
outside `make ci` and works in `$(BUILD)/pnr/<block>`. `scripts/pnr_report.py` prints
one line per block and fails when a figure is missing, when setup or hold slack is
negative at either corner, when a slew or capacitance limit is exceeded, when a DRC
violation or an unrouted net remains, or when the power-grid check is missing or finds
a fault. That check runs after the final report of every block
(`syn/pnr/power_grid.tcl`): every supply pin of every standard cell and macro must be
on VDD or VSS, and the flow's `check_power_grid` must find every instance of both nets
joined to the grid. Drivers over the platform's fanout limit of 8 are counted and do
not fail a block. The latency buffer's floorplan checks its pin regions against the
block's ports and stops when a port bit has no region or a named bit is not a port.
Capture, convolution and dense layer are far past 40,000 cells, so one slice of each
is laid out. An input driven by a register of the neighbouring unit is budgeted 20 %
of the period outside the block, an output caught by a register of the neighbour
also 20 %, and a port with logic on both sides half the period.

| Block | Layout | Cells after synthesis |
|---|---|---|
| `bz_latency_buffer` | whole unit, 17 SRAM macros in four pairs of rows facing one pin channel each, 1.77 x 1.63 mm die | 1,137 and 17 macros |
| `bz_capture_lane` | one of the 64 capture lanes | 3,159 |
| `bz_scorer` | whole unit | 19,418 |
| `bz_conv_filter` | one of the eight filters | 27,688 |
| `bz_dense_latent` | one of the 16 latents | 33,980 |

## Release

This is release 1.0. Every figure of the table below was measured on its RTL: `make ci`
from a clean clone with an empty HOME, `make synth` with the triplication check,
`make gate` with and without `GATE_ARGS=+RESET_ONLY`, `make campaign-long`,
`make seeds SEEDS="2 3 4 5 6"` and `make pnr` for every block. The layouts ran before
the last changes to the weight store and the framer, which are in none of the five
blocks. The only other source change since then, an addition to `bz_pkg` that no block
reads, leaves each block's flattened Yosys netlist identical to that of this release.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| latency, word 3 to trigger word 0 | 32 cycles on every frame of every top-level test | 32 cycles, every frame | `make top-latency`, `make top-sustained` |
| throughput | one frame per slot over 5,000 slots, none lost | one frame per slot | `make top-sustained` |
| scrub round, word 0 to word 0 | at most 2,560 cycles, proved for every input sequence | at most 2,560 cycles | `make formal-scrub`, `make unit-store` |
| random single upsets, CI seed | 800 upsets (396 in flops, 404 in SRAM) over 63,803 flop bits in 7,006 registers and 275,200 SRAM bits: no unflagged frame or record in 46,582 frames and 9,318 records, no trigger frame failing CRC-8, 32 cycles on every frame, all 240 upset parameter words repaired, the slowest in 2,371 cycles | every differing frame or record flagged, every upset word repaired within 2,560 cycles, 32 cycles on every frame | `make top-campaign` |
| random single upsets, four seeds | 6,000 upsets on seeds 101 to 104 (2,993 in flops, 3,007 in SRAM) over 63,803 flop bits in 7,006 registers and 275,200 SRAM bits: no unflagged frame or record in 346,149 frames and 69,292 records, no trigger frame failing CRC-8, 32 cycles on every frame, all 1,635 upset parameter words repaired, the slowest in 2,380 cycles | as above | `make campaign-long` |
| directed upsets of the trigger frame words | all 384 bits of the three copies of the four frame-word registers flipped one at a time, each word in every cycle of its frame: every one of 9,947 frames equal to the model with a good CRC-8 and no suspect bit, TMR_CORRECTED one higher per flip | every upset outvoted, no frame changed | `make top-framer_word_upset` |
| directed upsets of the weight store's write register, the bank select copies and the encoder's phase copy | 24 flips in the write register on four used words: a control copy is outvoted and counted once in TMR_CORRECTED, a data or parity flip is written as held and its word flagged at use and repaired in 13 to 16 cycles. 44 flips of bank select copies and 99 of the phase copy are all counted in TMR_CORRECTED with every frame equal to the model | every upset outvoted, or flagged and repaired | `make top-store_write_upset`, `make top-bank_select_upset`, `make top-phase_upset` |
| latents within 1 LSB of the float network | 100.00% of 160,000 latents (10,000 frames), every RTL latent equal to the NumPy integer encoder | at least 99% | `make accuracy` |
| line and branch coverage of the RTL | 98.5% of Verilator's points (590 of 599) over every unit and top-level test, 7 points excluded with their reasons in `dv/coverage_exclusions.txt` | 90% | `make ci` (coverage-report) |
| cover points of the test plan | 176 of 176 hit, none of the 203 points named in `doc/test_plan.rst` missing from the data | every point hit | `make ci` (coverage-report) |
| mutants killed | 29 of 30 killed, M09 waived with its reason in `dv/mutants/waivers.txt`; M03, M21, M25 and M29 left the table | every survivor killed, proved or waived (at most 2) | `make ci` (mutant-*) |
| top-level tests on more seeds | seeds 2, 3, 4, 5 and 6: every one of the 28 top-level tests passes on each seed | every test passes | `make seeds SEEDS="2 3 4 5 6"` |
| triplicated bits kept as three flops | all 3,089 bits of 348 registers (25 bits constant in all copies) | every bit | `make synth` |
| synthesized size | 604,239 cells of which 19 are SRAM macros, 9.03 mm2 of standard cells; dense layer 334,925, convolution 133,786, capture 47,007, readout 30,660, weight store 25,219, scorer 15,695, framer 3,580 | | `make synth` |
| setup slack at 64 MHz, slow corner, before placement | +5.50 ns after design-rule repair, without wires or clock tree (golden SRAM output to the store's read register); hold -0.55 ns before the clock tree | no negative slack | `make synth` |
| slew, capacitance and fanout violations after repair | none | none | `make synth` |
| control outputs after reset, gate-level netlist from X | every control output known in each of the 200 cycles after reset | every control output known | `make gate GATE_ARGS=+RESET_ONLY` |
| trigger frames of the gate-level netlist from X | 200 of 200 frames equal to NumPy in all 128 bits, word 0 32 cycles after word 3 on each, every control output known in every cycle after reset; 7,634 cycles in 3,587 s of Icarus with 2.1 GB on a machine loaded with layout and test runs | every frame equal, 32 cycles on every frame | `make gate` |
| layout of the capture lane at 64 MHz | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, every supply pin and instance joined to the VDD and VSS grids, setup +0.95 ns slow and +5.16 ns fast, hold +0.41 and +0.19 ns, 3,299 cells; one driver over the fanout limit of 8 | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=bz_capture_lane` |
| layout of the latency buffer at 64 MHz | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, every supply pin and instance joined to the VDD and VSS grids, setup +4.24 ns slow and +6.62 ns fast, hold +0.66 and +0.19 ns, 7,476 cells of which 2,858 tie the macros' test and mask pins, 1.77 x 1.63 mm die; three drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_latency_buffer` |
| layout of the scorer at 64 MHz | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, every supply pin and instance joined to the VDD and VSS grids, setup +1.64 ns slow and +3.45 ns fast, hold +0.48 and +0.20 ns, 20,851 cells; 107 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_scorer` |
| layout of the convolution filter at 64 MHz | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, every supply pin and instance joined to the VDD and VSS grids, setup +4.05 ns slow and +6.28 ns fast, hold +0.48 and +0.20 ns, 22,321 cells; 53 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_conv_filter` |
| layout of the dense latent at 64 MHz | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, every supply pin and instance joined to the VDD and VSS grids, setup +1.00 ns slow and +3.20 ns fast, hold +0.49 and +0.20 ns, 28,446 cells; 125 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_dense_latent` |

The proofs of `make formal` are complete (k-induction or PDR), not bounded: one
upset copy never changes a voted output, the accept path neither loses nor
duplicates an entry and keeps order with drops, and the scrub round bound.
