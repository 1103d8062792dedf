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
       200 of 200 frames in 3,587 s of Icarus (7,634 cycles, 2.1 GB).

   * - Decoder layouts not finished
     - ``make pnr PNR_BLOCK=bz_dec_tconv_filter`` was stopped in detailed routing and
       ``make pnr PNR_BLOCK=bz_dec_dense_group`` has not been run, so one dense group
       and one transposed-convolution filter have no layout figures. Both meet 64 MHz
       before placement (``make synth SYNTH_TOP=<unit>``: +6.84 and +5.26 ns).
   * - The five encoder and buffer layouts are from release 1.0
     - The layouts of the latency buffer, capture lane, scorer, convolution filter and
       dense latent were not repeated. Their modules changed since then only in the
       parameter banks' width lookup, which gives the same widths.
   * - ``make ci`` run time not measured on an unloaded machine
     - ``.ci/run`` passed from a clean clone with an empty HOME in 63 minutes (259 CPU
       minutes) on an 8-core machine that also ran a gate-level simulation and layouts.
       The top-level build took 26 minutes on 6 cores, and each of the eight parts of
       the parameter load about 18 minutes. The aim is about 30 minutes on an unloaded
       machine. The release 1.0 figures ``make campaign-long`` and ``make seeds`` were
       not repeated with the decoder.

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
