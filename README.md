# Brienz-AE

Brienz-AE is a radiation-tolerant, 64-channel on-detector autoencoder and anomaly
trigger for IHP SG13G2 at 64 MHz. Every calorimeter frame (four 192-bit words, one
every four cycles) is calibrated, run through a 3x3 convolution and a dense layer to
16 six-bit latents, scored for anomalies and sent on a 32-bit trigger link exactly 32
cycles after its last word. Frames wait in a 256-slot latency buffer, and accepted
ones are read out on a second link. A decoder rebuilds the activation grid from the
latents, and its squared reconstruction error can set the anomaly bits in place of the
distance score or together with it. The network's shape (convolution stride and
filters, latents in use, decoder filters) is programmable within the built arrays at
the same schedule. Control state is triplicated, parameters are scrubbed from SECDED
golden copies, and datapath registers carry parity.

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
- Programmable layer shapes in the SHAPE register: a convolution of stride 2 with 1 to 8
  filters or of stride 1 (valid 3x3 windows, 6x6 outputs) with 1 or 2 filters, 1 to 16
  latents and 1 to 8 decoder filters, on the same multipliers and with the same
  32-cycle latency. Outputs of filters, lanes, steps and latents not in use are 0, only
  the words that a shape reads are parity-checked, and a shape that the arrays cannot
  run is refused.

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
Targets start as soon as what they depend on has finished, the unit tests and the
first mutant of each unit while the top-level testbench builds, and all builds go
through one compiler cache, which the other mutants of a unit draw on. It needs
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, ccache, Python 3
with NumPy, onnx and onnxruntime, and `PDK_ROOT` pointing at a PDK tree with
`ihp-sg13g2`. Other targets:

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
Capture, convolution, dense layer and the decoder's dense layer and transposed
convolution are far past 40,000 cells, so one slice of each is laid out. The slice of
the transposed convolution is one filter with its weights, products and partial sums,
and the sum across filters, the carried partial sums, the bias and the requantization
lie outside it. The slice of the convolution is filter unit 1, which has both the
window and the weight selects of the stride. The decoder's error stage and activation
delay are laid out whole. The decoder's dense group is placed at 30 % utilization
instead of 45 %, because its row selects left detailed routing congested in Metal2 at
45 %. An input driven by a register of the neighbouring unit is budgeted 20 %
of the period outside the block, an output caught by a register of the neighbour
also 20 %, and a port with logic on both sides half the period.

| Block | Layout | Cells after synthesis |
|---|---|---|
| `bz_latency_buffer` | whole unit, 17 SRAM macros in four pairs of rows facing one pin channel each, 1.77 x 1.63 mm die | 1,137 and 17 macros |
| `bz_capture_lane` | one of the 64 capture lanes | 3,159 |
| `bz_scorer` | whole unit | 20,111 |
| `bz_conv_filter` | filter unit 1 of eight, with both selects of the stride | 32,033 |
| `bz_dense_latent` | one of the 16 latents | 33,263 |
| `bz_dec_dense_group` | one of the eight filter groups of the decoder's dense layer | 38,196 |
| `bz_dec_tconv_filter` | one of the eight filters of the transposed convolution, without the sum across filters | 14,022 |
| `bz_dec_error` | whole unit | 10,138 |
| `bz_dec_act_delay` | whole unit | 15,130 |

## Release

