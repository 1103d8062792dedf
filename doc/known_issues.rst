Known issues
============

Each entry is a missed target, a part not built, or a weakness found by a test or by
reading the design. The make target named with a figure is the one that measured it.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Timing at 64 MHz not shown after placement
     - ``make synth`` maps for delay at the clock period, repairs slew, capacitance
       and fanout and times the unplaced netlist at the slow corner without wires.
       It reports +5.49 ns of worst setup slack and -0.55 ns of hold slack before the clock
       tree. Only the capture lane has been placed and
       routed, so the pre-placement figure is not yet confirmed by a layout of each
       unit.
   * - Latency buffer layout over the fanout limit
     - ``make pnr PNR_BLOCK=bz_latency_buffer`` routes the unit with no DRC
       violation, unrouted net, slew or capacitance violation and no negative slack.
       Three drivers remain over the platform's fanout limit of 8: the clock root
       buffer with 16 loads and two repair buffers with 12 and 9. The hold slack at
       the fast corner, +0.19 ns, is positive but below the flow's 0.2 ns repair
       margin. The flow does not run its power-grid check, which was run by hand on
       the floorplan (every macro strap joined).
   * - Scorer, convolution filter and dense latent layouts not finished
     - One attempt of ``make pnr`` on ``bz_scorer``, ``bz_conv_filter`` and
       ``bz_dense_latent`` was stopped in detailed routing. After global routing the
       worst setup slack over both corners was +1.06, +3.17 and +0.31 ns and the
       worst hold slack +0.22, +0.21 and +0.22 ns. These runs and the routed capture
       lane took the RTL before the parameter-write copies, the local setting copies
       and the output-register changes, so every layout figure must be measured
       again.
   * - Gate-level test without delays and on the trigger link only
     - ``make gate`` simulates the netlist of ``make synth`` in Icarus from X without
       the cell delays (``-gno-specify``), so it shows function and a known state
       after reset, not timing. The golden copy is deposited into the SRAM models
       rather than loaded over I2C, only the four shifts and CTRL are written and
       STATUS is read over I2C, and the readout link, fast commands and upsets are
       not exercised at gate level. The frame test passed on the full netlist with
       200 of 200 frames in 1,303 s of Icarus (7,634 cycles, 2.1 GB).
   * - Uncorrectable marks not triplicated
     - The weight store keeps one mark per parameter word (2,373 flops) with the
       voted reset instead of triplicating them. Every scrub read rewrites its word's
       mark, so an upset mark is repaired within one round and costs at most one
       dropped or one extra priority scrub. Mark writes and lookups pass through a
       registered copy per group of 64 marks with one parity bit. A failing copy
       drops the write or the report and counts PARITY_HITS, with the same effect as
       an upset mark.
   * - Parity reports two cycles late
     - A parity report reaches the weight store's queue two cycles after it arrives,
       and the store reports idle while a report is on its way. A run request can
       therefore be granted up to three cycles before such a report is queued.
       Counting those reports in the idle flag would keep it low for as long as an
       uncorrectable word keeps failing parity.
   * - Idle cycle between short records
     - A readout record starts only after its head entry has been ready for two
       cycles, which leaves one idle link cycle after a no-data record that is
       followed at once by another.
   * - Refresh gap of one word
     - A sweep round from word 0 to word 0 takes at most 2,560 cycles. Because the
       budget is renewed when the sweep reads word 0, interruptions bunched at the
       end of one round and the start of the next can leave up to 2,373 + 2 x 187
       cycles between two sweep reads of another word. A word that fails parity is
       scrubbed ahead of the sweep, so this matters only for words that are not used.
   * - Framer frame registers after the CRC
     - A parity hit in the trigger framer's four frame-word registers is counted but
       cannot set the frame's suspect bit, because the CRC-8 is already computed. The
       receiver's CRC check finds a single flipped bit (two such frames over the four seeds of
       ``make campaign-long``). Two flips in one frame can pass CRC-8. The output
       register after them is triplicated.
   * - Activation fanout into the dense slices
     - Each bit of the convolution output row reaches all 16 dense latent slices
       (about 128 loads). Registered copies per slice would add a pipeline stage,
       and none has been added.
   * - Power-up accesses of the golden SRAM
     - The weight store's reset asserts on a clock edge, so in the first two edges
       after power-up its port can make one access from random state. The golden
       contents are random at power-up, so nothing is lost, and the assertions of the
       store and of the RAM wrapper start after that window. A testbench that
       deposits the golden copy must do so after that edge.
   * - Accept latency equal to the buffer depth
     - The statement of work asks for an accept whose latency equals the buffer
       depth, but it also caps the latency at 250 slots in a 256-slot buffer. The
       largest legal latency, 250, is tested (``top-latency``, ``unit-readout``).
   * - Upset tests depend on internal names
     - The directed upset tests deposit into ``g_copy[k].value_q``, ``data_q``,
       ``word_q`` and the RAM arrays by name, so renaming them breaks the tests. The
       random campaign takes its targets from the elaborated design at every build,
       but maps working banks to parameter addresses by the bank names of the design
       document and finds the golden copy as ``u_store.u_golden.mem``. A renamed bank
       or golden array stops the campaign with an error.
   * - Design assertions under upsets
     - The campaign lets the design's assertions fail without stopping and lists
       them, because they presume no upset. ``a_write_clean`` of ``bz_param_bank``
       fires when an upset lands just after a scrub write.
   * - Refresh bound after reset
     - The 2,747 cycles within which the working copy is complete after a hard reset
       count sweep reads. The last word reaches its bank six cycles after its read,
       one cycle later than before the banks registered their copy of the write.
