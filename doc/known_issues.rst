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
     - ``make pnr`` routes single blocks and slices with positive setup and hold slack
       at both corners. The full design, 1,158,537 cells of which 21 are SRAM macros
       (``make synth`` on this revision), has not been placed, so the wires between
       units and between the 16 dense slices are timed only without wires by
       ``make synth`` (+4.75 ns setup before placement, in a capture lane, and -0.61 ns
       hold before the clock tree, at the SRAM data inputs). The release of the hard
       reset from its synchronizers and of the watchdog's recovery lines through the
       gates of ``bz_top`` is timed the same way, after ``repair_design`` has buffered
       the 3,321 reset nets to at most 8 loads each. Each of the 22,740 clear pins they
       reach has a recovery and a removal check, with +13.71 ns recovery slack (the
       store reset into the decoder's weight store) and +0.74 ns removal slack (the
       I2C recovery line into the I2C target). The clock is ideal in these figures, so
       the skew of a clock tree, which the removal check depends on, is not in them.
       The histogram's host read runs from the register file's
       bus address through the frozen-word select back into the register file in one
       cycle. ``make pnr PNR_BLOCK=bz_score_hist`` budgets the word input as a register
       output and leaves +0.27 ns on that path at the slow corner, and the register
       file's address decode in front of it is timed only by ``make synth``.
   * - Drivers over the fanout limit and thin hold margin in the layouts
     - Every block of ``make pnr`` has no slew or capacitance violation, but drivers remain over the
       platform's fanout limit of 8: 2 in the latency buffer, 60 in the best-choice unit, 55 in the super-cell unit, 1 in the capture lane, 33
       in the mask stage, 58 in the convolution's filter unit, 135 in the dense latent,
       42 in the framer, 163 in the histogram, 20 in the watchdog,
       108 in the scorer, 40 in the transposed-convolution filter, 183 in the
       activation delay, 39 in the error stage and 280 in the decoder's dense group.
       The worst hold slack at the fast corner is positive everywhere but at or below
       the flow's 0.2 ns repair margin in several blocks: +0.15 ns in the capture lane,
       +0.19 ns in the activation delay, +0.191 ns in the scorer and the dense latent,
       +0.192 ns in the super-cell unit, the framer and the decoder's dense group,
       +0.195 ns in the error stage, +0.196 ns in the convolution's filter unit and
       +0.199 ns in the histogram. The best-choice unit, repaired to 0.3 ns, has
       +0.224 ns, below that margin, as in the two layouts before at +0.226 and
       +0.194 ns, and the watchdog, also repaired to 0.3 ns, has +0.26 ns. The scorer,
       the convolution's filter unit, the dense latent, the decoder's dense group,
       transposed-convolution filter and error stage and the watchdog were laid out on
       this revision, the mask stage on the revision before it, the best-choice unit,
       with its merge in ``bz_best_merge``, and the super-cell unit on the super-cell
       revision, the framer and the latency buffer (hold +0.28 ns) on the best-choice
       revision, the activation delay on the layer-shape revision and the capture lane
       and the histogram on earlier revisions. The framer was not laid out again with
       the two-bit payload.
   * - Gate-level test without delays and on the trigger link only
     - ``make gate`` simulates the netlist of ``make synth`` in Icarus from X without
       the cell delays (``-gno-specify``), so it shows function and a known state
       after reset, not timing. The golden copy is deposited into the SRAM models
       rather than loaded over I2C, only the settings of the case set and CTRL are
       written and STATUS is read over I2C, and the readout link, fast commands,
       upsets, the histogram's registers and the watchdog's recoveries are not
       exercised at gate level. On this revision's netlist the reset check, the
       plain set of 200 frames and the super-cell sets ``super_full`` and
       ``super_half`` (128 frames each) passed. The half-link set ``half_w2k16``
       (80 frames) passed on the netlist of the revision before the super cells.
       ``make gate-rtl`` passes both sets on the RTL.
   * - Top-level tests on seeds 2 to 6 not run on this revision
     - ``make seeds SEEDS="2 3 4 5 6"`` was not run whole. On the revision before the
       super cells every top-level test of ``make ci`` and ``make top-long`` passed on
       seed 2 (96 runs), and 8 tests passed on seed 3, before the run was stopped to
       leave the machine to the landing check. The super-cell tests ran on seeds 1 and
       2, and ``unit-super`` on seeds 1 to 8. The other runs were not made.
   * - Framer slack before placement below the previous revision's
     - ``make synth`` gives the framer +9.48 ns before placement, against +10.09 ns on
       the revision before the super cells, where the target is no reduction. The
       worst path runs from the training state through the PRBS-7 and CRC-8 trees into
       a word register, and synthesis of the framer alone
       (``make synth SYNTH_TOP=bz_trig_framer``) gives +6.69 ns against +6.98 ns on the
       old RTL, from a latent-field input through the field select and the CRC tree.
       The framer's only change is the select's condition, payload 1 or 2 instead of
       payload 1, a decode of the two-bit copy in front of the field multiplexer. One
       attempt was made; holding the decoded select in the format copy would remove it
       and was not tried.
   * - ``make campaign-long`` not run with the super-cell seeds
     - ``make campaign-long`` now runs six seeds, 105 and 106 sending the super cells
       on the full and the half link. It was not run on this revision. Its last result,
       on the four seeds of the revision before the super cells, is in the README.
       ``top-campaign`` with ``+CAMPAIGN_SUPER`` passed on seed 1 (full link) and on
       seed 2 with ``+CAMPAIGN_HALF`` (800 upsets each, 0 escapes).
   * - ``make ci`` processor time and the two-core run
     - The per-landing check must stay within 12,000 s of processor time summed over the
       targets of ``make ci`` and end in under 100 minutes on two cores. On this
       revision ``.ci/run`` from a clean clone with an empty HOME passed 221 of 221
       targets in 33 minutes on eight cores, beside one gate-level simulation, and the
       targets summed 12,745 s: the top-level build 1,090 s, the top-level tests with it
       5,762 s, the unit tests 1,454 s, the mutants 4,194 s, the proofs 187 s and lint,
       elaboration and the reports 58 s. The budget is missed by 745 s, about 6 %. The
       two runs of the hard-reset revision summed 22,174 s and 23,149 s on a machine
       shared with a synthesis, a layout and two gate-level simulations, which about
       doubled every group. No run restricted to two cores was made. A testbench change
       that moves every write of design state into processes of their own, so that
       Verilator no longer evaluates most of the design in its active region, cut the
       top-level tests' processor time by 20 % (90 tests, identical logs), and is not in
       the tree.
   * - Tests outside ``make ci``
     - ``make top-long`` runs ``full_load_enc1`` to ``enc3`` and ``full_load_dec1`` to
       ``dec3`` (``dv/top/tests_long.list``), each about 260 s of processor time,
       outside the per-landing check to keep it near its budget. ``make ci`` keeps
       ``full_load_enc0`` and ``full_load_dec0``, so only the first quarter of each
       store's address range is loaded over I2C at full length in CI, and the other
       quarters are loaded in part by ``top-dec_loads``, ``top-i2c`` and the loading
       tests. All six passed on an earlier revision's RTL in the landing check that ran them before
       the split, from the testbench before its clock started low, in 253 to 273 s each.
   * - Line coverage of the units from their unit tests only
     - The top-level testbench of ``make ci`` counts cover points and the lines of
       ``rtl/top`` alone (``TOP_COVERAGE=points``), because line counters in every
       unit made each top-level test about 2.2 times slower. A line of a unit that only
       a top-level test reaches is therefore counted as missed. In the last run of every
       test with full coverage the unit tests alone hit 1,087 of the 1,108 lines and
       branches that the whole suite hit. ``make coverage`` still builds the top with
       every counter (``TOP_COVERAGE`` follows ``COVERAGE``).
   * - I2C monitor tests outside ``make ci``
     - ``top-wd_i2c`` and ``top-wd_i2c_disabled`` hold SDA for the I2C monitor's bound
       of 2^21 cycles and take about 800 s and 400 s of processor time, so they run in
       ``make top-long``. Their five cover points are listed in
       ``dv/coverage_outside.txt``. In ``make ci`` the monitor is tripped at a reduced
       bound by ``unit-watchdog``, and the target's own recovery is checked by
       ``unit-slowctrl``.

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
   * - Shared parity ports of a convolution unit timed with a register budget
     - At stride 1 a filter unit passes the parity errors of the filter-0 or filter-1
       words that it reads back to ``bz_conv``, and the words and their errors come
       from the bank of unit 0 or 1 through logic. The block constraint of ``make pnr``
       budgets every input of ``bz_conv_filter`` as if driven by a register and every
       output as if caught by one, so the layout of one unit does not time these paths
       end to end. ``make synth`` times them across the units without wires.
   * - Stride-1 units 1 and 2 not told apart at the top level
     - At stride 1 units 0 to 2 read the filter-0 words in the same step, so
       ``top-shape_stride1_upset`` cannot pick out a frame whose only outputs lie in
       unit 1 or 2. It requires a flag on every frame that read the failing word.
       ``unit-conv`` checks that a failing word read by units 1 to 5 is reported at its
       own address and flags the step.
   * - Stride-1 cover points read the unit's copy
     - The cover points ``cov_conv_unit0_stride1`` to ``cov_conv_unit5_stride1`` and
       ``cov_conv_step0_stride1`` show each unit's ``u_shape`` copy at stride 1 while a
       frame's words arrive in the run state, not a non-zero output of each unit.
       ``top-shape_vectors`` compares every output of those units with NumPy.
   * - Mask shower channels forced by the test
     - ``top-mask_shower`` fixes three dead and three saturated channels from its seed,
       masks them and checks every frame and record against the model. The digitizer
       model's own random dead and saturated channels in later frames stay unmasked
       and are checked against the model only.
   * - Mask cover points read the setting
     - The cover points of the mask (every neighbor count, each row and edge, a lower
       neighbor in the next word) are computed from the voted DEAD_MASK while frames
       arrive in the run state, not from a replaced value at the capture output.
       ``top-mask_vectors`` compares every output with NumPy for masks of each kind,
       and ``unit-capture`` and ``unit-mask`` check the replaced values themselves.
   * - Score and raw energy sum seen only through the link
     - The score and the unshifted energy sum are not visible at the ports, so the
       top-level mask tests check them through the distance bits and the shifted
       energy sum. The transaction-level model is compared with NumPy on both values.
   * - Parity error bits through the capture lane
     - The parity-error bits of a lane's pedestal, gain and threshold words pass through
       the lane's quarter select to the parity report without a register. The block
       constraint of ``make pnr`` gives them the arrival of a register output, although
       they leave the bank's parity tree, which ``make synth SYNTH_TOP=bz_capture``
       times at about 1.5 ns. The path from the bank to the report register has more
       than 12 ns of slack there, before placement.
   * - Half-link module undecodable after a hard reset
     - SHAPE returns to the full link at every hard reset, so a module fitted with a
       16-bit serializer sends 128-bit frames that its receiver cannot decode until
       the host has written SHAPE and sent a link reset (review finding F2). These
       frames all fall in the configuration state. The set-up procedure of the
       specification requires the write and the link reset after every hard reset and
       every change of LINK_HALF, and ``top-half_setup`` follows it.
   * - Suspect count on the half-link tests bounded, not predicted
     - The testbench knows the cycle in which a CTRL write takes effect only within the
       I2C transfer, so the model's configuration state spans the whole transfer.
       ``top-half_latency``, ``top-link_change`` and ``top-half_setup`` therefore hold
       SUSPECT_FRAMES to the suspect frames seen at the port, at least one and at most
       the model's bound, and require the suspect bit to change exactly once in the
       right direction across each state change. The raw-suspect bit of records whose
       slot falls inside such a transfer is not checked.
   * - Latent register flips in one cycle of the slot
     - ``top-half_parity_upset`` flips the latent registers in cycle 13 of a slot only,
       where the register is known to hold that slot's latent. A flip in another cycle
       is not exercised at the top level.
   * - Testbench bring-up after traffic
     - ``bring_up_shape`` and ``prepare`` drive the reset low without telling the
       environment, so a test that calls them while frames arrive must first call
       ``env.hard_reset``. The register model's sticky flags do not follow the chain
       model's DROP flag, so tests that check sticky flags pass the model's flags in.
   * - Mutants first stopped by a design assertion
     - M64, M65 and M66 in the mask stage first fire the stage's own ``a_masked``
       assertion in ``unit-capture``. With assertions off, the testbench's reference
       fails them too.
   * - Histogram bin register hit counted with another exclusion
     - A parity hit in a bin register that holds a present frame's bin counts in
       HIST_PARITY_HITS even when the frame is excluded for another cause, such as a
       suspect frame or the error source with the decoder disabled. The specification
       states it so, and the count then includes hits whose frame would have gone to
       EXCLUDED anyway.
   * - Histogram swap request taken at the boundary
     - A HIST_CTRL swap written in the cycle of a slot boundary, or a HIST_SETUP
       change first seen there, waits for the next boundary, one slot later than a
       request a cycle earlier. The testbench knows the cycle of a register write only
       within the I2C transfer and resolves the swap's slot from HIST_LAST_CROSSING,
       which it checks to be one of the possible slots.
   * - Cycle of a register write not modelled
     - The testbench's model does not use the cycle in which the register file takes a
       written byte. It keeps every slot boundary from the last data bit to 32 cycles
       after the transfer as a candidate for a host swap or a HIST_SETUP change and
       resolves it from the next read of HIST_SEQ and the latched values. Only one such
       command may be unresolved at a time, and the crossing numbers must differ across
       the window.
   * - Watchdog assertions in simulation only
     - The assertions at the end of ``bz_watchdog``, ``bz_accept_ctrl`` and ``bz_top``
       run in simulation only. ``make formal-watchdog`` proves its own properties of
       the monitors, the sequencer and the restoring state at reduced bounds, and
       ``make formal-accept`` the accept path with its checker. That the records owed
       equal what the entries and the serializer still hold, and that the 20-bit lost
       queue never wraps, are simulation assertions. No test loses more than 65,535
       records in one recovery. ``top-wd_lost_saturation`` reaches the saturation of
       LOST_RECORDS from a count set near the limit, not from that many lost records.
   * - Recovery line released on an edge, checked by the clock level
     - ``a_line_on_edge`` requires a voted recovery line to change only while the clock
       is high. It does not compare the time of the change with the time of the edge,
       because the upset target list is read by yosys-slang, which cannot read a real
       variable.
   * - Suspect frames across a recovery counted from the ports
     - The testbench knows the cycle of a state change only within its I2C transfer, so
       the watchdog tests compare SUSPECT_FRAMES with the suspect frames seen at the
       ports rather than with the model. WATCHDOG bit 6 is not judged in a read during
       which RESTORING changes, and a read of WATCHDOG takes about 2,570 cycles, longer
       than RESTORING stays set after a store recovery. The bench's reference for the
       rounds owed takes each trip to lie two cycles before its first reset cycle, which
       does not hold for a recovery that waits behind another one.
   * - Design assertions off during watchdog faults
     - A watchdog test deposits a fault that no single upset can make, so the design's
       assert directives are turned off from the fault until its recovery has ended.
       Verilator applies assertion control to the whole design whatever scope it is
       given, so the watchdog's own assertions are off then too; its cover directives
       stay on. ``unit-watchdog`` and ``formal-watchdog`` check the recovery lines.
   * - Fixed random seeds in the store bench
     - The benches of ``unit-store`` seed their own generators with fixed values, so
       runs on other seeds differ only in the initial values of the design.
   * - Held lists move with the final lists, not with the take
     - The three held lists of ``bz_best_choice`` move on with each slot's final list,
       and the encoder takes the last one in cycle 18. A take returns its own slot's
       list while every slot gives exactly one final list, which holds from lock to the
       next reset or grid recovery (see the design document's best-choice unit). Two
       upset copies of the slot phase or of one of the unit's control registers, which
       the fault model excludes, would give up to three takes another slot's list.
   * - Sequential proof of the best-choice selection at a one-bit code
     - ``make formal-best`` proves the word network and the running-list merge complete
       (k-induction, depth 5) at a code width of 1 bit, where the key orders by channel
       number only. The merge itself is proved at the full 10-bit code for each of its
       list lengths by ``make formal-best_merge``, so the order by energy code rests on
       that proof and on ``unit-best``, and the composition of the merges over the
       quads, the word and the running list is proved at 1 bit only.
   * - Watchdog event sampler trusts the design's reset lines
     - The event sampler of the watchdog tests (``test_wd_scrub.svh``) takes an event
       whenever the testbench's reset is high and the design's hard-reset lines vote
       high. Before the first hard reset both can be high for an instant, which is
       how a clock falling at time 0 gave ``top-wd_readback`` a false time-out event.
       The clock now starts low, and the sampler is not yet also gated on the end of
       the testbench's own reset.
   * - Two checks of ``top-wd_grid_format`` not shown to fail
     - Every check of the test was shown to fail with a planted wrong expectation but
       the crafted-list comparison, which is the helper ``top-best_latency`` uses, and
       one check of the run state that reads the model's own state and cannot fail from
       the design (the STATUS read beside it is the real check). Its two cover points
       are hit in the coverage build (12,797 and 1 hits).
   * - Super-cell unit bench never takes without a chain move
     - ``unit-super`` drives a word in every cycle, so every take falls on a chain move.
       The rule for a take without one (after a relock or a control-register upset:
       the taken entry's valid bit falls, and a parity error then raises
       ``field_error_o`` without ``parity_hit_o``) is not exercised by the bench.
   * - LINK_HALF change at the super-cell unit's sampling cycle
     - The unit forms a slot's field in cycle 6 from LINK_HALF as it was in cycle 5. A
       SHAPE write whose timing leaves uncertain whether it reached the unit's copy by
       cycle 5 is taken by the transaction-level model as the new value, without a
       second expectation. Such a frame is in the configuration state and suspect, and
       no test writes LINK_HALF at that cycle with the super cells selected.
   * - Few super-cell frames between the energy field's limits at ESUM_SHIFT 0
     - In the case set ``super_full_s0`` only 11 of 128 frames have an energy field
       strictly between 0 and 1,023; 111 saturate at 1,023. The sum check
       min((S0 + S1 + S2 + S3) >> ESUM_SHIFT, 1023) therefore compares unsaturated
       sums on few frames at ESUM_SHIFT 0, and on every frame at the reset value.
   * - Payload tests share their passes between payloads
     - ``top-payload_compare`` reads the whole frozen histogram bank over I2C in the
       super-cell run only, and compares the banks of the latent and list runs with it
       by a copy taken in the same cycle. ``top-super_parity_upset`` flips the
       super-cell unit's registers on the full link only (the list pass runs on the
       half link). ``top-payload_copy_upset`` upsets the copies with the super cells on
       both links and the list on the half link, with no pass in the latent payload.
   * - Transient on the voted hard reset at a load's grant
     - A single-event transient on a store's voted ``hard_rst_ni`` at the edge of a
       load's grant drops that load, while the register file counts it as taken. A
       transient in the grant logic itself has the same effect, so no new kind of fault
       is added.
