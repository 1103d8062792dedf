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
the same schedule. Dead channels can be masked, and a masked channel's activation is
then the rounded mean of its live neighbors. For a trigger link of half the bandwidth
the latent width can be set from 2 to 6 bits and the frames sent as 64 bits in four
16-bit words. The frames of a period are counted into a 32-bin histogram of the
distance score or the reconstruction error, which a host reads over I2C while the
block runs. The latent field can carry instead the channels of highest energy, or the
energy and peak of four super cells of 4x4 channels.
Control state is triplicated, parameters are scrubbed from SECDED golden
copies, and datapath registers carry parity.

```
             fe_* (192 b / cycle)
                  |
   fc_* --> bz_timing ------------------------------+
                  |  slot grid, commands            |
                  v                                 v
   +------------ bz_encoder -------------+    bz_readout <---- bz_latency_buffer
   | bz_capture -> bz_conv -> bz_dense   |     accept ctrl       4 banks + meta
   |      |        -> bz_scorer -> delay |     derandomizer      (SECDED, SRAM)
   |      +-> bz_best_choice --^ list    |
   |      +-> bz_super_cells --^ cells   |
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

   score, err, request --> bz_score_hist (bins, two SECDED banks of 33 counts)

   ports, grid, stores, occupancy --> bz_watchdog --> recovery resets of the grid,
                                      five monitors    the stores, the readout and
                                                       the I2C target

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
- Dead-channel masking in DEAD_MASK0 to DEAD_MASK7: a masked channel's activation is
  replaced by the rounded mean of its live neighbors above, below, left and right,
  before the convolution and the decoder's error, and it adds nothing to the energy
  sum. The latency buffer keeps its raw value. The capture lanes merge two stages to
  make room for the mask stage, so every later cycle is unchanged.
- Selectable latent widths in SHAPE: LATENT_BITS sets every latent to W = 2 to 6 bits,
  saturated by the dense layer to the signed W-bit range and read sign-extended by the
  scorer and the decoder, and LINK_HALF selects the half link, whose 64-bit frames
  (CRC-8 over bits 63:8, alignment and PRBS-7 training payloads) go out as four 16-bit
  words on `trig_data_o[15:0]` with bits 31:16 at 0. The latents are packed W bits
  apart into 96 bits on the full link and 32 on the half link, a format that does not
  fit is refused, and the framer takes the format once per slot from its own
  triplicated copy. The reset value of SHAPE and every value that the previous
  register map accepted keep their meaning, and the latency stays 32 cycles.
- Histograms of the anomaly score: every frame is counted once, in one of 32 bins of
  the distance score or the reconstruction error (HIST_SETUP selects the source and a
  bin width of 2^0 to 2^31, bin 31 taking every larger value) or in EXCLUDED when it is
  suspect, its source is off or its bin word is unusable. Two banks of 33 24-bit
  saturating counts swap at a slot boundary on a counter-snapshot command, a host
  command or a change of HIST_SETUP, and the host reads the frozen bank, its period
  number HIST_SEQ and the setting, crossing and period latched at the swap. The counts
  are SECDED words corrected by every update and every read, a word found
  uncorrectable is marked and counted once, the bin registers carry parity with a
  counter of their own, and the histogram changes no trigger frame, record, counter
  of the trigger path or cycle.
- A watchdog for single-event functional interrupts. Five monitors with triplicated
  counts watch for trigger word 0 out of place or a present frame sent idle (FRAME),
  64 slots of framing errors with the front end active (LOCK), 5,120 cycles without a
  completed scrub round in an enabled store (SCRUB), 1,024 cycles with a derandomizer
  entry in use and `ro_valid_o` low (READOUT) and 2^21 cycles of SDA held by the target
  (I2C). A trip resets only the units of its scope (the grid, one store, the readout or
  the I2C target) for exactly four cycles, and the register file, the SEU manager, the
  histogram, the golden SRAMs and the working parameter words keep their values. After
  a grid recovery the block relocks and trains, and its frames are suspect and its
  records flagged (header bit 25, WATCHDOG.TAG_UNSYNC) until a crossing-counter reset
  and a period reset have both acted. A store restores a full round before the run
  state can start, and a readout recovery keeps the event number and counts the
  records it loses in LOST_RECORDS. WATCHDOG enables each monitor, and
  SEFI_RECOVERIES, I2C_TIMEOUTS and one sticky flag per monitor count the trips.
- A best-choice trigger payload. TRIG_PAYLOAD replaces the latents in the frame's latent
  field with the six channels of highest energy on the full link, or two on the half
  link, each as its 6-bit channel number and a 10-bit floating code of its energy after
  zero suppression (exact below 128, masked channels at 0). One key orders and chooses
  them: higher code first, then lower channel number. A new unit `bz_best_choice` in the
  encoder forms the codes, picks each word's six highest keys in a two-stage network and
  merges them into the slot's list, all in parity-protected registers, and the list
  takes the latents' place in the alignment entries in cycle 18. The anomaly bits,
  energy sum, flags, histogram and records are the same in both payloads, and the
  latency stays 32 cycles.
- A super-cell trigger payload. TRIG_PAYLOAD 2 fills the latent field with four cells of
  4x4 channels, each with the exact 20-bit sum of its energies after zero suppression
  and the 4-bit position of its highest energy on the full link, or an 8-bit floating
  code of the sum on the half link (exact below 16, 0x8F at the largest sum). A value of
  3 is refused. A new unit `bz_super_cells` beside the best-choice unit sums and
  compares each word's half cells, joins them at words 1 and 3 and forms the half-link
  codes from its own triplicated copy of LINK_HALF, so the framer packs the cells like
  the list and its cycle-30 path gains nothing. Every register of the unit carries
  parity, and the latency stays 32 cycles.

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
unit test with line, branch and cover-point counters, the top-level tests of
`dv/top/tests.list` (the random upset campaign `top-campaign` among them) and
`make accuracy` from one build that counts the test plan's cover points and the lines
of `rtl/top` (`TOP_COVERAGE=points`), the coverage report and every mutant, and closes
with a count of passed and failed targets. The units' lines are counted by their unit
tests, because counters on every design line would more than double the top-level
simulation time. Targets start as soon as what they depend on has finished, the unit
tests and the first mutant of each unit while the top-level testbench builds, and all
builds go through one compiler cache, which serves the runtime objects. A mutant's copy
of the tree is deleted once it has a verdict, and the build folder ends at 2.6 GB. It
needs
Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, ccache, Python 3
with NumPy, onnx and onnxruntime, and `PDK_ROOT` pointing at a PDK tree with
`ihp-sg13g2`. Other targets:

| Target | What it does |
|---|---|
| `make unit-<name>` | one unit test in `dv/unit/<name>` (`unit-mask` checks the interpolation for every neighbor count and sum) |
| `make top-build`, `make top-<name>` | the top-level testbench and one of its tests; the build first lists every flop and memory of the elaborated design as upset targets |
| `make top-long` | the eight tests of `dv/top/tests_long.list`, outside `make ci`, after `make top-build`: the full loads of parts 1 to 3 of each store, and the I2C monitor held past its bound of 2^21 cycles with its WATCHDOG bit set and clear (`top-wd_i2c`, `top-wd_i2c_disabled`) |
| `make top-campaign` | random single upsets of flops and SRAM bits under full traffic, every frame and record against the model |
| `make campaign-long` | the same on seeds 101 to 106 with 1,500 upsets each, outside `make ci`: seed 101 sends the latents on the half link, 102 the best-choice list on the full link, 103 the latents on the full link, 104 the list on the half link, 105 the super cells on the full link and 106 on the half link; seeds 103 and 104 run in the layer shape 0x0371, seeds 102 and 104 with 18 channels masked, and the half-link seeds with the widest latents that fit (2 bits for 16 latents, 4 bits for eight) |
| `make seeds SEEDS="2 3 4 5 6"` | every top-level test on more seeds, outside `make ci` |
| `make accuracy` | latents of the RTL against the floating-point network |
| `make top-full_load_enc0` to `enc3`, `make top-full_load_dec0` to `dec3` | every parameter word of both stores loaded and read back over I2C at 1 Mbit/s, split by address range into eight tests that run side by side; `make ci` runs parts 0 and `make top-long` the others |
| `make mutant-<id>`, `make mutants` | one-line RTL faults against the tests that should catch them (`dv/mutants`) |
| `make synth` | synthesis to SG13G2 cells mapped for delay at 64 MHz, the triplication check, design-rule repair and pre-placement timing (OpenROAD) of the setup paths per unit and of recovery and removal on every clear pin behind the reset synchronizers and the watchdog; fails on negative setup, recovery or removal slack; `SYNTH_TOP=<unit>` times one unit alone |
| `make gate` | the netlist of `make synth` in Icarus from X with the project's SRAM models: control outputs known after reset (`GATE_ARGS=+RESET_ONLY`), or the four shifts and the run request over I2C at 1 Mbit/s and the 200 NumPy frames of `dv/tests/cases` compared on the trigger link (`GATE_ARGS=+FRAMES=<n>` takes fewer, `+MASK_SET=<mask>` runs one mask group of the NumPy mask set named by `+MASK_CASES=<set>`, `mask` when not given, with its settings and DEAD_MASK written over I2C, `+FORMAT_SET=<set>` one of the NumPy format sets with its SHAPE written over I2C); `GATE_NETLIST` names another netlist |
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
window and the weight selects of the stride. Capture is laid out as one lane, which
selects its own parameter words, and its mask stage whole. The decoder's error stage
and activation delay are laid out whole. The decoder's dense group and the
convolution's filter unit are placed at 30 % utilization instead of 45 %, because
their row and stride selects left detailed routing congested in Metal2 at 45 %. An input driven by a register of the neighbouring unit is budgeted 20 %
of the period outside the block, an output caught by a register of the neighbour
also 20 %, and a port with logic on both sides half the period.

| Block | Layout | Cells after synthesis |
|---|---|---|
| `bz_latency_buffer` | whole unit, 17 SRAM macros in four pairs of rows facing one pin channel each, 1.77 x 1.63 mm die | 1,141 and 17 macros |
| `bz_capture_lane` | one of the 16 capture lanes, with its quarter select of the pedestal, gain and threshold words | 3,237 |
| `bz_capture_mask` | the dead-channel mask stage of capture, whole | 18,183 |
| `bz_scorer` | whole unit | 20,301 |
| `bz_conv_filter` | filter unit 1 of eight, with both selects of the stride | 32,033 |
| `bz_dense_latent` | one of the 16 latents | 33,848 |
| `bz_trig_framer` | whole unit, with its format copy and the half-link frame | 4,122 |
| `bz_score_hist` | whole unit, placed at 30 % utilization | 20,281 |
| `bz_watchdog` | whole unit, hold repaired to 0.3 ns | 1,444 |
| `bz_best_choice` | whole unit, hold repaired to 0.3 ns | 11,810 |
| `bz_super_cells` | whole unit | 6,963 |
| `bz_dec_dense_group` | one of the eight filter groups of the decoder's dense layer | 88,448 |
| `bz_dec_tconv_filter` | one of the eight filters of the transposed convolution, without the sum across filters | 18,433 |
| `bz_dec_error` | whole unit | 14,867 |
| `bz_dec_act_delay` | whole unit | 15,130 |

## Release

Release 1.0 is the design without the decoder. Later revisions added the decoder with
its weight store and reconstruction score, then the programmable layer shapes, then
dead-channel masking, then the selectable latent widths and the half link, then the
score histogram, then the watchdog. The best-choice trigger payload followed, the
first feature beyond the statement of work, with a new unit `bz_best_choice` in the
encoder, TRIG_PAYLOAD in the register file and the framer's packing of the list, and
then the super-cell payload with its unit `bz_super_cells`. Two revisions after the
super-cell payload change only the handling of the hard reset. The first, the
hard-reset revision, makes the weight stores take the hard reset, so that a request copied while it clears slow
control is dropped. No block of `make pnr` holds the stores, and the mask stage was
laid out again on it. The second, this revision, holds the word select of every
parameter bank without a reset and makes the register file's run entry wait for a load
on its way to a store. The scorer, the convolution's filter unit, the dense latent and
the decoder's dense group, transposed-convolution filter and error stage hold
parameter banks and were laid out again on this revision, as was the watchdog, whose
change is a comment. Each layout row names the revision it was measured on. Rows of
other kinds that name no revision were measured on this revision's RTL or on an
earlier revision's, and those measured by a target of `make ci` passed again on this
revision. The rows of `make synth`, `make gate`, `unit-common`, `unit-slowctrl` and
`.ci/run` are of this revision.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| latency, word 3 to trigger word 0 | 32 cycles on every frame of every top-level test, in every anomaly mode and in 17 layer shapes (54,927 frames in `top-shape_latency`) and with six dead-channel masks, the whole grid masked among them (39,419 frames in `top-mask_latency`), and on the half link in three formats (17,414 frames in `top-half_latency`, each in cycles 32 to 35 of its slot) | 32 cycles, every frame | `make top-latency`, `make top-sustained`, `make top-dec_latency`, `make top-shape_latency`, `make top-mask_latency`, `make top-half_latency` |
| throughput | one frame per slot over 5,000 slots in distance mode and 5,200 slots in the reconstruction, either and both modes, over at least 2,000 slots in each of six shapes, over 2,000 slots with each of five masks in the reset shape and at stride 1, and over 2,011 to 2,031 slots in each of three half-link formats (16 latents of 2 bits, 5 of 6 bits, 8 of 4 bits at stride 1), none lost | one frame per slot | `make top-sustained`, `make top-dec_latency`, `make top-shape_latency`, `make top-mask_latency`, `make top-half_latency` |
| scrub round, word 0 to word 0 | at most 2,560 cycles in both stores, proved for every input sequence with the store enabled | at most 2,560 cycles | `make formal-scrub`, `make formal-scrub_decoder`, `make unit-store` |
| golden words through a hard reset | a request torn by the clear at the edge that copies it, in eight cases in each of the three store benches (four masks of cleared bits, the store's reset one or two edges after that edge, three release orders) and a reset too short for the store's synchronizer in two: no golden word changed and no write of the torn address; run or the request cleared in mid-cycle before a write-back's grant changed no port capture | no golden word changed except by a load completed before the reset | `make unit-store` |
| working words through a hard reset | the reset falling before a working word's write edge while the bank's select bits clear one by one and in groups, 60 cases in an encoder bank and 64 in a decoder bank: the write in flight completed and no other word changed (50,324 checks) | no working word takes another word's value | `make unit-common` |
| run entry and loads | 40 cases in which the last condition of a pending run request (either store busy, DEC_SWEPT, either store restoring) clears one cycle before, at or after the take of an encoder or decoder load, or while the load waits on the port: the run state began only once the store had copied the load and was idle again, and a load taken after the entry was refused (8,797,425 checks) | the run state entered only once no load waits | `make unit-slowctrl` |
| random single upsets, CI seed | 800 upsets with the decoder enabled (374 in flops, 426 in SRAM) over 111,747 flop bits in 12,850 registers and 331,520 SRAM bits, 146 of them in the decoder and 93 in its store: no unflagged frame or record in 46,658 frames and 9,357 records, no trigger frame failing CRC-8, 32 cycles on every frame, all 269 upset parameter words repaired (137 of them decoder words), the slowest in 2,250 cycles | every differing frame or record flagged, every upset word repaired within 2,560 cycles, 32 cycles on every frame | `make top-campaign` |
| random single upsets, four seeds | revision before the super cells (`make campaign-long` now runs six seeds and was not run on this revision): 6,000 upsets with the decoder enabled and every watchdog monitor on, 1,500 on each of seeds 101 to 104: seed 101 the latents on the half link (16 of 2 bits), 102 the best-choice list on the full link with 18 channels masked (DEAD_MASK 0x910420881D08428B), 103 the latents on the full link in the shape 0x0371 (stride 1, two filters, eight latents, four decoder filters), 104 the list on the half link in that shape and mask; no unflagged frame or record (0 escapes) in 452,252 trigger frames and 70,283 records, no trigger frame failing CRC-8, all 2,079 upset parameter words repaired (665 of them words that the shape does not read), the slowest in 2,381 cycles, SEFI_RECOVERIES 0 and I2C_TIMEOUTS 0 on every seed; run on the testbench before its clock started low, where seed 104 shows the five watchdog line assertions at time 0 that this revision's clock fix removes, and one weight-bank assertion that an upset makes | as above | `make campaign-long` |
| decoder words and datapath registers upset | 13 working words (EW, EB, TW, TB and all four RTHR words) and 240 decoder datapath registers upset with the decoder enabled: every one of 38 frames that read a failing word flagged, every word repaired in at most 14 cycles, 239 of the register upsets hit parity, each with a flagged frame, and the test requires a hit for every flagged frame and a flag for every hit; a golden single and double error in the decoder store counted in DEC_GOLDEN_CORRECTED and DEC_GOLDEN_UNCORRECTABLE and logged in DEC_BAD_ADDR with the encoder counters unchanged; the same upsets with the decoder disabled flag and count nothing | every frame that used a failing word or register flagged, the word repaired within 2,560 cycles, nothing flagged or counted with the decoder disabled | `make top-dec_param_upset` |
| directed upsets of the trigger frame words | all 384 bits of the three copies of the four frame-word registers flipped one at a time, each word in every cycle of its frame: every one of 10,811 frames equal to the model with a good CRC-8 and no suspect bit, TMR_CORRECTED +384 | every upset outvoted, no frame changed | `make top-framer_word_upset` |
| latents within 1 LSB of the float network | 100.00% of 160,000 latents in the reset shape, 100.00% of 160,000 at stride 1 with two filters and 16 latents, 100.00% of 80,000 at stride 2 with four filters and eight latents, 100.00% of 160,000 in the reset shape with eight channels masked (10,000 frames each; the float encoder takes the same interpolated grid), and on the half link 100.00% of 160,000 latents of 2 bits (SHAPE 0x67FF, DENSE_SHIFT 14, values -2 to 1, 10.7% at the top of the range) and 100.00% of 80,000 latents of 4 bits (SHAPE 0x577F, DENSE_SHIFT 12, 1.3% and 1.7% at the two ends) against a float encoder clamped to the same range; every RTL latent equal to the NumPy integer encoder | at least 99% | `make accuracy` |
| decoder against the NumPy integer model | every rebuilt activation and every err of 10,000 accuracy frames and of the fixed vector set equal, anomaly bits right in all four modes with thresholds just below and at the error | every value equal | `make accuracy`, `make top-dec_vectors`, `make top-dec_full_scale` |
| rebuilt activations within 1 LSB of the float decoder fed the same latents | 100.00% of 640,000 rebuilt activations (10,000 frames); both reconstruction bits agree with the float decoder on 99.83% of the frames | reported, no target | `make accuracy` |
| layer shapes against the NumPy integer model | 640 vectors in four shapes (stride 1 with two filters and 16 latents, stride 1 with one filter, stride 2 with four filters and eight latents, one latent, decoder filters 8, 3, 6 and 1) equal to NumPy in every output, the stride-1 sets with non-zero activations everywhere and random non-zero step-0 dense words | every value equal | `make top-shape_vectors` |
| refused and changed shapes | the six SHAPE values of stride 1 with three to eight filters refused with REFUSED and SHAPE_REFUSED, SHAPE writes in the run state refused with REFUSED alone, REFUSED_WRITES 9 for 9 refusals; three shapes in turn under traffic, every frame in flight across a change suspect (1,252 slots), 4,451 run-state slots clean, none lost | as specified | `make top-shape_refused`, `make top-shape_change` |
| upsets in words that a shape reads and does not read | 21 upsets in unread words (step-0 dense words at stride 1, latents, lanes and filters not in use, MEAN and IV, decoder groups past DEC_FILTERS): 32,254 frames equal to the model, none suspect, PARITY_HITS and DEC_PARITY_HITS unchanged, the slowest repaired in 2,338 cycles; 8 upsets in filter-0 and filter-1 words at stride 1: every one of 17 frames that read a failing word suspect, repaired in at most 12 cycles; 126 flips of the 42 new shape copies: TMR_CORRECTED +126, no frame changed or suspect; a reduced shape loaded with zeros in its unread words: counters, BAD_ADDR and DEC_BAD_ADDR see exactly the injected faults over 106,204 cycles | unread words never flag, read words always flag, every word repaired within 2,560 cycles | `make top-shape_unread_upset`, `make top-shape_stride1_upset`, `make top-shape_copy_upset`, `make top-shape_zero_load` |
| latent widths and the half link against the NumPy integer model | 1,160 vectors in seven formats, the reset format, 16 latents of 4 bits on the full link and on the half link 16 of 2 bits, 10 of 3, 8 of 4, 6 of 5 and 5 of 6 bits (the last at stride 1 with nine channels masked): every link word, latent, anomaly bit, energy sum, rebuilt activation and err equal to NumPy, 800 vectors on the half link with bits 31:16 at 0 | every value equal | `make top-format_vectors` |
| refused formats and earlier SHAPE values (review finding F1) | VERSION 0x08; 30 SHAPE values written in the configuration state, the 13 legal ones read back as written, the 21 refused (one latent past the half link's 32-bit field at every W, LATENT_BITS 5 to 7 on both links, 0xFC1B, 0x7FFF, two causes in one value) each counted once with REFUSED and SHAPE_REFUSED and SHAPE kept, four run-state writes refused with REFUSED alone; seven earlier values and the four earlier NumPy sets accepted unchanged, read back and equal to the model or NumPy on the full link in the reset format (640 vectors, 85,977 frames), SHAPE 0x07FF after a hard reset on the half link | as specified | `make top-format_refused`, `make top-format_compat`, `make top-shape_refused`, `make unit-slowctrl` |
| half-link training, link changes and set-up (review finding F2) | 8 link resets on the half link, 4 of them restarting a training, 29 alignment and 67 PRBS frames as specified; five runs changing the link in turn with a link reset after each: 19,239 frames, every one decoded in exactly one width, none mixed or undecodable, the frames across each change and in the configuration state suspect, 700 clean data frames in each run; after a hard reset, a half-link SHAPE write and a link reset, every one of 2,399 frames from the first training frame on decoded on the half link | as specified | `make top-half_training`, `make top-link_change`, `make top-half_setup` |
| upsets of the format copies and the latent registers on the half link | 720 single flips of the framer's format copy, LATENT_BITS in the 16 latents' shape copies and SHAPE bits 14:11 of the register file in three formats: TMR_CORRECTED +720, all 35,756 frames and 2,326 records equal to the model and none suspect, SHAPE unchanged; 64 data and parity flips of the 16 latent registers on the half link: exactly the 64 owning frames suspect, PARITY_HITS and SUSPECT_FRAMES +64 | every upset outvoted, every parity hit flagged | `make top-format_copy_upset`, `make top-half_parity_upset` |
| dead-channel masks against the NumPy integer model | 1,920 vectors with eight masks (corners, edges, masked channels in rows 1, 3 and 5 and in rows 2, 4 and 6, adjacent pairs, a channel with no live neighbor, a whole row, eight random channels) in the reset shape and at stride 1 with two filters, every latent, anomaly bit, energy sum, rebuilt activation and err equal to NumPy, every neighbor count from 0 to 4 present; a shower run of 2,404 frames with three dead and three saturated channels masked, every frame and record equal to the model, the masked saturated channels gone from the energy sum in 1,950 frames and their raw values kept in all 132 records | every value equal | `make top-mask_vectors`, `make top-mask_shower` |
| interpolation of a masked channel | every sum S for every count of live neighbors n from 0 to 4 (S up to 1,020) equal to (2S + n) div (2n), and every lane's output checked against a reference with true division under random masks | every value equal | `make unit-mask`, `make unit-capture` |
| DEAD_MASK writes, readback and copies | VERSION 0x08; every DEAD_MASK register taken and read back in the configuration state; 18 writes in the run state refused with REFUSED alone, REFUSED_WRITES +18, the mask unchanged; 36 flips of the three copies of the capture's mask copy under traffic, TMR_CORRECTED +36, all 8,964 frames and 422 records equal to the model and none suspect | as specified | `make top-mask_refused`, `make top-mask_copy_upset`, `make unit-slowctrl` |
| parity upsets of the capture registers (review finding N1) | 46 flips of the input, energy, activation, raw-delay and raw registers of a lane and the mask stage's hold and output registers, at words 0, 1 and 3 of a slot and in the activation register while it holds the next slot's word 0: of 593 slots judged, exactly the 46 owning slots suspect, raw suspect in the records of the 23 accepted owners only, PARITY_HITS +46 | every hit flags exactly the owning slot | `make top-mask_parity_upset`, `make unit-capture` |
| histogram against the model, normal operation | every bin, EXCLUDED, HIST_SEQ and latched value read over I2C equal to the model: 363 values over 367 swaps by snapshot command, host command and both in one slot, with snapshots ignored while HIST_SNAPSHOT is clear and a read straddling a swap discarded and repeated (178,912 frames); 319 values over nine swaps with shifts 0, 12 and 23, setting changes that swap and the latched setting, crossing and period (159,650 frames); 308 values with the reconstruction error as source, with the decoder disabled every frame in EXCLUDED (152,929 frames); 154 values across a reset in mid-traffic and a read in the first cycle after reset, both banks 0 and HIST_SEQ 0 (61,243 frames); every trigger frame of these runs equal to the model | every value equal | `make top-hist_swaps`, `make top-hist_settings`, `make top-hist_sources`, `make top-hist_reset` |
| histogram saturation and upsets (review findings H2 to H4) | a bin and EXCLUDED deposited near 2^24 - 1 with valid check bits stay at 16,777,215 (135 values); single and double errors in active and frozen words and in EXCLUDED corrected, marked, counted and excluded as specified (127 values); one bit of each update register between read and write changes no value read; a parity upset in each bin register counts in HIST_PARITY_HITS with the frame in EXCLUDED, PARITY_HITS and the trigger frame unchanged; single upsets of every triplicated histogram register under traffic change no value; every value read and every trigger frame equal to the model | every value equal | `make top-hist_saturation`, `make top-hist_word_upset`, `make top-hist_update_upset`, `make top-hist_parity_upset`, `make top-hist_copy_upset` |
| histogram unit | 246,707 checks of the read port, HIST_SEQ, the latched values and every event against the unit test's own reference, every bin of both sources, each exclusion and swap cause, saturation and upsets of every register type, on seed 1 (seeds 1 to 12 pass) | every value equal | `make unit-hist` |
| watchdog trips and grid and readout recoveries at the top level (review findings W1, W2, W4, W5 and H5) | FRAME: two copies of the phase moved, and two copies of a slot's present bit cleared, each trip a grid recovery, relock on the next word 0, training from slot 0, 1,980 suspect frames and every record flagged until the later of a crossing-counter reset and a period reset, in both orders; LOCK: the front end moved, the trip at the 64th framing error, relock on the moved front end; READOUT: serializer and derandomizer stuck with a receiver holding ready high and one raising it only after valid, in both states, each trip 1,024 cycles after the condition began, 40 records owed counted in LOST_RECORDS each time with the event numbers kept; all entries held with drops, LOST_RECORDS +48 in each state; grid recoveries with 2 and 11 words of a record on the link, a copy cut to a no-data record and a histogram read across the recovery; each recovery of exactly its scope, every frame and record equal to the model | the trip within its bound, one recovery of the right scope, no output change outside it | `make top-wd_frame`, `make top-wd_lock`, `make top-wd_readout`, `make top-wd_readout_full`, `make top-wd_grid_inflight` |
| store and I2C recoveries at the top level (review finding W3) | SCRUB: each store's sweep stopped, the trip 5,120 cycles after its last round in both states, a fault held through the recovery tripping again one bound later, the first round 2,377 and 2,258 cycles after the recovery, a working word flipped after it repaired in 14 and 11 cycles with its frames flagged, no trigger frame changed; W3: a load taken just before a store recovery and a run request, the run state only after the round that follows (STATUS run pending, WATCHDOG 0x5F meanwhile) with the new word in the working copy; I2C: the target held on an acknowledge in the configuration state and on a 0 data bit in the run state with SCL stopped, the trip 2^21 cycles after SDA was pulled, SDA released in the first reset cycle and the next transfer answered | as specified | `make top-wd_scrub`, `make top-wd_store_load`, `make top-wd_i2c` (in `make top-long`) |
| monitors disabled, watchdog upsets and false trips | each monitor's fault held past its bound with its WATCHDOG bit clear: no recovery, nothing counted, no flag, and the trip once the bit is set again; one upset in each of the 30 copies of the watchdog's registers and in one recovery line flop of each scope under traffic: no trip, no recovery, 17,744 frames and 1,026 records equal to the model; every other top-level test and `top-campaign` end with SEFI_RECOVERIES and I2C_TIMEOUTS at 0 | no recovery, no output change | `make top-wd_disabled`, `make top-wd_i2c_disabled` (in `make top-long`), `make top-wd_upset`, `make ci` |
| watchdog unit and proofs | 18 scenarios of every monitor at reduced bounds against the bench's own model, seeds 1 to 5; a proof (PDR, not bounded) at reduced bounds that each monitor trips exactly when its condition has held for its bound, that each recovery line is low for exactly four cycles and that each store restores until the rounds owed are paid; the accept path proved with the event number, the records owed and the lost queue | every check passes, every proof complete | `make unit-watchdog`, `make formal-watchdog`, `make formal-accept` |
| best-choice payload at the top level | figures of the revision before the super cells, whose tests the payload tests replaced: latency 32 and no frame lost over 2,000 slots on the full and 2,000 on the half link with 14,188 frames equal to the model; five runs changing between the latents and the list on both links with all 2,525 frames in flight suspect and 300 clean frames of each run equal to the model; run-state writes of TRIG_PAYLOAD refused (REFUSED_WRITES +1 each, REFUSED, value kept); 144 flips of the TRIG_PAYLOAD copies (register file, encoder, framer) with TMR_CORRECTED +144 and no output changed; 14 parity flips in the unit's 7 registers flag exactly their 14 slots with PARITY_HITS 14 and EXCLUDED 14 in the list payload and nothing in the latent payload; anomaly bits, energy sums, flags, records (2,153 words) and the histogram words read equal in both payloads over 700 slots; every test with SEFI_RECOVERIES and I2C_TIMEOUTS at 0 | as specified | `make top-best_latency`, `make top-best_parity_upset`; the change, refusal, copy-upset and compare checks of the list now run in `make top-payload_change`, `make top-payload_refused`, `make top-payload_copy_upset` and `make top-payload_compare` (super-cell row) |
| best-choice vectors | 96 frames of the full-link set and 96 of the half-link set, with a dead-channel mask, zero suppression, channels at 65,535, frames with fewer than N channels above 0 and eight channels in one code bin (review finding B1), every trigger word equal to NumPy | every word equal | `make top-best_vectors` |
| best-choice unit and proof | 2,464 lists at full rate against the bench's own reference (every case of the plan, every exponent), 84 parity flips each flagging exactly its slot and 77 copy flips changing no list, seeds 1 to 8; the selection and merge proved complete by k-induction at a 1-bit code (depth 5, 23 s), see `doc/known_issues.rst`; the merge alone proved at the full 10-bit code for each of its four list lengths, 1 and 1, 2 and 2, 4 and 4, and 6 and 6 entries (combinational, 22 s) | every check passes | `make unit-best`, `make formal-best`, `make formal-best_merge` |
| super-cell payload at the top level | latency 32 and no frame lost over 2,000 clean slots on the full and 2,000 on the half link, 13,586 frames equal to the model and 2,000 full-link frames whose cell sums give their energy field; nine runs changing among all three payloads on both links with every frame in flight suspect and 150 clean frames of each run equal to the model; a write of 3 refused in the configuration state and every run-state write of TRIG_PAYLOAD refused (11 writes, 8 refused, each counted, value kept); 288 flips of the TRIG_PAYLOAD copies and of the unit's LINK_HALF copy with the cells on both links and the list on the half link, TMR_CORRECTED +96 per pass and no output changed; 16 parity flips in the unit's 8 registers flag exactly their 16 slots with PARITY_HITS 16 and EXCLUDED 16 with the cells selected, and nothing in the other two payloads; anomaly bits, records (2,132 words), HIST_SEQ and both histogram banks equal in all three payloads over 700 slots; every test with SEFI_RECOVERIES and I2C_TIMEOUTS at 0 | as specified | `make top-super_latency`, `make top-payload_change`, `make top-payload_refused`, `make top-payload_copy_upset`, `make top-super_parity_upset`, `make top-payload_compare` |
| super-cell vectors (review finding C2) | 128 frames in each of three sets, the full link at ESUM_SHIFT 12 and at 0 and the half link, with a dead-channel mask, zero suppression, channels at 65,535, saturated and empty cells in one frame, every peak position and every code exponent: every trigger word equal to NumPy, 256 energy fields against the cell sums, 512 codes against the code of the model's sum, 384 sums against the energy sum before ESUM_SHIFT | every word equal | `make top-super_vectors` |
| super-cell unit | every case of the plan at full rate against the bench's own reference on both links (every channel alone, every channel at 65,535, ties within and across words, masked channels, every code exponent), the four sums against the 64 energies in every slot, 96 parity flips each flagging exactly its slot and counted once, copy flips changing no field, seeds 1 to 8; 9 mutant rows of the unit, the encoder's select and the register file's refusal (M103 to M111) killed | every check passes | `make unit-super`, `make mutant-M103` to `make mutant-M111` |
| line and branch coverage of the RTL | 96.8% of Verilator's points (1,193 of 1,233): the units' lines from every unit test and the lines of `rtl/top` from the 91 top-level tests of `dv/top/tests.list`, whose build counts no other line (`TOP_COVERAGE=points`); 7 points excluded with their reasons in `dv/coverage_exclusions.txt` | 90% | `make ci` (coverage-report) |
| cover points of the test plan | 504 of 509 hit over every unit test and every top-level test of `make ci`, none of the 499 points named in `doc/test_plan.rst` missing from the data, the 39 points of the super-cell payload among them; the 5 points of the I2C watchdog tests, which run in `make top-long`, listed in `dv/coverage_outside.txt` and not counted | every point hit | `make ci` (coverage-report) |
| mutants killed | 96 of 97 killed, M09 waived with its reason in `dv/mutants/waivers.txt`; M103 to M111 drawn over the super-cell unit, the encoder's select and the register file's refusal, and M94, M95 and M100 left the table with their lines | every survivor killed, proved or waived (at most 2) | `make ci` (mutant-*) |
| `make ci` run time | this revision, from a clean clone with an empty HOME: 221 of 221 targets passed in 33 minutes on eight cores beside one gate-level simulation, summing 12,745 s of processor time over the targets (the top-level build 1,090 s, the top-level tests with it 5,762 s, the unit tests 1,454 s, the mutants 4,194 s, the proofs 187 s), 745 s over the budget; the hard-reset revision summed 22,174 s and 23,149 s on a machine shared with a synthesis, a layout and two gate-level simulations; no run on two cores was made (`doc/known_issues.rst`) | at most 12,000 s of processor time, under 100 minutes on two cores | `.ci/run` |
| top-level tests on more seeds | not run whole: on the revision before the super cells every test of `make ci` and `make top-long` passed on seed 2 (96 runs) and 8 tests on seed 3; the super-cell tests passed on seeds 1 and 2 (`doc/known_issues.rst`) | every test passes | `make seeds SEEDS="2 3 4 5 6"` |
| triplicated bits kept as three flops | this revision: all 5,000 bits of 558 registers (47 bits constant in all copies), every unit with triplicated registers of its own, the super-cell unit's six registers (16 bits) and the two-bit TRIG_PAYLOAD copies among them | every bit | `make synth` |
| synthesized size | this revision: 1,158,537 cells of which 21 are SRAM macros, 17.07 mm2 of standard cells; the super-cell unit 6,963 cells (`make synth SYNTH_TOP=bz_super_cells`, super-cell revision); synthesis in 46 minutes and 5.3 GB on a machine shared with seven layouts; the timing step ran out of memory beside them and was run again alone by its own command line, in 24 minutes | | `make synth` |
| setup slack at 64 MHz, slow corner, before placement | this revision: +4.75 ns after design-rule repair, without wires or clock tree, from a capture lane's input quarter copy to its energy register's parity; the payload units +7.98 ns (from the super-cell unit's energy register), the watchdog +9.62 ns, the histogram +6.92 ns, the golden SRAM read paths +5.50 ns, the framer +9.48 ns, 0.61 ns below the +10.09 ns of the revision before the super cells, a missed target (`doc/known_issues.rst`); hold -0.61 ns before the clock tree, at an SRAM macro's data input, reported and not checked | no negative slack, the framer's slack not below the previous revision's | `make synth` |
| recovery and removal slack of the reset nets at 64 MHz, slow corner, before placement | this revision: recovery +13.71 ns from the store reset's synchronizer through its vote to the decoder weight store's word marks, removal +0.74 ns from the watchdog's I2C recovery line to the I2C target's state; 22,740 clear pins checked, 6 behind `rst_ni` alone (the hard reset's synchronizer) and 92,816 tied off; 3,321 reset nets after design-rule repair, none above 8 loads; ideal clock, without wires | no negative slack | `make synth` |
| slew, capacitance and fanout violations after repair | none | none | `make synth` |
| control outputs after reset, gate-level netlist from X | every control output known in each of the 200 cycles after reset, on the netlist of this revision (135 s of Icarus beside other builds) | every control output known | `make gate GATE_ARGS=+RESET_ONLY` |
| trigger frames of the gate-level netlist from X | on the netlist of this revision: 200 of 200 frames of the plain set equal to NumPy, no cycle with an unknown control output (4,399 s of Icarus beside other builds); 128 of 128 frames of each super-cell set, `super_full` on the full link and `super_half` on the half link, no cycle with an unknown control output (3,617 s and 2,560 s); on the netlist of the revision before the super cells, 80 of 80 frames of the half-link format set of 16 latents of 2 bits (2,675 s) | every frame equal, 32 cycles on every frame | `make gate`, `make gate GATE_ARGS="+FORMAT_SET=half_w2k16 +FRAMES=80"`, `make gate GATE_ARGS=+FORMAT_SET=super_full`, `make gate GATE_ARGS=+FORMAT_SET=super_half` |
| layout of a capture lane at 64 MHz, merged stages and quarter select | dead-channel masking revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.68 ns slow and +4.45 ns fast, hold +0.50 and +0.15 ns, 3,420 cells; 1 driver over the fanout limit of 8; the worst path runs from a pedestal word through the merged pedestal-to-threshold stage to the energy register | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=bz_capture_lane` |
| layout of the capture's mask stage at 64 MHz | hard-reset revision, unchanged since, from the default block list of `make pnr`: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +1.53 ns slow and +5.91 ns fast, hold +0.57 and +0.22 ns, 17,387 cells, in 151 minutes on three cores beside other builds; 33 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_capture_mask` |
| layout of the latency buffer at 64 MHz | best-choice revision, unchanged since: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +4.68 ns slow and +6.58 ns fast, hold +0.66 and +0.28 ns, 7,556 cells and 17 SRAM macros, in 41 minutes beside other builds; 2 drivers over the fanout limit of 8 (histogram revision: +4.53 and +6.50 ns, hold +0.57 and +0.17 ns) | as above | `make pnr PNR_BLOCK=bz_latency_buffer` |
| layout of the scorer at 64 MHz, with the shape copy | this revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.05 ns slow and +3.92 ns fast, hold +0.47 and +0.191 ns, 21,680 cells, in 136 minutes beside other builds; 108 drivers over the fanout limit of 8 (layer-shape revision: +2.10 and +3.91 ns, hold +0.47 and +0.19 ns) | as above | `make pnr PNR_BLOCK=bz_scorer` |
| layout of the convolution's filter unit 1 at 64 MHz, with the stride selects, placed at 30 % utilization | this revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.24 ns slow and +4.00 ns fast, hold +0.48 and +0.196 ns, 25,770 cells, in 178 minutes beside other builds; 58 drivers over the fanout limit of 8 (layer-shape revision: +2.72 and +4.01 ns, hold +0.48 and +0.20 ns) | as above | `make pnr PNR_BLOCK=bz_conv_filter` |
| layout of a dense latent at 64 MHz, with the shape logic and the W-bit saturation | this revision, with the row checks formed per row: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +0.96 ns slow and +3.20 ns fast, hold +0.46 and +0.191 ns, 28,740 cells, in 196 minutes beside other builds; 135 drivers over the fanout limit of 8; the worst path runs from `in_row_i` to `events_o` with +0.96 ns, against +0.49 ns on the layer-shape RTL and +0.39 ns with the W-bit saturation before the row checks were formed per row | no negative slack, and the worst path no longer than +0.49 ns slack | `make pnr PNR_BLOCK=bz_dense_latent` |
| layout of the framer at 64 MHz, with the format copy, the half-link frame, the training after a grid recovery and the packing of the best-choice list | best-choice revision, before the two-bit payload select of the super-cell revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.21 ns slow and +6.00 ns fast, hold +0.37 and +0.192 ns, 4,506 cells, in 17 minutes of the flow's last stages beside other builds; 42 drivers over the fanout limit of 8; watchdog revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.22 ns slow and +5.99 ns fast, hold +0.41 and +0.206 ns, 4,471 cells, in 37 minutes beside other builds; 43 drivers over the fanout limit of 8 (latent-width revision: +3.17 and +5.97 ns, hold +0.35 and +0.198 ns) | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=bz_trig_framer` |
| layout of the score histogram at 64 MHz, placed at 30 % utilization | histogram revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +0.27 ns slow and +2.89 ns fast, hold +0.49 and +0.199 ns, 20,827 cells, in 67 minutes on three cores beside other builds; 163 drivers over the fanout limit of 8; the worst path runs from `hist_req_i.word` through the frozen-word select to `hist_rsp_o` | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=bz_score_hist` |
| layout of the watchdog at 64 MHz, hold repaired to 0.3 ns | this revision, whose change to the unit is a comment: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.30 ns slow and +3.71 ns fast, hold +0.61 and +0.26 ns, 1,593 cells, in 25 minutes beside other builds; 20 drivers over the fanout limit of 8 (watchdog revision: +2.37 and +3.73 ns, hold +0.54 and +0.28 ns); an earlier layout repaired to 0.2 ns left +0.171 ns hold at the fast corner | every net routed, no DRC, no negative slack, power grid connected, hold slack at least 0.2 ns | `make pnr PNR_BLOCK=bz_watchdog` |
| layout of the best-choice unit at 64 MHz, hold repaired to 0.3 ns | super-cell revision, unchanged since, with the merge in `bz_best_merge`: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.20 ns slow and +5.94 ns fast, hold +0.59 and +0.224 ns, 14,997 cells, in 104 minutes beside other builds; 60 drivers over the fanout limit of 8; hold is still below its 0.3 ns repair margin, as on the two layouts before (+0.226 and +0.194 ns) (`doc/known_issues.rst`) | every net routed, no DRC, no negative slack, power grid connected, hold slack at least 0.2 ns | `make pnr PNR_BLOCK=bz_best_choice` |
| layout of the super-cell unit at 64 MHz | super-cell revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.95 ns slow and +6.27 ns fast, hold +0.47 and +0.192 ns, 8,438 cells, in 28 minutes beside other builds; 55 drivers over the fanout limit of 8; fast-corner hold below the 0.2 ns repair margin (`doc/known_issues.rst`) | every net routed, no DRC, no negative slack, power grid connected | `make pnr PNR_BLOCK=bz_super_cells` |
| layout of the decoder's activation delay at 64 MHz, entries written in turn, hold repaired to 0.2 ns | layer-shape revision, unchanged since: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +4.32 ns slow and +6.40 ns fast, hold +0.47 and +0.19 ns, 17,566 cells; 183 drivers over the fanout limit of 8 | as above | `make pnr PNR_BLOCK=bz_dec_act_delay` |
| layout of the decoder's error stage at 64 MHz | this revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.45 ns slow and +6.07 ns fast, hold +0.46 and +0.195 ns, 14,547 cells, in 127 minutes beside other builds; 39 drivers over the fanout limit of 8 (layer-shape revision: +3.31 and +6.01 ns, hold +0.46 and +0.19 ns) | as above | `make pnr PNR_BLOCK=bz_dec_error` |
| layout of a transposed-convolution filter of the decoder at 64 MHz, with its shape copy | this revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +2.07 ns slow and +5.51 ns fast, hold +0.51 and +0.207 ns, 18,510 cells, in 154 minutes beside other builds; 40 drivers over the fanout limit of 8 (layer-shape revision: +2.20 and +5.53 ns, hold +0.51 and +0.21 ns) | as above | `make pnr PNR_BLOCK=bz_dec_tconv_filter` |
| layout of a dense group of the decoder at 64 MHz, with its copy of LATENTS and DEC_FILTERS, placed at 30 % utilization | this revision: routed, 0 DRC, 0 unrouted, no slew or capacitance violation, power grid connected, setup +3.22 ns slow and +5.91 ns fast, hold +0.47 and +0.192 ns, 50,122 cells, in 178 minutes on four cores beside other builds; 280 drivers over the fanout limit of 8 (layer-shape revision: +3.90 and +6.18 ns, hold +0.49 and +0.20 ns) | as above | `make pnr PNR_BLOCK=bz_dec_dense_group` |

The proofs of `make formal` are complete (k-induction or PDR), not bounded: one
upset copy never changes a voted output, the accept path neither loses nor
duplicates an entry and keeps order with drops, the scrub round bound of both
stores, and the best-choice merge at the full code.
