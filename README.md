# Brienz-AE

Brienz-AE is a radiation-tolerant, 64-channel on-detector autoencoder and anomaly
trigger for IHP SG13G2 at 64 MHz. Every calorimeter frame (four 192-bit words, one
every four cycles) is calibrated, run through a 3x3 convolution and a dense layer to
16 six-bit latents, scored for anomalies and sent on a 32-bit trigger link exactly 32
cycles after its last word. Frames wait in a 256-slot latency buffer, and accepted
ones are read out on a second link. Control state is triplicated, parameters are
scrubbed from a SECDED golden copy, and datapath registers carry parity.

```
             fe_* (192 b / cycle)
                  |
   fc_* --> bz_timing ------------------------------+
                  |  slot grid, commands            |
                  v                                 v
   +------------ bz_encoder -------------+    bz_readout <---- bz_latency_buffer
   | bz_capture -> bz_conv -> bz_dense   |     accept ctrl       4 banks + meta
   |      |        -> bz_scorer -> delay |     derandomizer      (SECDED, SRAM)
   +------|-----------------------|------+     serializer             ^
          | raw words             | result          |                 |
          +-----------------------|-----------------|-----------------+
                                  v                 v
                           bz_trig_framer       ro_* (32 b, valid/ready)
                                  |
                           trig_* (32 b)

   scl/sda --> bz_i2c_target --> bz_regfile --> bz_weight_store --> parameter flops
                                     |            golden SRAM,        (bz_param_bank,
                                 bz_seu_mgr       sweep, queue         parity)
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
unit and top-level test of `make test` with coverage collected, `make accuracy`, the
coverage report and `make mutants`, and closes with a count of passed and failed
targets. It takes about 40 minutes on 8 cores. It needs Verilator 5.052, slang,
Yosys 0.69 with `read_slang`, SymbiYosys, Python 3 with NumPy, onnx and
onnxruntime, and `PDK_ROOT` pointing at a PDK tree with
`ihp-sg13g2`. Other targets:

| Target | What it does |
|---|---|
| `make unit-<name>` | one unit test in `dv/unit/<name>` |
| `make top-build`, `make top-<name>` | the top-level testbench and one of its tests |
| `make accuracy` | latents of the RTL against the floating-point network |
| `make synth` | full-size synthesis to SG13G2 cells, the triplication check and pre-placement timing (OpenROAD) |
| `make top-full_load` | all 2,373 parameter words loaded and read back over I2C at 1 Mbit/s |
| `make mutants` | one-line RTL faults against the tests that should catch them |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| latency, word 3 to trigger word 0 | 32 cycles on every frame of every top-level test | 32 cycles, every frame | `make top-latency`, `make top-sustained` |
| throughput | one frame per slot over 5,000 slots, none lost | one frame per slot | `make top-sustained` |
| scrub round, word 0 to word 0 | at most 2,560 cycles, proved for every input sequence | at most 2,560 cycles | `make formal-scrub`, `make unit-store` |
| upset word repaired and frames flagged | every flipped working word repaired, every differing frame suspect, in directed tests | every case | `make top-param_upset` |
| latents within 1 LSB of the float network | 100.00% of 160,000 latents (10,000 frames) | at least 99% | `make accuracy` |
| line and branch coverage of the RTL | 98.5% of Verilator's points, 7 exclusions with reasons | 90% | `make ci` (coverage-report) |
| mutants killed | 27 of 30; 2 survivors waived with reasons, 1 does not build | every survivor killed, proved or waived (at most 2) | `make mutants` |
| triplicated bits kept as three flops | all 1,809 bits of 100 registers (10 bits constant in all copies) | every bit | `make synth` |
| synthesized size | 569,908 cells, 8.53 mm2 of standard cells, plus 19 SRAM macros | | `make synth` |
| setup slack at 64 MHz, slow corner, before placement | -48.3 ns after fanout buffering, not closed | no negative slack | `make synth` |

The proofs of `make formal` are complete (k-induction or PDR), not bounded: one
upset copy never changes a voted output, the accept path neither loses nor
duplicates an entry and keeps order with drops, and the scrub round bound.