Release 1.0 is the design without the decoder. The revision before this one added the
decoder, its weight store and the reconstruction score. This revision adds the
programmable layer shapes and rebuilds the decoder's activation delay as entries
written in turn. Figures marked "release 1.0" or "previous revision" in the table below
were measured on that RTL and have not been repeated on this revision. Every other
figure was measured on this revision's RTL.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| latency, word 3 to trigger word 0 | 32 cycles on every frame of every top-level test, in every anomaly mode and in 17 layer shapes (54,927 frames in `top-shape_latency`) | 32 cycles, every frame | `make top-latency`, `make top-sustained`, `make top-dec_latency`, `make top-shape_latency` |
| throughput | one frame per slot over 5,000 slots in distance mode and 5,200 slots in the reconstruction, either and both modes, and over at least 2,000 slots in each of six shapes, none lost | one frame per slot | `make top-sustained`, `make top-dec_latency`, `make top-shape_latency` |
| scrub round, word 0 to word 0 | at most 2,560 cycles in both stores, proved for every input sequence with the store enabled | at most 2,560 cycles | `make formal-scrub`, `make formal-scrub_decoder`, `make unit-store` |
| random single upsets, CI seed | 800 upsets with the decoder enabled (394 in flops, 406 in SRAM) over 111,896 flop bits in 12,826 registers and 331,520 SRAM bits, 157 of them in the decoder and 98 in its store: no unflagged frame or record in 47,112 frames and 9,414 records, no trigger frame failing CRC-8, 32 cycles on every frame, all 267 upset parameter words repaired (141 of them decoder words), the slowest in 2,348 cycles | every differing frame or record flagged, every upset word repaired within 2,560 cycles, 32 cycles on every frame | `make top-campaign` |
| random single upsets, four seeds | previous revision: 6,000 upsets with the decoder enabled on seeds 101 to 104, no unflagged frame or record in 345,612 frames and 69,344 records, all 2,103 upset parameter words repaired, the slowest in 2,376 cycles. On this revision seeds 103 and 104 run in the shape 0x0371 (stride 1, two filters, eight latents, four decoder filters); a run of 300 upsets per seed passed on all four seeds (125 upsets in words that the shape does not read, the slowest repaired in 2,361 cycles), and the run of 1,500 per seed was not repeated | as above | `make campaign-long` |
| decoder words and datapath registers upset | 13 working words (EW, EB, TW, TB and all four RTHR words) and 240 decoder datapath registers upset with the decoder enabled: every one of 38 frames that read a failing word flagged, every word repaired in at most 14 cycles, 239 of the register upsets hit parity, each with a flagged frame, and the test requires a hit for every flagged frame and a flag for every hit; a golden single and double error in the decoder store counted in DEC_GOLDEN_CORRECTED and DEC_GOLDEN_UNCORRECTABLE and logged in DEC_BAD_ADDR with the encoder counters unchanged; the same upsets with the decoder disabled flag and count nothing | every frame that used a failing word or register flagged, the word repaired within 2,560 cycles, nothing flagged or counted with the decoder disabled | `make top-dec_param_upset` |
| directed upsets of the trigger frame words | all 384 bits of the three copies of the four frame-word registers flipped one at a time, each word in every cycle of its frame: every one of 10,811 frames equal to the model with a good CRC-8 and no suspect bit, TMR_CORRECTED +384 | every upset outvoted, no frame changed | `make top-framer_word_upset` |
| latents within 1 LSB of the float network | 100.00% of 160,000 latents in the reset shape, 100.00% of 160,000 at stride 1 with two filters and 16 latents, 100.00% of 80,000 at stride 2 with four filters and eight latents (10,000 frames each), every RTL latent equal to the NumPy integer encoder | at least 99% | `make accuracy` |
| decoder against the NumPy integer model | every rebuilt activation and every err of 10,000 accuracy frames and of the fixed vector set equal, anomaly bits right in all four modes with thresholds just below and at the error | every value equal | `make accuracy`, `make top-dec_vectors`, `make top-dec_full_scale` |
| rebuilt activations within 1 LSB of the float decoder fed the same latents | 100.00% of 640,000 rebuilt activations (10,000 frames); both reconstruction bits agree with the float decoder on 99.83% of the frames | reported, no target | `make accuracy` |
| layer shapes against the NumPy integer model | 640 vectors in four shapes (stride 1 with two filters and 16 latents, stride 1 with one filter, stride 2 with four filters and eight latents, one latent, decoder filters 8, 3, 6 and 1) equal to NumPy in every output, the stride-1 sets with non-zero activations everywhere and random non-zero step-0 dense words | every value equal | `make top-shape_vectors` |
| refused and changed shapes | the six SHAPE values of stride 1 with three to eight filters refused with REFUSED and SHAPE_REFUSED, SHAPE writes in the run state refused with REFUSED alone, REFUSED_WRITES 9 for 9 refusals; three shapes in turn under traffic, every frame in flight across a change suspect (1,252 slots), 4,451 run-state slots clean, none lost | as specified | `make top-shape_refused`, `make top-shape_change` |
| upsets in words that a shape reads and does not read | 21 upsets in unread words (step-0 dense words at stride 1, latents, lanes and filters not in use, MEAN and IV, decoder groups past DEC_FILTERS): 32,254 frames equal to the model, none suspect, PARITY_HITS and DEC_PARITY_HITS unchanged, the slowest repaired in 2,338 cycles; 8 upsets in filter-0 and filter-1 words at stride 1: every one of 17 frames that read a failing word suspect, repaired in at most 12 cycles; 126 flips of the 42 new shape copies: TMR_CORRECTED +126, no frame changed or suspect; a reduced shape loaded with zeros in its unread words: counters, BAD_ADDR and DEC_BAD_ADDR see exactly the injected faults over 106,204 cycles | unread words never flag, read words always flag, every word repaired within 2,560 cycles | `make top-shape_unread_upset`, `make top-shape_stride1_upset`, `make top-shape_copy_upset`, `make top-shape_zero_load` |
| line and branch coverage of the RTL | 97.8% of Verilator's points (805 of 823) over every unit and top-level test, 7 points excluded with their reasons in `dv/coverage_exclusions.txt` | 90% | `make ci` (coverage-report) |
| cover points of the test plan | 268 of 268 hit, none of the 268 points named in `doc/test_plan.rst` missing from the data | every point hit | `make ci` (coverage-report) |
| mutants killed | 49 of 50 killed, M09 waived with its reason in `dv/mutants/waivers.txt`; the twelve rows M45 to M56 over the lines of the layer shapes all killed; M03, M21, M25, M29, M34 and M44 left the table | every survivor killed, proved or waived (at most 2) | `make ci` (mutant-*) |
| `make ci` run time | 125 targets passed, 0 failed, in 72 minutes (4,346 s) from a clean clone with an empty HOME on a machine of 8 cores, with five layouts running beside it for most of the run; not measured on an idle machine on this revision (the previous revision took 23 minutes 16 seconds idle) | about 30 minutes | `.ci/run` |
| top-level tests on more seeds | previous revision: every one of the 43 top-level tests passes on seed 2; on this revision seeds 2 to 6 were not run | every test passes | `make seeds SEEDS="2 3 4 5 6"` |
| triplicated bits kept as three flops | all 4,380 bits of 525 registers (47 bits constant in all copies), every unit with triplicated registers of its own, the shape copies included | every bit | `make synth` |
| synthesized size | 1,107,379 cells of which 21 are SRAM macros, 16.35 mm2 of standard cells; encoder dense layer 337,102, decoder dense layer 302,219, convolution 147,830, transposed convolution 135,724, capture 46,997, readout 30,697, weight stores 25,047 (encoder) and 24,241 (decoder), scorer 15,935, activation delay 12,633, error stage 10,120, framer 3,584 | | `make synth` |
| setup slack at 64 MHz, slow corner, before placement | +5.50 ns after design-rule repair, without wires or clock tree (golden SRAM output to the read register of either store); the convolution's worst path, through a shape copy and the selects to a sums register, +7.88 ns; hold -0.55 ns before the clock tree | no negative slack | `make synth` |
| slew, capacitance and fanout violations after repair | none | none | `make synth` |
| control outputs after reset, gate-level netlist from X | previous revision: every control output known in each of the 200 cycles after reset, on the netlist with the decoder | every control output known | `make gate GATE_ARGS=+RESET_ONLY` |
| trigger frames of the gate-level netlist from X | previous revision: 200 of 200 frames equal to NumPy in all 128 bits with the decoder enabled (ANOMALY_MODE 0x6, either on bit 0 and reconstruction on bit 1, so that 107 frames carry anomaly bits other than the distance bits), word 0 32 cycles after word 3 on each, every control output known in every cycle after reset; 14,594 cycles in 8,004 s of Icarus with 3.8 GB, most of it at the lowest priority beside other runs | every frame equal, 32 cycles on every frame | `make gate` |
| layouts of the capture lane and the latency buffer | release 1.0: both routed with 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, positive setup and hold at both corners; their modules changed since only in the parameter banks' width lookup, which gives the same widths; not repeated | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=<block>` |
| layout of the scorer at 64 MHz, with the shape copy | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.10 ns slow and +3.91 ns fast, hold +0.47 and +0.19 ns, 21,469 cells; 105 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_scorer` |
| layouts of the convolution filter and the dense latent with the shape logic | not finished, see known issues; release 1.0 layouts of both passed | as above | `make pnr PNR_BLOCK=bz_conv_filter`, `make pnr PNR_BLOCK=bz_dense_latent` |
| layout of the decoder's activation delay at 64 MHz, entries written in turn, hold repaired to 0.2 ns | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +4.32 ns slow and +6.40 ns fast, hold +0.47 and +0.19 ns, 17,566 cells; 183 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_dec_act_delay` |
| layout of the decoder's error stage at 64 MHz (previous revision) | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.34 ns slow and +6.04 ns fast, hold +0.43 and +0.20 ns, 14,480 cells; 39 drivers over the fanout limit of 8 (second attempt, after the parity event of the activation words was raised from a register) | as above | `make pnr PNR_BLOCK=bz_dec_error` |
| layout of a transposed-convolution filter of the decoder at 64 MHz (previous revision, before its shape copy) | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.12 ns slow and +5.53 ns fast, hold +0.51 and +0.21 ns, 18,577 cells; 43 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_dec_tconv_filter` |
| layout of a dense group of the decoder at 64 MHz, placed at 30 % utilization | routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +4.61 ns slow and +6.45 ns fast, hold +0.48 and +0.20 ns, 50,399 cells, in 233 minutes on 8 cores shared with other runs; 285 drivers over the fanout limit of 8 (second attempt; the first, at 45 %, did not finish detailed routing); laid out on the RTL before the group's copy of LATENTS and DEC_FILTERS | as above | `make pnr PNR_BLOCK=bz_dec_dense_group` |

The proofs of `make formal` are complete (k-induction or PDR), not bounded: one
upset copy never changes a voted output, the accept path neither loses nor
duplicates an entry and keeps order with drops, and the scrub round bound of both
stores.
