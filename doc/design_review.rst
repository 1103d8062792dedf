Design review
=============

The architecture was reviewed before design work by reviewers who worked concrete
cases through it. Every finding below was shown with a failing case and changed the
plan. The last column names the test or run that covers the finding in this
repository. Tests are make targets.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A single accept into an empty derandomizer with the link ready. The serializer
       sends header and tag and then decodes quarter 0 before the copy has written it,
       so the previous occupant's data leaves under a good CRC.
     - high
     - A descriptor becomes visible only when all five rows of its entry are written.
     - ``unit-readout`` (single accept into an empty derandomizer, assertion that no
       unwritten row is read), ``top-readout``
   * - R2
     - L = 250 with accepts in three consecutive slots. The third record's metadata
       would be looked up after its row has been rewritten by a frame 256 crossings
       newer.
     - high
     - The metadata word is read during the copy and stored, still SECDED-coded,
       beside the data in the derandomizer.
     - ``unit-readout`` and ``top-latency`` (L = 250 with accepts in consecutive slots,
       tags checked)
   * - R3
     - An upset in a pedestal word. The trigger frame is flagged, but the stored raw
       value is wrong and its record would leave with clean SECDED and CRC. The same
       holds for frames captured in the configuration state.
     - high
     - A raw-suspect bit in the metadata (capture parity hits and the configuration
       state during capture), flagged in the record header.
     - ``unit-capture`` (raw suspect for bad pedestal, gain and threshold words and
       capture registers), ``unit-readout`` (header flag), ``top-main`` (records
       of slots captured in the configuration state)
   * - R4
     - An I2C controller changes SDA with zero hold time. The synchronizers put the
       SDA edge one sample before the SCL edge, and the target sees a repeated START
       in mid-byte.
     - high
     - START and STOP qualify only with filtered SCL high in the sample before the SDA
       edge and in the three samples after it.
     - ``unit-slowctrl`` and ``top-i2c`` (zero hold time and one cycle of skew either
       way at 1 Mbit/s)
   * - R5
     - The readout link stalls for 1,100 cycles with an accept in every slot. 267
       accepts are dropped, and an 8-bit drop count loses 12 empty records.
     - high
     - 16-bit drop counts on the youngest entry, a stated bound of 65,535 drops per
       entry, and a lost-record counter and flag beyond it.
     - ``unit-readout`` (1,100 stalled cycles), ``top-stall`` (1,200), ``top-lost``
       (65,543 drops)
   * - R6
     - A load of word W one cycle after the sweep reads W with a golden single-bit
       error. The write-back of the old corrected value lands after the load and
       undoes it.
     - high
     - Write-backs only in the run state, where loads are refused, and a load cancels
       any queued or in-flight write-back of its address.
     - ``unit-store`` (load in the cycle after the sweep reads a word with a single-bit
       error, then readback)
   * - R7
     - A hard reset in mid-traffic. An accept after lock targets a row that still
       holds a frame from before the reset and sends it as a normal record.
     - high
     - An accept whose target slot precedes the lock gets a no-data record (rule
       refined by case S4 below).
     - ``unit-readout``, ``top-reset``
   * - R8
     - An upset in the address of the scrubber's broadcast write sends word 0x108's
       data to word 0x100 with matching parity, so about 637 frames use a wrong weight
       unflagged.
     - high
     - The parity bit covers data and address and is checked against each bank's
       hard-wired addresses.
     - ``top-param_upset`` (address bit of the broadcast write forced for one cycle),
       ``unit-capture`` (parity with the address)
   * - R9
     - The score reaches 16,193,520 while a 16-bit threshold stops at 65,535.
     - high
     - 24-bit score and thresholds, each threshold in two parameter words (2,373
       words, interruption budget 187).
     - ``unit-dense`` (thresholds above 16 bits, score of 16,193,520), ``top-vectors``
       (THR[1] above 65,535)
   * - R10
     - Upsets in the 20,000 unprotected encoder pipeline flops give wrong frames
       without a flag.
     - high
     - Every datapath pipeline register is a parity group of at most 32 bits that
       sets suspect on its slot or flags its record.
     - directed flips of datapath registers in ``unit-capture``, ``unit-conv``,
       ``unit-dense`` and ``unit-encoder``; random single upsets over every flop and
       SRAM bit with every frame and record compared to the model (``top-campaign``,
       ``campaign-long``)
   * - R11
     - A working word fails parity every slot while its golden copy is
       uncorrectable, and its priority scrubs spend the whole budget. Loads and
       readbacks then wait up to a round, and a scrub can land after the run state
       is entered.
     - medium
     - 16 budget units reserved for slow control, priority requests for an
       uncorrectable address dropped until it is reloaded, one queue entry per
       address, and the run state entered only with empty load and scrub queues and
       no load on its way from the register file to a store.
     - ``unit-store`` (uncorrectable word with a bad working copy under loads, round
       bound measured on every round); ``unit-slowctrl`` (each last condition of a
       pending run request cleared one cycle before, at and after the take of a load,
       and while it waits on the port, for both stores)

