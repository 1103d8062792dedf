Known issues
============

Each entry is a missed target, a part not built, or a weakness found by a test or by
reading the design. The make target named with a figure is the one that measured it.

Targets and sign-off
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Figure and state
   * - Timing of the whole design not shown after placement
     - ``make pnr`` routes the latency buffer, the scorer and one slice each of
       capture, convolution and dense layer with positive setup and hold slack at
       both corners. The full design, about 600,000 cells, has not been placed, so
       the wires between units and between the 16 dense slices are timed only
       without wires by ``make synth`` (+5.50 ns setup before placement, -0.55 ns
       hold before the clock tree).
   * - Drivers over the fanout limit and thin hold margin in the layouts
     - Every block of ``make pnr`` routes without a slew or capacitance violation, but
       drivers remain over the platform's fanout limit of 8: one in the capture
       lane, 3 in the latency buffer (the clock root buffer with 16 loads and two
       repair buffers), 107 in the scorer, 53 in the convolution filter and 125 in
       the dense latent. The worst hold slack at the fast corner, +0.19 to +0.20 ns,
       is positive but at or below the flow's 0.2 ns repair margin in every block.
   * - Gate-level test without delays and on the trigger link only
     - ``make gate`` simulates the netlist of ``make synth`` in Icarus from X without
       the cell delays (``-gno-specify``), so it shows function and a known state
       after reset, not timing. The golden copy is deposited into the SRAM models
       rather than loaded over I2C, only the four shifts and CTRL are written and
       STATUS is read over I2C, and the readout link, fast commands and upsets are
       not exercised at gate level. The frame test passed on the full netlist with
       the decoder enabled, 200 of 200 frames in 14,594 cycles (3.8 GB).

   * - Layout of the decoder's dense group not finished
     - ``make pnr PNR_BLOCK=bz_dec_dense_group`` has placed, clock-routed and globally
       routed one of the eight filter groups (50,277 cells, no routing overflow, setup
       +4.10 ns at the slow corner and hold +0.21 ns at the fast corner after global
       routing), but its detailed routing, with 44,068 violations left after the first
       pass, had not finished when this list was written. There are no final DRC,
       slack or power-grid figures for the block.
   * - The five encoder and buffer layouts are from release 1.0
     - The layouts of the latency buffer, capture lane, scorer, convolution filter and
       dense latent were not repeated. Their modules changed since then only in the
       parameter banks' width lookup, which gives the same widths.
   * - ``make ci`` run time above 30 minutes
     - ``.ci/run`` passes from a clean clone with an empty HOME in 34 minutes (2,032 s,
       214 CPU minutes) on an 8-core machine, with two layouts and a gate-level
       simulation running beside it at the lowest priority. The same machine with
       nothing else running took 40.5 minutes (2,429 s) before the schedule put the
       unit tests and the first mutant of each unit beside the top-level build and the
       mutants drew on the compiler cache. The aim is about 30 minutes. The CPU time
       alone bounds the run at 27 minutes on 8 cores, and the eight parts of the
       parameter load (about 550 s each) fill every core for nine minutes after the
       top-level build.
   * - Top-level tests on more seeds
     - With the decoder, every top-level test passes on seed 2 (``make
       seed-2-<test>``). Seeds 3 to 6 were last run on release 1.0.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Effect and state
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
       or golden array stops the campaign with an error. The decoder's banks are
       mapped the same way, and its golden copy is found as
       ``u_dec_store.u_golden.mem``.
   * - Case folder found from the run folder
     - The top-level tests that read ``dv/tests/cases`` find it by searching upwards
       from the folder they run in, so a build folder outside the repository tree
       cannot run them. The vector, decoder vector and accuracy tests then stop with
       "case folder not found". The gate-level testbench takes the folder as
       ``+CASES`` instead.
   * - Design assertions under upsets
     - The campaign lets the design's assertions fail without stopping and lists
       them, because they presume no upset. ``a_write_clean`` of ``bz_param_bank``
       fires when an upset lands just after a scrub write.
   * - Refresh bound after reset
     - The 2,747 cycles within which the working copy is complete after a hard reset
       count sweep reads. The last word reaches its bank six cycles after its read,
       one cycle later than before the banks registered their copy of the write.
   * - Decoder parity reports merged in a fixed order
     - The decoder sends one parity report per cycle to its store, the dense layer's
       ahead of the transposed convolution's and the thresholds', and the lowest
       dense group first. A word that fails in every slot hides the reports of later
       words until it is repaired, within a few cycles unless its golden copy is
       uncorrectable. Every failing word still flags its slots. The encoder merges its
       reports in the same way.
   * - Transposed convolution flags more steps than needed
     - A failing weight or product register of the transposed convolution flags the
       step that reads it and the next one, even when the tap fed only one of them. The
       frame is suspect in either case, so no corrupted frame leaves unflagged.
   * - Superseded readback with a full outstanding count
     - The register file counts outstanding readbacks per store. A readback that a
       store overwrote before answering would leave the count one too high until the
       next reset. The store's ``a_readback_overrun`` rules this out, and the spacing
       of I2C bytes keeps requests far apart.
