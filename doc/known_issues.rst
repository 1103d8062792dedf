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
     - Reason
   * - Timing at 64 MHz not closed
     - ``make synth`` buffers nets of more than 16 loads and times the unplaced
       netlist with OpenROAD at the slow corner, without wires. The worst setup slack
       is -48.3 ns and the worst hold slack -0.75 ns. Before buffering it was
       -2,070 ns, dominated by the dense layer's row select (about 5,000 loads), the
       convolution shift setting (about 350), the weight store's per-address mark
       decode (2,364) and the derandomizer row select (864). Unit synthesis put the
       logic of each stage at 7 to 9 ns. Timing has not been closed, and no layout
       flow has been run to buffer, place and repair it.
   * - ``make pnr`` not built
     - The synthesized design is about 568,000 cells (``make synth``), most of them in
       the encoder. A routed layout of the encoder or of a reduced-size encoder has
       not been attempted, and no config.mk exists yet.
   * - Gate-level test not run
     - The synthesized netlist has not been simulated in Icarus from X, so the
       sign-off check that every control output leaves reset known has not been run.
   * - Upset campaigns not run
     - Only directed upsets are tested (``top-upset``, ``top-buffer_upset``,
       ``top-param_upset``, ``top-reset_sync_upset``, ``top-tmr_transition`` and the
       unit tests). A random campaign over all flops and SRAM bits, checking that
       every frame that differs from the model is suspect (review finding R10), has
       not been run.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Uncorrectable marks not triplicated
     - The weight store keeps one mark per parameter word (2,373 flops) with the
       voted reset instead of triplicating them. Every scrub read rewrites its word's
       mark, so an upset mark is repaired within one round and costs at most one
       dropped or one extra priority scrub.
   * - Refresh gap of one word
     - A sweep round from word 0 to word 0 takes at most 2,560 cycles. Because the
       budget is renewed when the sweep reads word 0, interruptions bunched at the
       end of one round and the start of the next can leave up to 2,373 + 2 x 187
       cycles between two sweep reads of another word. A word that fails parity is
       scrubbed ahead of the sweep, so this matters only for words that are not used.
   * - Framer registers after the CRC
     - A parity hit in the trigger framer's registers is counted but cannot set the
       frame's suspect bit, because the CRC-8 is already computed. The receiver's
       CRC check finds a single flipped bit. Two flips in one frame can pass CRC-8.
   * - Power-up accesses of the golden SRAM
     - The weight store's reset asserts on a clock edge, so in the first two edges
       after power-up its port can make one access from random state. The golden
       contents are random at power-up, so nothing is lost, and the assertions of the
       store and of the RAM wrapper start after that window.
   * - Accept latency equal to the buffer depth
     - The statement of work asks for an accept whose latency equals the buffer
       depth, but it also caps the latency at 250 slots in a 256-slot buffer. The
       largest legal latency, 250, is tested (``top-latency``, ``unit-readout``).
   * - Upset tests depend on internal names
     - The unit and top-level upset tests deposit into ``g_copy[k].value_q``,
       ``data_q``, ``word_q`` and the RAM arrays, so renaming them breaks the tests.