Cases of the second review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - One upset in the last flop of a shared reset synchronizer resets all three
       copies of every triplicated register at once, so voting cannot help and the
       block loses lock, settings and queued accepts.
     - high
     - Three independent synchronizers, copy k of every triplicated register reset by
       synchronizer k, and single reset flops driven by their majority.
     - ``unit-common`` (one synchronizer upset, one copy falsely reset),
       ``top-reset_sync_upset``
   * - S2
     - ``rst_ni`` falls just before the edge of a golden SRAM write. The address flops
       clear while write enable and data are still seen, so a codeword lands at
       another address with clean SECDED.
     - high
     - The weight store's reset also asserts on a clock edge, so the SRAM is
       deselected on an edge before the logic feeding it is reset. The register file
       feeding the store is reset asynchronously, so the store also takes the hard
       reset, drops a request copied while it clears and takes no write meanwhile, and
       its port choices read only registers, with the run state registered. The
       working words are written in the same way, and their banks' word select, which
       the grid reset would clear at any point of a cycle, is not reset, so the write
       in flight completes.
     - ``unit-store`` (reset in mid-traffic with a load in flight, golden contents
       checked; a request torn at the copy edge with the store's reset one or two edges
       later and a reset too short for the store, golden contents checked; run and the
       request cleared in mid-cycle before a grant, port capture checked);
       ``unit-common`` (select bits of an encoder and a decoder bank left set one by one
       and in groups as the reset falls before a word's write edge, every word checked)
   * - S3
     - A sweep read of golden word A, which holds a double error, is in flight when a
       load of A clears its bad mark. The stale uncorrectable result marks A again and
       drops the load's scrub, so the old working word stays in use unflagged.
     - high
     - A load cancels the error result of any in-flight read of its address, and a
       scrub queued by a load is never dropped.
     - ``unit-store`` (every offset of a load around the stale read)
   * - S4
     - L = 32 and an accept acting at slot 32 after lock. Comparing L with the count of
       slots written gives a no-data record for frame 0, which is in the buffer.
     - high
     - L is compared with the accepting slot's own number since lock, saturated at
       256, and no data is returned only when L is greater.
     - ``unit-readout`` (L = 32 accept at slot 32 returns frame 0)

Findings of the decoder review
------------------------------

The decoder plan was reviewed in the same way. The datapath widths, multiplier
counts, slot schedule and the decoder store's budget of 307 interruption units were
recomputed and held.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A block set up as in the first release loads only the encoder's words and runs
       with ANOMALY_MODE at its reset value. The decoder's golden SRAM holds random
       power-up data, so about 1,100 words a round decode as uncorrectable and most of
       the rest as corrected. The shared counters saturate, the sticky flags stay set
       and BAD_ADDR is overwritten every few cycles, so a real double error in an
       encoder word is never seen.
     - high
     - The decoder is enabled only when ANOMALY_MODE uses the reconstruction score.
       While disabled its store neither sweeps nor counts and its banks report
       nothing. Enabling it starts the decoder store's sweep in the configuration
       state, and the run state waits for a full round of it.
     - ``top-dec_enable`` (encoder words only, random decoder golden copy, 20,000
       run-state cycles, encoder counters and BAD_ADDR exact; the run request waits
       for the decoder store's round), ``unit-store`` (enable and swept)
   * - D2
     - Both stores loaded and released from reset on the same edge, so both sweeps
       read local word 100 in one cycle. Single-bit errors in both words give one
       GOLDEN_CORRECTED count for two, and two uncorrectable words in one cycle leave
       one address and a count of one.
     - medium
     - The decoder's store and banks have their own golden-corrected,
       golden-uncorrectable and parity-hit counters, sticky flags and bad-address
       register.
     - ``top-dec_stores_same_cycle`` (corrections and uncorrectable words in both
       stores in the same cycle, every counter and both logs against the model)

The layer-shape plan was reviewed in the same way. The stride-1 lane formula for
every filter, row, column and step, the dense index map, the selects in front of the
multipliers, the multipliers per step, the accumulator widths, the latency, the
refusal rule and a shape change between two runs were worked through and held.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Stride 1, one filter, every activation 80, filter-0 weights all +1, bias 0,
       shift 3. In step 0, lane 6 reads grid rows -1, 0 and 1 and requantizes to 60.
       The dense layer multiplies it by the weight at index 18, a step-0 word that
       the shape does not read and whose parity is not checked, so an upset of +64 in
       that word moves latent 0 by 15 LSB without a flag, and an unloaded word
       corrupts every frame.
     - high
     - At stride 1 every convolution output of step 0 is forced to 0 after
       requantization, by each filter unit's own copy of the stride and the slot
       phase, and steps join filters, lanes and latents among the things that give 0
       when not in use.
     - ``top-shape_vectors`` (stride-1 sets with non-zero activations everywhere and
       random non-zero step-0 dense words, every output equal to NumPy),
       ``top-shape_unread_upset`` (step-0 dense word upset, every frame equal to the
       model and unflagged), ``unit-model`` (the case above), ``unit-conv``
   * - S2
     - LATENTS 8 with only the trained network loaded. The sweep still reads the
       1,048 encoder words that the shape does not read, about 670 of them decode as
       uncorrectable in every round, GOLDEN_UNCORRECTABLE saturates, BAD_ADDR is
       overwritten every few cycles and write-backs spend the round's budget. The
       decoder's store behaves the same with DEC_FILTERS below 8.
     - medium
     - The load procedure requires every word of an enabled store to be loaded
       whatever the shape, with 0 in the words that the shape does not read. No RTL
       change.
     - ``top-shape_zero_load`` (reduced shape loaded with zeros in the unread words
       of both stores, counters, flags, BAD_ADDR and DEC_BAD_ADDR see only the
       injected faults); every shape test loads every word

The dead-channel masking plan was reviewed in the same way, with the released
specification and the capture RTL. Masked channels in every row and word, back-to-back
and empty slots, the first slot after lock, stride 1, the energy sum, the decoder's
activations, the rounding for n = 3 and n = 4 and the merged lane stages were worked
through and held.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - After the merges the activation register holds word q in c_q + 3. With its
       parity check still tied to side-band stage 5, an upset of slot s's word 0 in
       that register, in cycle 0 of slot s's words, is blamed on slot s - 1. The hold
       register loads the corrupted value with fresh parity, so slot s leaves with a
       wrong latent and no suspect bit.
     - medium
     - Every lane and mask-stage register checks its parity in the side-band stage of
       the word that it holds in that cycle.
     - ``top-mask_parity_upset`` (each lane register, the hold register and the
       output register at words 0, 1 and 3 of a slot, and the activation register
       holding the next slot's word 0, each flagging only the owning slot),
       ``unit-capture``
   * - N2
     - A host writes DEAD_MASK to a block built before masking with the same VERSION.
       Writes to unmapped addresses are ignored, so the dead channels stay unmasked
       and nothing is flagged unless the host reads the mask back.
     - low
     - VERSION changes with the register map, to 0x04.
     - ``top-mask_refused`` (VERSION 0x04, every DEAD_MASK register read back after a
       write)

The latent-width plan was reviewed in the same way, with the released specification
and the framer, dense layer, scorer and register file. The half frame's 64 bits, the
packing for every width and count, the shared CRC tree with leading zeros, training
at half width, the scorer and decoder on sign-extended latents, the refusal edges
(16 x 2 accepted, 11 x 3 refused on the half link), a change of format with frames in
flight, upsets of the new copies and the latency were worked through and held.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The new fields can only take bits 15:11, which every SHAPE value written so far
       leaves at 0 (0x057B, 0x07F1, 0x0371). With the width stored as W - 1, 0 would be
       illegal, so a host writing 0x0371 would be refused, and the run state would
       start with stride-1 weights in a stride-2 network and no frame flagged. The
       reset value would also change from 0x07FF.
     - high
     - LATENT_BITS is stored as 6 - W (0 is six bits, 5 to 7 refused) and LINK_HALF 0
       is the full link, so earlier values keep their meaning and the reset value
       stays 0x07FF.
     - ``top-format_compat`` (every SHAPE value accepted before, read back and
       compared with the committed NumPy sets and the model, SHAPE 0x07FF after
       reset), ``top-shape_refused``, ``top-shape_vectors``, ``unit-slowctrl``
   * - F2
     - After a hard reset SHAPE is at the full link. A 16-bit serializer passes bits
       111:96, 79:64, 47:32 and 15:0 of each 128-bit frame, which the receiver reads
       as 64-bit frames with a bad header and CRC until the host has written SHAPE and
       sent a link reset.
     - low
     - No RTL change. The frames of the configuration state are all flagged, and the
       specification's set-up procedure and the known limits say that a half-link
       module is decodable only after SHAPE is written and a link reset has trained
       the link.
     - ``top-half_setup`` (hard reset, half-link SHAPE and link reset, every frame
       from the first training frame on decoded on the half-link receiver)

Findings of the score-histogram review
--------------------------------------

The histogram plan was reviewed with the requirements, the whole plan and the released
specification. A score reaching its bin, a swap with an update in flight, swaps in
consecutive slots, a snapshot and a host swap together, reads straddling a swap,
suspect frames, the decoder disabled, saturation, upsets and the budgets (1,980 bits,
about one second to saturation, 1.2 ms per read at 1 Mbit/s) were worked through and
held. The fifth finding, H5, concerns the watchdog's recoveries and was closed with
that feature.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The host changes HIST_SHIFT from 10 to 14 in the configuration state and
       returns to run without a swap. The next frozen bank mixes two bin widths and no
       register shows it. A host swap also splits a detector-wide snapshot period with
       nothing recording which crossings each bank spans.
     - medium
     - An accepted HIST_SETUP write that changes the setting swaps the banks,
       HIST_SNAPSHOT selects whether snapshot commands swap, and each swap latches the
       frozen bank's setting, crossing and period numbers.
     - ``top-hist_settings`` and ``top-hist_swaps`` (setting changes that swap,
       snapshots with HIST_SNAPSHOT clear, the latched values equal to the model after
       every swap), ``unit-hist``
   * - H2
     - Bin 7 holds 1,000, the update registers 1,001 and an upset flips bit 20 before
       the write. The write encodes 1,049,577 as a valid codeword, which reads with no
       flag. A flipped address bit writes the count into another bin.
     - medium
     - The count stays a codeword in every update register, with decode, increment
       and encode in the one cycle before the write, and the word address is in the
       update's triplicated control.
     - ``top-hist_update_upset`` (one bit of each update register between read and
       write), ``unit-hist``
   * - H3
     - Two upsets land in bin 31's active word at shift 0. Every later update finds it
       uncorrectable and leaves it, so most frames are counted nowhere and
       HIST_UNCORRECTABLE rises by 16 million a second.
     - medium
     - A triplicated mark per word, set and counted once by the first update that
       finds the word uncorrectable, sends later frames to EXCLUDED. The frame of that
       first update is the only one lost.
     - ``top-hist_word_upset`` (two upsets in an active word and in a frozen word),
       ``top-campaign`` (frame sum with one frame per counted word), ``unit-hist``
   * - H4
     - A dense weight fails parity in every slot until scrubbed, and a bin register
       fails in one of those cycles. One hit is lost, and PARITY_HITS no longer means a
       frame was flagged. An unreset bin register with bad parity counts a hit with no
       frame.
     - low
     - The histogram counts its own HIST_PARITY_HITS with its own sticky flag, only on
       registers that hold a present frame's bin.
     - ``top-hist_parity_upset`` (a parity upset in each bin register, PARITY_HITS and
       the trigger frame unchanged), ``unit-hist``
   * - H5
     - HIST_SEQ has wrapped to 0, the host reads it and half the bins, and a recovery
       clears both banks. The rest read 0, HIST_SEQ reads 0 again, and the host keeps a
       mixed histogram.
     - low
     - No recovery resets the histogram, whose counters, marks and HIST_SEQ keep their
       values.
     - ``top-wd_grid_inflight`` (a grid recovery during a histogram read, every value
       equal to the model)

Findings of the watchdog review
-------------------------------

The watchdog plan was reviewed with the requirements and the whole plan. Normal
operation was worked against each bound (the 5,120-cycle scrub bound against the proved
2,560, long readout stalls, loads, decoder enable, link resets, format changes and
framing bursts under 64 slots), together with the SEFIs that each monitor must catch
and what a recovery does to everything in flight. No false trip was found. Five faults
were found in what a SEFI or a recovery does.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The receiver raises ``ro_ready_i`` only after it sees valid. The serializer
       sticks idle with entries held, valid stays low, ready never stays high for 1,024
       cycles, and the monitor never trips while throttle stays high for good.
     - high
     - READOUT counts cycles in which the accept controller holds an entry and
       ``ro_valid_o`` is low. A stall with valid high never counts.
     - ``top-wd_readout`` (serializer and derandomizer stuck, with a receiver holding
       ready high and one raising it only after valid), ``unit-watchdog``
   * - W2
     - SCRUB trips in the run state at crossing 1,000 and a block-wide recovery resets
       the timing unit. The first slot after relock gets tag 0, and every frame and
       record carries a wrong tag until the next crossing-counter reset, none flagged.
     - high
     - Recoveries are scoped, so store and readout recoveries never touch the timing
       unit. After a grid recovery TAG_UNSYNC makes every trigger frame suspect and
       flags every data record until a crossing-counter reset and a period reset have
       both acted.
     - ``top-wd_frame`` (suspect frames and flagged records until both resets, in both
       orders), ``top-wd_scrub`` and ``top-wd_readout`` (no trigger frame changes)
   * - W3
     - In the configuration state the host reloads word X, whose priority scrub is
       queued, and a recovery clears the queue. RUN starts at once and frames read the
       old X with good parity for up to 2,560 cycles. A load made during the reset
       cycles is dropped.
     - high
     - A store recovery sets a restoring state that clears after a full round, run
       entry waits while an enabled store is restoring, the working parameter words are
       never reset by a recovery, and a load is a request held until the store takes it.
     - ``top-wd_store_load`` (a store recovery during a load followed at once by a run
       request), ``unit-slowctrl``, ``unit-store``
   * - W4
     - The watchdog is not excluded from the recovery, so its registered request
       asserts the line and clears itself within the cycle, and every unit gets a runt
       pulse that releases off the clock edge.
     - high
     - The watchdog is reset by ``rst_ni`` only and clears its monitors synchronously
       after a recovery. Each recovery line is low for exactly four cycles and
       releases on an edge.
     - the line assertions of ``bz_watchdog`` in every recovery test,
       ``formal-watchdog``, ``unit-watchdog``
   * - W5
     - The readout link is stalled with all eight entries held and 500 drops on the
       youngest when a recovery resets the readout. Nothing counts the lost records,
       the event number may restart, and the data-acquisition side cannot reconcile its
       accepts with the stream.
     - medium
     - The readout keeps the event number and the count of records owed outside the
       recovery, and a readout recovery adds the count to LOST_RECORDS. A grid
       recovery leaves the readout running.
     - ``top-wd_readout_full`` (all entries held with drops counted, LOST_RECORDS and
       the event-number gap), ``unit-readout``

Findings of the best-choice review
----------------------------------

The best-choice payload plan was reviewed with the requirements and the whole plan. The
code was found monotonic and exact below 128, 65,535 codes to 703, six and two entries
of 16 bits fill the two latent fields, the six highest of 64 unique keys lie in the four
word lists, and about three lists wait between cycle 7 and the scorer's result cycle.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - Full link, channels 0 to 5 at energy 128, channel 6 at 129 and the rest 0. All
       seven have code 128, because truncation drops bit 0 of 129. Choosing by energy
       demands channel 6 but leaves open which five others follow, so a model and the
       design disagree whenever more than N channels share a code bin, which is common
       in high-energy showers.
     - low
     - One key decides both choice and order: higher code first, then lower channel
       number. Energies that share a code are ranked by channel and not by their
       untruncated values, and the specification says so with this example.
     - ``unit-best``, ``unit-model``, ``top-best_vectors`` (sets ``best_full`` and
       ``best_half``)
   * - B2
     - Best-choice payload with a parity upset in a held list register. The slot is
       flagged suspect, so the histogram counts the frame in EXCLUDED although its score
       is correct, and a check that the histogram does not depend on the payload fails
       under upsets.
     - note
     - None needed, suspect frames are excluded by rule. The payload comparison runs
       without upsets, and the parity upset test checks EXCLUDED.
     - ``top-payload_compare``, ``top-best_parity_upset``

Findings of the watchdog revision review
----------------------------------------

The watchdog revision was reviewed against its tests, its mutant waivers and the
cycle limits of the testbench. The readback path across recoveries behaved as
specified once a test reached it, and the other findings changed a test, the limits or
one line of the watchdog.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR1
     - A readback is taken two cycles before a recovery, or made while the encoder's
       store restores after a grid recovery, which does not reset the stores. The
       register file clears the store's count of answers owed whenever a restoring
       store is idle, and no test took a readback across a recovery, so a count
       cleared with an answer still due would lose the readback unseen.
     - medium
     - No design change. A test takes a readback two cycles before the first reset
       cycle of each recovery in both states. Across a grid recovery it completes and
       the next readback, made while the store restores, returns its word. Across a
       store recovery it is lost, PARAM_STATUS bit 1 stays clear and PARAM_DATA returns
       the word before it, all as the specification states.
     - ``top-wd_readback``
   * - WR2
     - A readout recovery owes 48 records while LOST_RECORDS stands at 65,515. No test
       brought the counter to its limit by a recovery, so a count that wrapped to 28
       would have passed.
     - low
     - No design change. A test sets all three copies of the counter near the limit
       and checks the count in every cycle of the recovery, the value 65,535 and the
       LOST flag against the model.
     - ``top-wd_lost_saturation``
   * - WR3
     - Mutant M86 sets the slot flag to 0 in the grid-hold branch of the watchdog's
       record and survives every test. The flag reaches ``tag_unsync`` only while the
       record is unlocked, where neither the encoder nor the capture reads it, and the
       first locked cycle is a slot step that forms the flag again.
     - low
     - The assignment was removed, so the flag keeps its value through the grid hold.
       M86 left the table with its line, and its waiver was withdrawn.
     - ``unit-watchdog``, ``formal-watchdog``, the ``top-wd_*`` tests
   * - WR4
     - ``top-sustained`` ends at cycle 63,136 against its 60,000-cycle limit, so the
       testbench reports a hang where the test only ran long.
     - low
     - Each test sets its planned length, no shorter than its run on seed 1, and the
       testbench fails a test at 1.5 times that length.
     - every top-level test, ``top-sustained``

Findings of the best-choice revision review
-------------------------------------------

The best-choice revision was reviewed against its proofs, its seeds, its assertions
and the campaign's seeds. The unit itself was sound. The findings changed a proof, an
assertion, the testbench clock, two tests and the campaign's seeds.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BR1
     - The selection proof runs at a 1-bit code, where the key orders by channel
       alone, so a merge that misorders two codes of 10 bits would still be proved.
     - medium
     - The merge moved into ``bz_best_merge``, instantiated unchanged in behaviour at
       each of the five merges of ``bz_best_select``. A combinational proof at the full
       10-bit code checks each of its four list lengths against a rank count of the
       union: the output is the highest keys of both lists in key order, with no
       entry more often than in the union. The sequential proof stays at 1 bit.
     - ``formal-best_merge``, ``formal-best``, ``unit-best``
   * - BR2
     - ``top-wd_readback`` on seed 2 counts one I2C time-out event. The testbench
       clock had no start value, so on some seeds it started at 1 and fell at time 0,
       before the power-on reset, and the watchdog tests' event sampler read the
       watchdog's state before any reset.
     - low
     - No design change. The clock starts low at its declaration. The test also checks
       the recoveries of each scope and the monitor trips against its plan.
     - ``top-wd_readback`` on seeds 1 to 6
   * - BR3
     - A grid recovery in the run state reloads the framer's format copy from the
       register file. With the half link or the best-choice payload the copy changes
       while run is high, and ``a_format_in_configuration`` fires although the design
       is right.
     - low
     - The assertion allows exactly one change in the run state: the copy leaves its
       reset value for the register's format in the cycle after the framer's reset
       ends.
     - ``top-wd_grid_format``
   * - BR4
     - The held lists move with the final lists, not with the slots. A slot that gave
       no final list, or two, would shift every later take onto another slot's list.
     - low
     - No design change. The specification states that a frame always carries its own
       slot's list, and the design document lists each event that could break the
       rule (hard reset, grid recovery, other recoveries, changes of TRIG_PAYLOAD,
       SHAPE and DEAD_MASK, link reset) with the reason it does not.
       ``a_take_slot`` stays enabled across a grid recovery.
     - ``top-wd_grid_format``, ``unit-best``
   * - BR5
     - ``top-payload_compare`` read only part of the histogram, so a bin counted
       differently in the two payloads could pass.
     - low
     - The test compares every bin, EXCLUDED and HIST_SEQ of the frozen bank in both
       payloads.
     - ``top-payload_compare``
   * - BR6
     - No ``make campaign-long`` seed ran the latents on the full link.
     - low
     - The seeds run the latents on the half link (101), the list on the full link
       (102), the latents on the full link (103) and the list on the half link (104).
     - ``make campaign-long``

Findings of the super-cell review
---------------------------------

The plan of the super-cell payload was reviewed by reading. Both findings corrected
the plan before any RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Resolution
     - Test
   * - C1
     - On the half link the framer was to form the four 8-bit codes from the 20-bit
       sums while packing. Its cycle-30 path selects the field, forms the CRC-8 and
       loads the word registers, so a leading-one detect in front of the CRC tree
       would lengthen it, and a register stage there would move word 0 to cycle 33.
     - medium
     - The unit keeps its own triplicated copy of LINK_HALF and forms the codes
       before the scorer's result cycle, so its field already holds the four codes in
       bits 31:0 on the half link. The framer packs payload 2 as payload 1 and gains
       no logic on its cycle-30 path. The two LINK_HALF copies differ for a frame only
       while LINK_HALF changes in the configuration state, where the frame is suspect.
     - ``make synth`` (framer slack), ``top-payload_copy_upset`` (each copy of the
       unit's LINK_HALF), ``top-super_vectors`` (half-link set)
   * - C2
     - The plan checked that the four sums add up to the frame's energy field at
       ESUM_SHIFT 0. The field is min(E >> ESUM_SHIFT, 1023), so any frame with E
       above 1023 would fail, and the half link's truncated codes cannot be added.
     - medium
     - On the full link min((S0 + S1 + S2 + S3) >> ESUM_SHIFT, 1023) is compared with
       the energy field, at ESUM_SHIFT 0 and at its reset value. On the half link each
       code is compared with the code of the model's sum. The unit test and the model
       compare the four sums with the energy sum before ESUM_SHIFT.
     - ``top-super_vectors`` (saturated channels, both links), ``unit-super``,
       ``unit-model``
