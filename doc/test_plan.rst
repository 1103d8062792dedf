Brienz-AE test plan
===================

Brienz-AE is verified against its interface specification at three levels: unit
testbenches for the units whose internal timing is hardest to reach from the ports,
a top-level testbench that drives every port of ``bz_top``, and SymbiYosys proofs.
Expected values come from the transaction-level model in ``dv/model`` and from the
NumPy vector sets in ``dv/tests/cases``, both written from the specification. Every
test is a make target.

The top-level environment drives frames, fast commands, I2C transfers and
``ro_ready_i`` once per cycle and steps the chain model after phase 3 of every slot.
Its trigger receiver checks the position of every frame and its CRC-8, and every frame
is compared with the model. Its readout receiver checks the handshake, the framing and
the CRC-16 of every record on its own, and every word is compared with the model.
Counters, flags and registers are read over I2C and compared with the register model.
The concurrent assertions at the end of ``bz_top`` (listed below) run in every
top-level test. Each top-level test sets its planned length in cycles
(``planned_cycles``), no shorter than its run on seed 1, and the testbench fails a test
that is still running at 1.5 times that length as hung.

Cover points
------------

A cover point is named in this plan exactly as it appears in the coverage data.

* ``cov_<name>`` is a ``cover property``. Those on reset, state and handshake nets
  are in the testbench module ``bz_tb_cover`` (``dv/top/bz_tb_cover.sv``). Those
  inside the weight store and the readout are in the assertion sections of their RTL.
* ``<covergroup>.<coverpoint>.<bin>`` is a bin of a covergroup of the class
  ``bz_cover`` (``dv/top/bz_tb_cover.svh``), sampled at the ports by the trigger and
  readout receivers, the I2C master and the environment. A bin written ``name[a..b]``
  stands for the bins ``name[a]`` to ``name[b]``.

Line and branch coverage is taken from the unit tests, which ``make ci`` builds with
line, branch and cover-point counters, and from the top-level tests for the lines of
``rtl/top``. The top-level testbench is built once with ``TOP_COVERAGE=points``: it
counts every cover point and the lines of ``rtl/top``, and
``dv/top/coverage_points.vlt`` turns the line counters of every other RTL folder and
of the testbench off. Counters on every design line would make each top-level test run
about 2.2 times as long, and a run of every test with them found the unit tests alone
hitting all but 21 of the 1,108 lines and branches that the whole suite hit. Every
top-level test of ``dv/top/tests.list`` feeds the cover report. The tests of
``dv/top/tests_long.list`` run outside ``make ci``, in ``make top-long``: six full
loads and the two I2C monitor tests.

Fast-command errors are classified against the code that the test sent, because a
double error does not name its bits. A register counts as read at its low byte and
as written at its last byte. A refused write is classified from the state and
PARAM_ADDR that the register model holds before the transfer.

``make coverage-report`` reads every ``.dat`` file of a ``COVERAGE=1`` run. It fails
when line and branch coverage of ``rtl/`` is below 90%, when any cover point in the
data was never hit, and when a cover point named in this plan is missing from the
data.

Slot grid
---------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Lock on the first cycle with ``fe_valid_i`` and ``fe_first_i``, no
       realignment, no slot before lock
     - ``unit-timing``, every top-level test
     - assertions ``a_trig_word0_latency``, ``a_trig_word0_only_after_word3``
   * - Word q of a frame in phase q, channel placement in the grid
     - ``unit-capture``, ``top-vectors``
     - ``trigger_frame.kind.data``
   * - Framing error: missing word, ``fe_first_i`` misplaced or missing, no frame;
       idle trigger frame, empty row and FRAMING_ERRORS
     - ``unit-encoder``, ``top-main``, ``top-readout``
     - ``trigger_frame.kind.idle``, ``record.no_frame.set``
   * - Trigger word 0 exactly 32 cycles after word 3, one frame per slot, under
       every setting, scrub, load and upset
     - ``top-latency``, ``top-sustained`` and every other top-level test
     - assertions on the trigger link

Fast commands
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Every code acted on or counted as unassigned
     - ``unit-timing``, ``top-fast_commands``, ``top-counter_reset``
     - ``fast_command_code.code.idle``, ``fast_command_code.code.accept``,
       ``fast_command_code.code.crossing_reset``,
       ``fast_command_code.code.period_reset``,
       ``fast_command_code.code.link_reset``, ``fast_command_code.code.cal_pulse``,
       ``fast_command_code.code.snapshot``,
       ``fast_command_code.code.unassigned_7``,
       ``fast_command_code.code.unassigned_8``,
       ``fast_command_code.code.unassigned_9``,
       ``fast_command_code.code.unassigned_10``,
       ``fast_command_code.code.unassigned_11``,
       ``fast_command_code.code.unassigned_12``,
       ``fast_command_code.code.unassigned_13``,
       ``fast_command_code.code.unassigned_14``,
       ``fast_command_code.code.unassigned_15``
   * - Single error corrected on each bit, FC_CORRECTED
     - ``unit-timing``, ``top-fast_commands``
     - ``fast_command_corrected.position.bit_position[0..7]``
   * - Double error discarded on each bit, FC_UNCORRECTABLE
     - ``unit-timing``, ``top-fast_commands``
     - ``fast_command_double.position.bit_position[0..7]``
   * - A byte in any phase acts at the next slot, phase 3 of s and phase 0 of s+1
     - ``unit-timing``, ``top-fast_commands``
     - ``fast_command_code.arrival.phase[0..3]``
   * - Later bytes of a slot replace earlier ones, FC_REPLACED
     - ``unit-timing``, ``top-fast_commands``
     - ``fast_command_code.bytes.one``, ``fast_command_code.bytes.replaced``
   * - Byte before lock discarded, FC_PRELOCK
     - ``top-fast_commands``, ``top-reset``
     - ``fast_command_prelock.byte_before_lock.seen``
   * - Calibration pulse in phase 1 of the slot
     - ``unit-timing``, ``top-fast_commands``, ``top-main``
     - ``fast_command_code.code.cal_pulse``
   * - Counter snapshot into SNAP_CROSSING and SNAP_PERIOD
     - ``top-fast_commands``, ``top-counter_reset``, ``top-tmr_transition``
     - ``fast_command_code.code.snapshot``, ``register_read.name.snap_crossing``,
       ``register_read.name.snap_period``

Crossing and period counters
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Crossing wrap after PERIOD_LEN with the period increment, PERIOD_LEN changed
       under traffic and PERIOD_LEN of 0
     - ``unit-timing``, ``unit-model``, ``top-counter_reset``
     - ``register_write.name.period_len``
   * - Crossing-counter and period resets, also arriving in mid-frame, earlier slots
       unchanged
     - ``unit-timing``, ``top-counter_reset``, ``top-tmr_transition``
     - ``crossing_reset.arrival.frame_edge``, ``crossing_reset.arrival.mid_frame``,
       ``period_reset.arrival.frame_edge``, ``period_reset.arrival.mid_frame``
   * - Crossing tag in the trigger frame, crossing and period bits in the record
     - ``top-counter_reset``, ``top-latency``
     - ``record.kind.data``

Calibration and encoding
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Capture: pedestal, gain, zero suppression, scale and activation, raw values
     - ``unit-capture``, ``top-vectors``, ``accuracy``
     - ``trigger_frame.kind.data``
   * - Convolution, dense layer and scorer with every shift, thresholds above 16 bits
     - ``unit-conv``, ``unit-dense``, ``top-vectors``
     - ``trigger_frame.anomaly_0.set``, ``trigger_frame.anomaly_1.set``
   * - Saturation of energies, activations, the energy sum and the latents on a
       full-scale shower
     - ``unit-dense``, ``top-full_scale``
     - ``trigger_frame.energy_saturated.set``, ``trigger_frame.latent_at_max.set``,
       ``trigger_frame.latent_at_min.set``
   * - Latents within 1 LSB of the floating-point network
     - ``accuracy``
     - none, the figure is the check

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Load of every word and readback over I2C, pointer return to the low byte of
       PARAM_DATA
     - ``unit-store``, ``unit-slowctrl``, ``top-full_load_enc0`` to ``top-full_load_enc3``,
       ``top-i2c``
     - ``register_write.name.param_addr``, ``register_write.name.param_data``,
       ``register_read.name.param_data``, ``register_read.name.param_status``
   * - Sweep and priority scrub, round bound of 2,560 cycles
     - ``unit-store``, ``formal-scrub``
     - ``cov_queue_full``
   * - Working-word parity hit: slot suspect, word scrubbed first, PARITY_HITS
     - ``unit-capture``, ``unit-dense``, ``top-param_upset``
     - ``trigger_frame.suspect.set``
   * - Golden single error corrected, written back in the run state only
     - ``unit-store``, ``top-upset``, ``top-golden_double``
     - ``cov_golden_corrected``
   * - Golden double error: working word kept, BAD_ADDR, reports ignored until the
       word is loaded again
     - ``unit-store``, ``top-upset``, ``top-golden_double``
     - ``cov_golden_uncorrectable``, ``register_read.name.bad_addr``
   * - A load cancels a queued or in-flight write-back and the error result of a
       stale read
     - ``unit-store``
     - ``cov_load_cancels_write_back``, ``cov_load_cancels_stale_read``
   * - Scrub write and datapath read of one word in one cycle, old value used
     - ``top-scrub_same_cycle``
     - ``scrub_broken_word.rewrite.phase[0..3]``,
       ``scrub_stale_word.rewrite.phase[0..3]``

Trigger link
------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Data and idle frames, CRC-8, throttle bit
     - ``unit-framer``, every top-level test, ``top-stall``
     - ``trigger_frame.kind.data``, ``trigger_frame.kind.idle``,
       ``trigger_frame.throttle.set``
   * - Training on a link reset: alignment and PRBS frames, restart during training,
       LINK_RESETS and TRAINING_FRAMES
     - ``unit-framer``, ``top-fast_commands``
     - ``trigger_frame.kind.alignment``, ``trigger_frame.kind.prbs``
   * - One copy of a trigger frame word upset, also just before the word goes to the
       output register: outvoted, frame unchanged with a good CRC-8, ``tmr_mismatch``
       raised, no parity hit
     - ``unit-framer``
     - none

Accept readout
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Accept at the shortest and the longest latency, first readable slot at
       L = s, no data while L > s
     - ``unit-readout``, ``top-latency``, ``top-reset``, ``top-readout``
     - ``accept.latency.shortest``, ``accept.latency.between``,
       ``accept.latency.longest``, ``accept.target.stored``,
       ``accept.target.first_slot``, ``accept.target.before_lock``
   * - Record kinds and their lengths, event numbers in order
     - ``unit-readout``, ``top-readout``, ``top-stall``, ``top-reset``
     - ``record.kind.data``, ``record.kind.no_data``, ``record.kind.empty``,
       ``cov_record_data``, ``cov_record_no_data``, ``cov_record_empty``
   * - Accept into a full derandomizer: empty record, DROPPED_ACCEPTS and DROP
     - ``unit-readout``, ``top-stall``, ``top-lost``, ``formal-accept``
     - ``cov_derand_full_accept``
   * - Drops beyond 65,535 on one entry: LOST_RECORDS and LOST
     - ``unit-readout``, ``top-lost``
     - ``cov_drop_count_saturated``
   * - Backpressure with gaps between words, word held until transferred
     - ``unit-readout``, ``top-readout``, ``top-main``
     - ``cov_readout_word_held``
   * - Raw suspect and no-frame header bits
     - ``unit-readout``, ``top-main``, ``top-readout``
     - ``record.raw_suspect.set``, ``record.no_frame.set``
   * - Buffer single error corrected, double error sent as read, in data and
       metadata
     - ``unit-readout``, ``top-buffer_upset``
     - ``record.corrected.set``, ``record.raw_uncorrectable.set``,
       ``record.meta_uncorrectable.set``
   * - Serializer register parity hit, trailer bit 28
     - ``unit-readout``
     - ``record.serializer_parity.set``

Slow control
------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - I2C at 100 kbit/s, 400 kbit/s and 1 Mbit/s, zero hold time, skew either way,
       glitches below 50 ns, transfers for another address ignored
     - ``unit-slowctrl``, ``top-i2c``
     - ``i2c_transfer.rate.standard``, ``i2c_transfer.rate.fast``,
       ``i2c_transfer.rate.fast_plus``, ``i2c_transfer.data_change.before_scl_fall``,
       ``i2c_transfer.data_change.zero_hold``,
       ``i2c_transfer.data_change.after_scl_fall``, ``i2c_transfer.glitches.filtered``,
       ``i2c_transfer.other_address.ignored``
   * - Every register read
     - ``unit-slowctrl``, ``top-i2c`` and the counter checks of every top-level test
     - ``register_read.name.id``, ``register_read.name.version``,
       ``register_read.name.ctrl``, ``register_read.name.status``,
       ``register_read.name.sticky0``, ``register_read.name.sticky1``,
       ``register_read.name.latency``, ``register_read.name.act_shift``,
       ``register_read.name.conv_shift``, ``register_read.name.dense_shift``,
       ``register_read.name.esum_shift``, ``register_read.name.align_len``,
       ``register_read.name.prbs_len``, ``register_read.name.period_len``,
       ``register_read.name.param_addr``, ``register_read.name.param_data``,
       ``register_read.name.param_status``, ``register_read.name.bad_addr``,
       ``register_read.name.snap_crossing``, ``register_read.name.snap_period``,
       ``register_read.name.unmapped``, ``counter_read.index.counter[0..24]``
   * - Every writable register written, read-only and unmapped writes ignored
     - ``unit-slowctrl``, ``top-i2c``
     - ``register_write.name.ctrl``, ``register_write.name.sticky0``,
       ``register_write.name.sticky1``, ``register_write.name.latency``,
       ``register_write.name.act_shift``, ``register_write.name.conv_shift``,
       ``register_write.name.dense_shift``, ``register_write.name.esum_shift``,
       ``register_write.name.align_len``, ``register_write.name.prbs_len``,
       ``register_write.name.period_len``, ``register_write.name.param_addr``,
       ``register_write.name.param_data``, ``register_write.name.unmapped``,
       ``register_write.read_only.ignored``
   * - Every refused write: LATENCY below 32 or above 250, settings and loads in the
       run state, loads between the stores (2,373 to 4,095) and above 6,348
     - ``unit-slowctrl``, ``unit-model``, ``top-i2c``
     - ``refused_write.reason.latency_below``, ``refused_write.reason.latency_above``,
       ``refused_write.reason.latency_in_run``, ``refused_write.reason.setting_in_run``,
       ``refused_write.reason.wide_setting_in_run``,
       ``refused_write.reason.load_in_run``, ``refused_write.reason.load_out_of_range``
   * - Run request, also one made while the weight store is busy, run state entered
       once the weight store has no load or priority scrub waiting, return to
       configuration at once
     - ``unit-slowctrl``, ``top-main``, ``top-tmr_transition``, ``top-golden_double``,
       ``top-run_pending``
     - ``status_read.locked.set``, ``status_read.run_state.set``,
       ``status_read.run_pending.set``, ``status_read.store_busy.set``,
       ``cov_enter_run_store_was_busy``, ``cov_leave_run_store_busy``
   * - Suspect and raw suspect for slots in flight in the configuration state
     - ``unit-encoder``, ``top-main``
     - ``trigger_frame.suspect.set``, ``record.raw_suspect.set``

Flags and counters
------------------

Every event counter and sticky flag is compared with the model in the tests that
raise it, and CTRL.CLEAR and write-1-to-clear in ``unit-slowctrl`` and ``top-i2c``.
Saturation at 65,535 is reached by DROPPED_ACCEPTS in ``top-lost``. The counter
reads are covered by ``counter_read.index.counter[0..24]``.

Decoder
-------

The decoder tests enable the decoder through ANOMALY_MODE and compare every slot's
rebuilt rows and err, taken from the access points ``u_decoder.hidden``,
``u_decoder.grid`` and ``u_decoder.err_q`` in the cycles of the decoder's stage table,
with the chain model, and the vector sets also with the NumPy integer decoder. Reads of
both golden SRAMs are watched at their request ports, so that the expected GOLDEN_* and
DEC_GOLDEN_* counts of injected golden errors are the reads that found them.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Rebuilt grid and err of every NumPy vector, in each mode of each ANOMALY_MODE
       field, for the three encoder settings and the full-scale decoder words
     - ``top-dec_vectors``
     - ``anomaly_outcome.outcome.distance_neither``,
       ``anomaly_outcome.outcome.distance_distance_only``,
       ``anomaly_outcome.outcome.distance_recon_only``,
       ``anomaly_outcome.outcome.distance_both``,
       ``anomaly_outcome.outcome.reconstruction_neither``,
       ``anomaly_outcome.outcome.reconstruction_distance_only``,
       ``anomaly_outcome.outcome.reconstruction_recon_only``,
       ``anomaly_outcome.outcome.reconstruction_both``,
       ``anomaly_outcome.outcome.either_neither``,
       ``anomaly_outcome.outcome.either_distance_only``,
       ``anomaly_outcome.outcome.either_recon_only``,
       ``anomaly_outcome.outcome.either_both``,
       ``anomaly_outcome.outcome.both_neither``,
       ``anomaly_outcome.outcome.both_distance_only``,
       ``anomaly_outcome.outcome.both_recon_only``, ``anomaly_outcome.outcome.both_both``
   * - RTHR and THR one below and equal to the err and score of chosen frames, both
       bits of each
     - ``top-dec_vectors``
     - ``register_write.name.anomaly_mode``
   * - h' and x' at 0 and 255, the largest err (4,161,600) with x' at 0 against
       activations at 255 and the reverse
     - ``top-dec_full_scale``, ``top-dec_vectors``
     - ``decoder_values.hidden_at_zero.set``, ``decoder_values.hidden_at_max.set``,
       ``decoder_values.recon_at_zero.set``, ``decoder_values.recon_at_max.set``,
       ``decoder_values.err_at_max.set``
   * - Trigger word 0 at 32 cycles in reconstruction, either and both mode over more than
       5,000 slots, every frame and every rebuilt grid equal to the model
     - ``top-dec_latency``
     - ``cov_run_decoder_enabled``
   * - Decoder loads and readback at 4,096 to 6,348, loads refused in the run state,
       between the stores and above 6,348, PARAM_ADDR at the ends of both ranges and its
       wrap in a readback stream, decoder settings refused in the run state
     - ``top-dec_loads``
     - ``refused_write.reason.load_out_of_range``,
       ``refused_write.reason.load_above_decoder``,
       ``refused_write.reason.decoder_load_in_run``,
       ``refused_write.reason.decoder_setting_in_run``,
       ``register_write.name.dec_dense_shift``, ``register_write.name.dec_conv_shift``,
       ``register_read.name.anomaly_mode``, ``register_read.name.dec_dense_shift``,
       ``register_read.name.dec_conv_shift``, ``register_read.name.dec_bad_addr``,
       ``register_read.name.sticky2``
   * - Every word of both stores loaded and read back over I2C at 1 Mbit/s, in four parts
       per store, frames and rebuilt grids after the loads equal to the model
     - ``top-full_load_enc0`` to ``top-full_load_enc3``, ``top-full_load_dec0`` to
       ``top-full_load_dec3``
     - ``register_write.name.param_data``, ``register_read.name.param_data``
   * - Decoder disabled with a random golden copy, half of it uncorrectable: no decoder
       SRAM request, only the encoder's injected faults in the counters, flags and BAD_ADDR,
       DEC_* and DEC_BAD_ADDR at 0
     - ``top-dec_enable``
     - ``cov_run_decoder_disabled``, ``status_read.dec_enabled.clear``
   * - Enabling the decoder: the run request waits for DEC_SWEPT, at least 2,253 and at
       most 2,560 cycles after the ANOMALY_MODE write, and the decoder store's counts and
       DEC_BAD_ADDR follow its reads until it is disabled again
     - ``top-dec_enable``
     - ``cov_enter_run_waited_for_dec_swept``, ``status_read.dec_enabled.set``,
       ``status_read.dec_swept.set``
   * - A pending run request whose last condition (a store busy, DEC_SWEPT, a store
       restoring) clears one cycle before, at or after the take of a load, or while the
       load waits on the port: the run state begins only once the store has the load
     - ``unit-slowctrl``
     - none
   * - Single and double golden errors of both stores read in the same cycle, each store
       counting and logging its own
     - ``top-dec_stores_same_cycle``
     - ``cov_golden_corrected_both_stores``, ``cov_golden_uncorrectable_both_stores``,
       ``register_write.name.sticky2``

Layer shape
-----------

The shape tests bring the block up with ``bring_up_shape``, which loads both stores with
random values in the words that the shape reads and 0 in every other word, as the load
procedure requires. Frames, rebuilt grids, counters and flags are compared with the
models, which take SHAPE from the register model. The field values in the run state are
sampled from the vote of the register file's settings copies, and the stride-1 selects
from the stride bit of each filter unit's ``u_shape`` copy.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - SHAPE and VERSION after reset, legal shapes read back with bits 15:11 at 0,
       stride 1 with three to eight filters refused in the configuration state (SHAPE
       kept, REFUSED_WRITES once, REFUSED and SHAPE_REFUSED, each cleared by writing 1),
       every SHAPE write in the run state refused with REFUSED alone
     - ``unit-model``, ``top-shape_refused``
     - ``refused_write.reason.shape_filters``, ``refused_write.reason.shape_in_run``,
       ``register_write.name.shape``, ``register_read.name.shape``,
       ``cov_shape_refused``
   * - Trigger word 0 at 32 cycles and no frame lost over 2,000 slots in each of six
       shapes (the reset shape, stride 1 with two filters and 16 latents, stride 1 with
       one filter, stride 2 with four filters and eight latents, one latent, and four
       decoder filters at stride 1 with the decoder enabled), with short runs that bring
       every field value into the run state
     - ``top-shape_latency``
     - ``shape_run.stride.one``, ``shape_run.stride.two``,
       ``shape_run.filters_stride2.field[0..7]``,
       ``shape_run.filters_stride1.field[0..1]``, ``shape_run.latents.field[0..15]``,
       ``shape_run.dec_filters.field[0..7]``
   * - Stride-1 convolution in filter units 0 to 5, every output of step 0 forced to 0
     - ``top-shape_vectors``, ``top-shape_latency``, ``top-shape_change``
     - ``cov_conv_unit0_stride1``, ``cov_conv_unit1_stride1``,
       ``cov_conv_unit2_stride1``, ``cov_conv_unit3_stride1``,
       ``cov_conv_unit4_stride1``, ``cov_conv_unit5_stride1``,
       ``cov_conv_step0_stride1``
   * - Trigger frames, rebuilt grids and err equal to NumPy in four shapes: stride 1 with
       two filters and 16 latents, stride 1 with one filter, stride 2 with four filters
       and eight latents, and one latent
     - ``top-shape_vectors``
     - ``shape_run.stride.one``
   * - Shape changed between two runs under traffic: slots in flight in the
       configuration state suspect, every frame and rebuilt grid equal to the model,
       frames in order at 32 cycles
     - ``top-shape_change``
     - ``shape_run.stride.two``
   * - Reduced shape loaded with 0 in every unread word of both stores: over 20,000
       cycles GOLDEN_*, DEC_GOLDEN_*, PARITY_HITS, DEC_PARITY_HITS, BAD_ADDR and
       DEC_BAD_ADDR show the injected golden and working-word faults only
     - ``top-shape_zero_load``
     - ``cov_run_decoder_enabled``
   * - Upset of a word that the shape does not read: no flag, no parity hit, repaired
       by the sweep within one round
     - ``top-shape_unread_upset``
     - none
   * - Upset of a filter-0 or filter-1 word at stride 1, read by units 1 to 5: every
       frame that read it suspect, parity hit and priority scrub at its own address
     - ``top-shape_stride1_upset``
     - ``trigger_frame.suspect.set``
   * - One copy of each ``u_shape`` setting copy upset under traffic: outvoted, frames
       unchanged, TMR_CORRECTED once per flip
     - ``top-shape_copy_upset``
     - none

Dead-channel mask
-----------------

The mask tests write DEAD_MASK in the configuration state before the run request, and
the models take it from the register model. The NumPy vector sets name their mask in
their settings files. The mask cover points are sampled in the run state while frames
arrive, from the vote of the register file's settings copies. They record the number n
of live neighbors of each masked channel, its row and grid edge, a masked channel of
row 1, 3 or 5 with a live lower neighbor, which arrives in the next word, and a masked
channel of row 2, 4 or 6 with a live upper neighbor, which arrived in the previous word.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Replacement (2S + n) div (2n), and 0 for n = 0, against the shift and multiply
       forms of the mask stage for every n from 0 to 4 and every S
     - ``unit-mask``
     - none, the test is exhaustive
   * - Capture with a mask: replaced activations, raw values of masked channels kept,
       masked energies left out of E
     - ``unit-capture``
     - none
   * - DEAD_MASK0 to DEAD_MASK7 at 0 after reset and VERSION 0x06, each register written
       and read back alone and in one transfer, every write in the run state refused
       (register kept, REFUSED_WRITES once per byte, REFUSED alone), slots in flight
       during a write in the configuration state suspect
     - ``top-mask_refused``
     - ``register_write.name.dead_mask``, ``register_read.name.dead_mask``,
       ``refused_write.reason.dead_mask_in_run``
   * - Trigger frames, rebuilt grids, energy sum and err equal to NumPy in the reset
       shape and at stride 1 with two filters, with masked corners, edges, channels of
       rows 1, 3 and 5 and of rows 2, 4 and 6, two adjacent channels, a channel with
       every neighbor masked, a whole row and eight random channels
     - ``top-mask_vectors``
     - ``cov_mask_live_neighbors0``, ``cov_mask_live_neighbors1``,
       ``cov_mask_live_neighbors2``, ``cov_mask_live_neighbors3``,
       ``cov_mask_live_neighbors4``, ``cov_mask_row0``, ``cov_mask_row1``,
       ``cov_mask_row2``, ``cov_mask_row3``, ``cov_mask_row4``, ``cov_mask_row5``,
       ``cov_mask_row6``, ``cov_mask_row7``, ``cov_mask_top_edge``,
       ``cov_mask_bottom_edge``, ``cov_mask_left_edge``, ``cov_mask_right_edge``,
       ``cov_mask_lower_in_next_word``, ``cov_mask_upper_in_previous_word``
   * - Showers with the digitizer's dead and saturated channels masked, against the
       model, a masked saturated channel absent from the energy sum
     - ``top-mask_shower``
     - ``trigger_frame.energy_saturated.set``
   * - Latents within 1 LSB of the floating-point network with a mask in use, reported on
       a line of its own, at least 99%
     - ``accuracy``
     - none, the figure is the check
   * - Trigger word 0 at 32 cycles and no frame lost over 2,000 slots with each of five
       masks, three in the reset shape and two at stride 1 with two filters, the decoder
       enabled, every frame and rebuilt grid equal to the model, and short runs with every
       channel masked and with the mask cleared
     - ``top-mask_latency``
     - ``cov_mask_live_neighbors0``, ``cov_mask_live_neighbors1``,
       ``cov_mask_live_neighbors2``, ``cov_mask_live_neighbors3``,
       ``cov_mask_live_neighbors4``, ``cov_mask_row0``, ``cov_mask_row1``,
       ``cov_mask_row2``, ``cov_mask_row3``, ``cov_mask_row4``, ``cov_mask_row5``,
       ``cov_mask_row6``, ``cov_mask_row7``, ``cov_mask_top_edge``,
       ``cov_mask_bottom_edge``, ``cov_mask_left_edge``, ``cov_mask_right_edge``,
       ``cov_mask_lower_in_next_word``, ``cov_mask_upper_in_previous_word``
   * - One copy of the mask stage's DEAD_MASK upset under traffic, bits of masked and of
       live channels in every phase: outvoted, every frame and record equal to the model
       without suspect, TMR_CORRECTED once per flip
     - ``top-mask_copy_upset``
     - none
   * - A data or parity bit of the input, energy, activation, raw delay and raw registers
       of a lane and of the mask stage's hold and output registers upset while it holds
       word 0, 1 or 3 of a slot, and of the activation register while it holds the next
       slot's word 0: exactly the owning slot suspect and, when read out, raw suspect,
       one PARITY_HITS per flip, frames and records of the neighboring slots clean
     - ``top-mask_parity_upset``
     - ``trigger_frame.suspect.set``, ``record.raw_suspect.set``
   * - Random upsets with a mask in use, in the reset shape and at stride 1, judged
       against the model
     - ``make campaign-long`` (seeds in ``CAMPAIGN_MASK_SEEDS``)
     - none

Latent width and half link
--------------------------

The format tests write LATENT_BITS and LINK_HALF with the rest of SHAPE in the
configuration state, and every change of LINK_HALF is followed by a link reset, as the
set-up of a half-link module requires. The trigger receiver takes a frame as a
half-link frame when bits 31:16 of its word 0 are 0, checks its CRC-8 in that width and
follows the training payloads with its own PRBS-7 sequence. The environment compares
every frame with the chain model in the width in which it was received.

The frame cover points are sampled from the frames with a good CRC-8, with the latent
width and latent count that the model gives the slot. The width and saturation points
take data frames only, and they leave out a slot whose format was open across a SHAPE
write. A latent counts as saturated at 2^(W-1) - 1 and at -2^(W-1) of its own width W.
A SHAPE write refused in the configuration state samples each of its causes, although
the block counts it once. The full link's 96-bit field holds 16 latents of 6 bits, so
only the half link's field can be exceeded and the full link has no such point.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Latents saturated to the signed W-bit range for every W from 6 to 2, at both
       ends and one past them, by the accumulator's extremes and by the bias alone,
       with the rounding onto each bound and past it
     - ``unit-dense``
     - none
   * - Framer in every width on both links, at the most latents and below, in range
       and saturated, with a training in each format, the half-link training restarted
       in alignment and PRBS frames, format changes next to the request cycle in both
       directions, each bit of each format copy upset in a request cycle, and random
       formats, link resets and upsets
     - ``unit-framer``
     - none
   * - SHAPE at the edge of each latent field, one latent more refused, LATENT_BITS 5
       to 7 on both links, 0xFC1B, two causes in one value and 200 random values
       against the register model, each refusal counted once with REFUSED and
       SHAPE_REFUSED
     - ``unit-slowctrl``
     - none
   * - VERSION 0x06 and SHAPE 0x07FF after reset, the widest half-link format of each W
       read back, more latents than the half link's field holds at each W, LATENT_BITS 5 to 7 on
       both links, 0xFC1B and 0x7FFF refused (SHAPE kept, REFUSED_WRITES once, REFUSED
       and SHAPE_REFUSED, each cleared by writing 1), every W on the full link taken,
       two causes in one value counted once, bit 15 ignored, and legal and illegal
       values refused in the run state with REFUSED alone. Counters, flags and at least
       500 frames of each link are compared with the models.
     - ``top-format_refused``
     - ``refused_write.reason.shape_half_field``,
       ``refused_write.reason.shape_latent_bits_5``,
       ``refused_write.reason.shape_latent_bits_6``,
       ``refused_write.reason.shape_latent_bits_7``, ``refused_write.reason.shape_filters``,
       ``refused_write.reason.shape_in_run``, ``cov_shape_refused``,
       ``trigger_frame.full_link.width_2``, ``trigger_frame.full_link.width_3``,
       ``trigger_frame.full_link.width_5``,
       ``trigger_frame.full_link_latent_max.width_2``,
       ``trigger_frame.full_link_latent_max.width_3``,
       ``trigger_frame.full_link_latent_max.width_5``,
       ``trigger_frame.full_link_latent_min.width_2``,
       ``trigger_frame.full_link_latent_min.width_3``,
       ``trigger_frame.full_link_latent_min.width_5``
   * - 0xFC1B, a stride-2 value with bits 15:11 all set that the earlier map took, refused
       for its LATENT_BITS of 7 with SHAPE_REFUSED, under random traffic on the full
       link with 6-bit latents
     - ``top-shape_refused``
     - ``refused_write.reason.shape_latent_bits_7``, ``trigger_frame.full_link.width_6``,
       ``trigger_frame.full_link_latent_max.width_6``,
       ``trigger_frame.full_link_latent_min.width_6``
   * - Link words, latents, anomaly bits, energy sum, rebuilt grid and err of every
       vector equal to NumPy in seven formats (the reset format, 16 latents of 4 bits
       on the full link, and on the half link 16 of 2 bits, 5 of 6 bits at stride 1
       with a mask, 8 of 4 bits, 10 of 3 bits and 6 of 5 bits), each set after a hard
       reset with SHAPE read back, and the model's results equal to NumPy
     - ``top-format_vectors``
     - ``trigger_frame.half_link.width_2``, ``trigger_frame.half_link.width_3``,
       ``trigger_frame.half_link.width_4``, ``trigger_frame.half_link.width_5``,
       ``trigger_frame.half_link.width_6``, ``trigger_frame.full_link.width_4``,
       ``trigger_frame.half_link_latent_max.width_2``,
       ``trigger_frame.half_link_latent_max.width_3``,
       ``trigger_frame.half_link_latent_max.width_4``,
       ``trigger_frame.half_link_latent_max.width_5``,
       ``trigger_frame.half_link_latent_max.width_6``,
       ``trigger_frame.half_link_latent_min.width_2``,
       ``trigger_frame.half_link_latent_min.width_3``,
       ``trigger_frame.half_link_latent_min.width_4``,
       ``trigger_frame.half_link_latent_min.width_5``,
       ``trigger_frame.half_link_latent_min.width_6``,
       ``trigger_frame.full_link_latent_max.width_4``,
       ``trigger_frame.full_link_latent_min.width_4``
   * - Latents of the accuracy frames on the half link, 16 latents of 2 bits and 8 of 4
       bits, each equal to the NumPy integer encoder and at least 99% within 1 LSB of
       a float encoder clamped to the W-bit range, on lines of their own
     - ``accuracy``
     - none, the figure is the check
   * - Over 2,000 slots in each of three half-link formats (16 latents of 2 bits, 5 of 6
       bits, and 8 of 4 bits at stride 1): every frame in cycles 32 to 35 of its slot,
       on the half link with bits 31:16 at 0, in the format that SHAPE held in cycle
       29, not suspect, 0 above the latents in use, the training after each link reset
       as specified, and every frame and rebuilt grid equal to the model
     - ``top-half_latency``
     - ``trigger_frame.half_link.width_2``, ``trigger_frame.half_link.width_6``,
       ``trigger_frame.half_link.width_4``, ``trigger_frame.half_link_kind.alignment``,
       ``trigger_frame.half_link_kind.prbs``
   * - Half-link training restarted in a PRBS frame, in an alignment frame and in the
       last PRBS frame, PRBS frames only and alignment frames only: each frame's type,
       tag and payload (32'hBCBC_BCBC and the PRBS-7 sequence in 32-bit steps) against
       the link resets, LINK_RESETS and TRAINING_FRAMES
     - ``top-half_training``
     - ``trigger_frame.half_link_kind.alignment``, ``trigger_frame.half_link_kind.prbs``
   * - Five runs that change the link in turn (the reset format, 6 latents of 5 bits on
       the half link, 16 of 4 bits on the full link, 16 of 2 bits on the half link and
       the reset format again), each change made in the configuration state and
       followed by a link reset: every frame decodes in exactly one width, the one that
       SHAPE held in cycle 29, data frames in flight in the configuration state or
       across a change are suspect, and each training and run is clean and equal to
       the model
     - ``top-link_change``
     - ``trigger_frame.half_link.width_5``, ``trigger_frame.full_link.width_4``,
       ``trigger_frame.half_link.width_2``, ``trigger_frame.full_link.width_6``,
       ``trigger_frame.half_link_kind.alignment``, ``trigger_frame.half_link_kind.prbs``
   * - Set-up of a half-link module after a hard reset (review finding F2): SHAPE back at
       0x07FF, full-link frames that a 16-bit receiver never takes for training frames,
       frames during the SHAPE write in the width of their cycle 29, and every frame
       from the first training frame on decoded on the half link
     - ``top-half_setup``
     - ``trigger_frame.half_link.width_4``, ``trigger_frame.half_link_kind.alignment``
   * - SHAPE values of the earlier register map (review finding F1): seven values and the
       four earlier NumPy sets, each after a hard reset, read back and run on the full
       link in the reset format, and SHAPE at 0x07FF after a hard reset on the half
       link
     - ``top-format_compat``
     - ``trigger_frame.full_link.width_6``
   * - Upsets of the new fields under traffic in three formats (16 latents of 2 bits and
       8 of 4 bits on the half link, 16 of 3 bits on the full link): every bit of every
       copy of the framer's format, LATENT_BITS in every copy of the 16 latents' shape
       copies and SHAPE bits 14:11 in every copy of the register file, 240 single flips
       per format at every slot phase. Every frame and record equal to the model, none
       suspect, TMR_CORRECTED up by one per flip and every other counter as the model,
       SHAPE read back unchanged
     - ``top-format_copy_upset``
     - none
   * - Parity upsets of each latent register on the half link, a data bit and the
       parity bit of every latent in cycle 13 of a slot, with 16 latents of 2 bits and
       the decoder on and with 8 latents of 4 bits and the decoder off: the owning slot's
       half-link frame suspect with only its latent and anomaly bits apart from the
       model, every other frame clean, PARITY_HITS and SUSPECT_FRAMES one per flip
     - ``top-half_parity_upset``
     - none

Best-choice payload
-------------------

The best-choice tests write TRIG_PAYLOAD in the configuration state with the other
settings, and the models take it from the register model. The trigger receiver decodes
the list of every data frame sent while TRIG_PAYLOAD is 1 and checks that its entries
follow the key and that an entry of code 0 is 16 zero bits. Crafted frames, with sample 0
on most channels and chosen energies on a few, are placed on every fourth slot of the
latency test. Their lists are also compared with a list computed in
the test from the capture formula, apart from the chain model. Zero suppression is
lowered below 8 in these tests, so that an energy below 64 can reach the list.

The list cover points are sampled in ``bz_tb_cover`` from the frames at the port. A frame
counts when it is a clean data frame and the run state, TRIG_PAYLOAD 1 and LINK_HALF have
been held for 48 cycles. An entry is filled when its code is not 0 and zero when all its
16 bits are 0. A tie is two neighbouring entries of one code, with the two channels in
one front-end word (channels 16q to 16q + 15) or in two. The exponent points take bits
9:6 of the code of every filled entry.

The chain model computes the code of each channel's energy after zero suppression, with
0 for a masked channel, and builds the list by taking the best remaining key six times.
It selects the payload by TRIG_PAYLOAD of cycle 17 of the slot and packs the field by
that of cycle 29, with the super cells (2) packed as the list (1), so that a frame in
flight across a change carries the latent vector unchanged or the list or the
super-cell field packed W bits apart. The NumPy sets ``best_full`` and
``best_half`` of ``scripts/gen_cases.py`` give the list by sorting all 64 keys of each
frame.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - The energy code of every 16-bit energy against its definition, the first and last
       energy of each exponent, and 0, 63, 64, 127, 128 and 65,535 (code 703). The model's
       list against a reference that sorts all 64 keys, on 500 drawn code sets with many
       ties, ties within and across front-end words, no energy, every channel at 703, and
       channels 0 to 5 at 128 with channel 6 at 129 (channels 0 to 5 sent). A capture with
       zero suppression, a masked channel and a saturated one, both links, and a payload
       change between cycles 17 and 29 of a slot in each direction
     - ``unit-model``
     - none
   * - The NumPy sets ``best_full`` (full link, six channels masked) and ``best_half``
       (half link, seven masked), 96 vectors each: frames that zero suppression leaves
       with no channel or fewer channels than the list holds, channels at 65,535, eight
       channels in one code bin whose untruncated energies rise with the channel number
       (the lowest channels sent), and a masked channel above them. Every link word
       equal to NumPy with the slot's tag and the set's anomaly bits, the model's list
       and energy sum equal to NumPy, every list decoded by the receiver, and no parity
       hit, golden error, refused write or suspect frame
     - ``top-best_vectors``
     - ``cov_best_full_link``, ``cov_best_half_link``
   * - Over 2,000 slots in the list on the full link and then on the half link, set up
       with SHAPE in the configuration state and a link reset: every frame in cycles 32
       to 35 of its slot, none lost, clean and equal to the model, the training as
       specified, and every crafted list equal to the list of the specification
     - ``top-best_latency``
     - ``cov_best_full_link``, ``cov_best_half_link``,
       ``cov_best_full_entry0_filled``, ``cov_best_full_entry1_filled``,
       ``cov_best_full_entry2_filled``, ``cov_best_full_entry3_filled``,
       ``cov_best_full_entry4_filled``, ``cov_best_full_entry5_filled``,
       ``cov_best_full_entry0_zero``, ``cov_best_full_entry1_zero``,
       ``cov_best_full_entry2_zero``, ``cov_best_full_entry3_zero``,
       ``cov_best_full_entry4_zero``, ``cov_best_full_entry5_zero``,
       ``cov_best_half_entry0_filled``, ``cov_best_half_entry1_filled``,
       ``cov_best_half_entry0_zero``, ``cov_best_half_entry1_zero``,
       ``cov_best_tie_within_word``, ``cov_best_tie_across_words``,
       ``cov_best_exponent0``, ``cov_best_exponent1``, ``cov_best_exponent2``,
       ``cov_best_exponent3``, ``cov_best_exponent4``, ``cov_best_exponent5``,
       ``cov_best_exponent6``, ``cov_best_exponent7``, ``cov_best_exponent8``,
       ``cov_best_exponent9``, ``cov_best_exponent10``
   * - Parity upsets of the seven ``bz_par_reg`` registers of ``u_encoder.u_best``, each
       once on a data bit and once on a parity bit, in a cycle drawn from those in which
       the design's cycle table has it hold a slot's codes or list: with the list, exactly
       that slot suspect, PARITY_HITS one per flip and EXCLUDED of the histogram equal to
       the number of flips; with the latents, no frame suspect, PARITY_HITS and EXCLUDED
       at 0
     - ``top-best_parity_upset``
     - none
   * - Random upsets in the list with the checks of ``top-campaign``, seeds 102 and 104
       of ``make campaign-long`` (``CAMPAIGN_BEST_SEEDS``, plusarg ``+CAMPAIGN_BEST``)
     - ``campaign-long``
     - none

Super-cell payload
------------------

The super-cell tests set TRIG_PAYLOAD 2 like the list, and the chain model forms the
cells from the same energies. They draw the gain of one channel of each cell (position
5) as 16, so that its energy is its sample less the pedestal, and set zero suppression
below 4 and at 0 on that channel. Crafted frames give every cell its highest energy at
each position in turn, a tie of the highest energy within one front-end word of the cell
or across its two words, sums in the range of every code exponent (a coarse fill of the
other channels made exact by the fine channel), no energy, and full scale. Their fields
are also compared with cells and codes computed in the test from the capture formula,
apart from the chain model, and the cells of every clean full-link frame are checked
against its energy sum, min((S0 + S1 + S2 + S3) >> ESUM_SHIFT, 1023).

The super-cell cover points are sampled in ``bz_tb_cover``. The link, peak and exponent
points take the frames at the port that count as for the list, with TRIG_PAYLOAD 2 held
for 48 cycles. A peak point counts the peak of any cell of a full-link frame, and an
exponent point bits 7:3 of any code of a half-link frame, exponent 0 only for a code of
1 to 7. The tie points take the energies that capture hands to both units, masked
lanes at 0, while the super cells have been held for 48 cycles: the highest energy of a
cell, above 0, on two channels of one word or on one channel of each of its two words.
``cov_payload_refused_value3`` is a TRIG_PAYLOAD write with bits 1:0 at 3 in the
configuration state followed by ``refused_write``.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Over 2,000 slots in the super cells on the full link at the reset value of
       ESUM_SHIFT and then on the half link, set up with SHAPE in the configuration state
       and a link reset, crafted frames on every fourth slot: every frame in cycles 32 to
       35 of its slot, none lost, clean and equal to the model, the training as
       specified, every crafted field equal to the cells or codes of the specification,
       and every full-link frame's cells adding up to its energy sum. A write of 3 in the
       configuration state between the two links is refused and counted in
       REFUSED_WRITES
     - ``top-super_latency``
     - ``cov_payload_refused_value3``, ``cov_super_full_link``, ``cov_super_half_link``,
       ``cov_super_peak0``, ``cov_super_peak1``, ``cov_super_peak2``,
       ``cov_super_peak3``, ``cov_super_peak4``, ``cov_super_peak5``,
       ``cov_super_peak6``, ``cov_super_peak7``, ``cov_super_peak8``,
       ``cov_super_peak9``, ``cov_super_peak10``, ``cov_super_peak11``,
       ``cov_super_peak12``, ``cov_super_peak13``, ``cov_super_peak14``,
       ``cov_super_peak15``,
       ``cov_super_tie_within_word``, ``cov_super_tie_across_words``,
       ``cov_super_exponent0``, ``cov_super_exponent1``, ``cov_super_exponent2``,
       ``cov_super_exponent3``, ``cov_super_exponent4``, ``cov_super_exponent5``,
       ``cov_super_exponent6``, ``cov_super_exponent7``, ``cov_super_exponent8``,
       ``cov_super_exponent9``, ``cov_super_exponent10``, ``cov_super_exponent11``,
       ``cov_super_exponent12``, ``cov_super_exponent13``, ``cov_super_exponent14``,
       ``cov_super_exponent15``, ``cov_super_exponent16``, ``cov_super_exponent17``
   * - Nine runs of 150 slots under traffic at ESUM_SHIFT 0 that change the payload
       between runs, each change made in the configuration state: the latents, the list,
       the super cells, the latents, the super cells, the list and the latents on the
       full link, which makes every change between two payloads, then the super cells and
       the list on the half link. Every data frame in flight in the configuration state
       suspect, every other frame clean and equal to the model, crafted fields equal to
       the list or the cells of the specification, and the cells of the full link adding
       up to the energy sum
     - ``top-payload_change``
     - ``cov_best_full_link``, ``cov_best_half_link``, ``cov_super_full_link``,
       ``cov_super_half_link``
   * - VERSION 0x09 and TRIG_PAYLOAD 0 after reset. In the configuration state 0xFE taken
       as 2, and 0x03 and 0xFF refused. In the run state with the super cells writes of 2,
       3, 0 and 1 refused, and with the list and with the latents a write of 2 refused.
       Each refused write counted once in REFUSED_WRITES, the value kept and REFUSED set
       until cleared, with no suspect frame in the run state and every frame equal to the
       model across them
     - ``top-payload_refused``
     - ``cov_payload_refused_value3``, ``cov_super_full_link``, ``cov_best_full_link``
   * - Upsets of every copy of TRIG_PAYLOAD and of LINK_HALF of ``u_encoder.u_super``
       under traffic, with the super cells on the full and on the half link and with the
       list on the half link: the register file's ``u_cfg`` copies, ``u_encoder.u_payload``,
       bits 5:4 of ``u_framer.u_format`` and the unit's own ``u_link_half``, each copy
       twice in every phase of the slot, bit 0 of TRIG_PAYLOAD in the first round and bit
       1 in the second. Every frame and record equal to the model, none suspect, TMR_CORRECTED up by one
       per flip and every other counter as the model, TRIG_PAYLOAD read back unchanged
     - ``top-payload_copy_upset``
     - ``cov_super_full_link``, ``cov_super_half_link``, ``cov_best_half_link``
   * - Parity upsets of every ``bz_par_reg`` register of ``u_encoder.u_super``, each once
       on a data bit and once on a parity bit, in a cycle drawn from those in which the
       design's cycle table has it hold a slot's energies, half cells, cells or field up
       to the cycle that reads them: with the super cells on the full link, exactly that
       slot suspect, PARITY_HITS one per flip and EXCLUDED of the histogram equal to the
       number of flips; with the list on the half link and with the latents on the full
       link, no frame suspect, PARITY_HITS and EXCLUDED at 0
     - ``top-super_parity_upset``
     - none
   * - The same seeded frames and commands after a hard reset with the latents, the list
       and the super cells: tag, anomaly bits, energy sums, suspect and throttle bits of
       every slot, every readout word, HIST_SEQ and the latched values, and both
       histogram banks copied with their check bits in the same cycle after the snapshot,
       equal across the three payloads. Each run equal to the model, and in the
       super-cell run the 32 bins and EXCLUDED of the frozen bank, read over I2C as a host
       reads the bank, equal to the model, with the bank frozen by a snapshot at slot s
       holding one count for each of slots 0 to s - 8
     - ``top-payload_compare``
     - ``cov_best_full_link``, ``cov_super_full_link``
   * - Random upsets in the super cells with the checks of ``top-campaign``, plusarg
       ``+CAMPAIGN_SUPER``
     - ``top-campaign``
     - none

Best-choice unit
----------------

``unit-best`` drives ``bz_best_choice`` at full rate, a word in every cycle and
``take_i`` in every fourth cycle, 16 cycles after the energy cycle of each word 3. Every
list taken is compared with a reference in the testbench, which codes each energy from
the definition in the interface specification, takes a masked channel as energy 0 and
picks the highest remaining key six times. A take is checked when its slot and the two
slots after it arrived without a gap since the last reset, because the hold chain moves
only with a final list. In every cycle ``parity_hit_o`` and ``mismatch_o`` must be low
unless an upset of the testbench is due in that cycle. The run takes about 2,650 slots
and a few seconds once built.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Feature
     - Test
   * - The reference code at 0, 63, 64, 127, 128, 129 and 65,535 (703), never decreasing,
       and each code standing for the lowest energy of its bin, over every 16-bit energy
     - ``unit-best``
   * - Lists of frames with uniform energies, energies of every exponent 0 to 10, three
       code bins, up to eight channels above 0, all channels equal, one channel, energies
       rising and falling with the channel number, the top code shared by lane 15 of one
       word and lane 0 of the next (the higher channel with the higher untruncated energy)
       and by two lanes of one word, seven to twelve channels in one code bin with energies
       rising with the channel number, every channel at 65,535, and no energy. Each
       pattern runs without and with masked channels (15% of the channels, and the highest
       channel in half the frames), and one run masks every channel. Channels 0 to 5 at
       128 with channel 6 at 129 give channels 0 to 5. At least 2,000 lists are checked,
       with every exponent in an entry, ties within a word, across words and at a word
       boundary, and lists empty and full
     - ``unit-best``
   * - Parity upsets, six of a data bit and six of the parity bit in each of
       ``u_code_reg``, ``u_select.u_quad_reg``, ``u_select.u_word_reg``,
       ``u_select.u_list_reg`` and ``g_hold[i].u_hold_reg`` (half of the hold-entry data
       upsets on the error flag, bit 96), each at a random cycle in which the register
       holds a later slot. ``parity_hit_o`` is high in the upset cycle, or in cycle
       10 + 4i of the held slot for ``g_hold[i]``, and in no other cycle.
       ``list_error_o`` is set at the take of that slot and clear at every other take,
       and every other list equals the reference
     - ``unit-best``
   * - Upsets of one bit of one copy of ``u_code_ctl``, ``u_select.u_quad_ctl``,
       ``u_select.u_word_ctl``, ``u_select.u_list_ctl`` and ``u_hold_ctl``, at most one
       in two cycles: ``mismatch_o`` high in exactly the upset cycle and every list equal
       to the reference
     - ``unit-best``
   * - Gaps of 1 to 9 cycles without a word, so that slots are cut and the next word can
       be any of the four, and six hard resets of 1 to 4 cycles at random points of the
       slot, after which the grid restarts at a random offset: every later list checked
       equals the reference
     - ``unit-best``

``formal-best`` proves ``bz_best_select`` with SymbiYosys. The harness drives a word in
every cycle in quarter order from any first quarter, with free codes on all 16 lanes
and a free ``error_i``, and keeps the codes of the last six cycles. Every register of the
select starts free. Each running list is checked from the cycle in which its slot's
word 0 came after power-up. With the slot's later words taken as code 0, entry k of a
code above 0 must be a key of the slot, and every key of the slot that exceeds it must
be one of entries 0 to k-1, so exactly k keys exceed it. An entry of code 0 must come
after every key of a code above 0, and its channel is free. The keys of the entries
above code 0 must fall strictly from entry 0 on. ``valid_o``, ``quarter_o`` three cycles
after its word, ``error_o`` as the OR of ``error_i`` over the slot's words so far, and
``parity_hit_o`` and ``mismatch_o`` low are checked as well.

``formal-best_merge`` proves ``bz_best_merge`` on its own, a combinational proof at the
full 10-bit code, for each set of list lengths that the select uses: 1 and 1 entries
into 2, 2 and 2 into 4, 4 and 4 into 6, and 6 and 6 into 6. Both lists are free but for
two assumptions. Each list is in key order with its entries of code 0 last, of any
channel, and every channel of an entry above code 0 in the second list lies above every
such channel in the first. The checker ranks the union of both lists by key itself.
Place k must hold the entry above code 0 that exactly k such entries of the union exceed,
while the union has one, and an entry of code 0 after that. No value may occur more
often at the output than in the union, so no entry is doubled or made up. When both
lists are in strict key order over all their entries and every channel of the second
lies above every channel of the first, place k must hold the entry of the union that
exactly k entries exceed. A copy of the merge with the tie rule reversed, so that the
second list's entry goes first at equal codes, fails the proof in 4 s.

==========  ==========  =====  ================  ========
Proof       Code width  Depth  Engine            Run time
==========  ==========  =====  ================  ========
best        1 bit       5      smtbmc yices,     23 s
                               k-induction
best_merge  10 bits     1      smtbmc bitwuzla,  22 s
                               k-induction
==========  ==========  =====  ================  ========

The code width is 1 bit, so the proof covers the order of channels within one code and
the restart of the list, but not the compare of two codes. At 2 bits the bounded proof
with ``abc bmc3`` to depth 7 passes in 129 s, which is too long for CI. That depth would
be complete, because every register but the harness's cycle count starts free, so the
states reachable at any cycle from 6 on are among those reachable at cycle 6, where every
assertion is active. At 2 to 4 bits, smtbmc with yices, bitwuzla or boolector did not
finish the check of the first list within two to five minutes, and ``abc pdr`` did not
finish within 90 s. The compare of two codes is proved for each merge on its own by
``formal-best_merge`` at the full 10 bits, and ``unit-best`` covers it in the whole
select.

Score histogram
---------------

The histogram tests read the frozen bank over I2C as a host does: HIST_SEQ and the 33
words in one transfer from 0x6F, then the latched values and HIST_SEQ in a second
transfer from 0x64. The values are kept only when both HIST_SEQ agree, and every kept
value is compared with the histogram model in ``dv/model``. The model takes the score
and err of each frame from the chain model and the suspect bit from the trigger link,
once the environment has compared the frame, and counts the frame in the bank active in
its cycle 30. The block takes a host command somewhere between the last bit of its data
byte and the end of the I2C transfer, so the model keeps every slot boundary of that
window as a candidate. The next read of HIST_SEQ and the latched values must match
exactly one outcome, and it is resolved before any word is compared. Each histogram test
prints the number of values it compared and fails when that is below the number it
planned.

The histogram cover points are sampled from values found equal to the model. Each word
read gives its SECDED outcome and, when it holds a count, its word. A whole bank gives
its setting, the causes that sent frames to EXCLUDED or nowhere and the outcomes of its
updates. A read of HIST_SEQ and the latched values equal to the model confirms every swap
up to it, so it gives the causes of each swap made since the previous such read, and of
the period it shows any snapshot command that met HIST_SNAPSHOT clear.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Bins, shifts and sources, exclusion causes, swaps with their causes and latched
       values, host commands within a take-over window, SECDED decoding of bank words
       with marks and saturation, and deposits against the update and swap cycles, in
       the model alone; HIST_SETUP, HIST_CTRL, the latched values, HIST_SEQ, the words,
       counters 22 to 24 and flags 18 to 20 in the register model
     - ``unit-model``
     - none
   * - Shower traffic with suspect frames from a stretch in the configuration state,
       score at shift 0 (every other frame in bin 31), five host and five snapshot swaps
       with the latched values read after each, a read across a snapshot swap
       discarded and read again, a host swap written during snapshot swaps in
       consecutive slots (one swap at its boundary), snapshot commands with
       HIST_SNAPSHOT clear (no swap), and the setting changes that swap with the latched
       setting
     - ``top-hist_swaps``
     - ``hist_swap.cause.snapshot``, ``hist_swap.cause.host``,
       ``hist_swap.cause.setting``, ``hist_swap.cause.two_in_one_slot``,
       ``hist_swap.cause.snapshot_ignored``, ``hist_exclusion.cause.suspect``,
       ``hist_setting.shift.zero``, ``register_write.name.hist_ctrl``,
       ``register_read.name.hist_seq``, ``register_read.name.hist_last_setup``,
       ``register_read.name.hist_last_crossing``, ``register_read.name.hist_last_period``
   * - A setting written before lock swaps at slot 0, a run started from the
       configuration state with no bin moved, HIST_SETUP refused in the run state
       without a swap and with bit 7 ignored, the score at shifts 14, 12, 16 and 23,
       and a write of the setting in force without a swap
     - ``top-hist_settings``
     - ``hist_counted.word.bin[0..31]``, ``hist_counted.word.excluded``,
       ``hist_setting.source.score``, ``hist_setting.shift.middle``,
       ``hist_setting.shift.high``, ``hist_read.outcome.clean``,
       ``hist_update.outcome.clean``, ``refused_write.reason.hist_setup_in_run``,
       ``register_write.name.hist_setup``, ``register_read.name.hist_setup``,
       ``register_read.name.hist_ctrl``, ``register_read.name.hist_bin``,
       ``register_read.name.hist_excluded``
   * - The reconstruction error selected with the decoder disabled (every frame in
       EXCLUDED), then with the decoder enabled at shifts 15, 13 and 23, and the score
       at shift 0 beside the decoder
     - ``top-hist_sources``
     - ``hist_setting.source.error``, ``hist_exclusion.cause.decoder_disabled``
   * - Hard reset in mid-traffic with counts in both banks, a read in the first cycle
       that the block takes inputs (HIST_SEQ 0, every word and latched value 0), and a
       swap requested before lock, taken at slot 0, which shows the active bank of the
       reset cleared with the reset setting and the numbers of slot 0
     - ``top-hist_reset``
     - ``counter_read.index.counter[22..24]``
   * - Single and double errors in bank words found by an update and by a host read,
       an upset of the update's codeword between the read and the write, a parity hit
       in each bin register, a marked bin and a marked EXCLUDED, and a count at
       16,777,215
     - ``top-hist_saturation``, ``top-hist_word_upset``, ``top-hist_update_upset``,
       ``top-hist_parity_upset``, ``top-hist_copy_upset``, ``top-campaign`` (the sum of
       the bins and EXCLUDED against the model's frames of the period, less one per
       counted uncorrectable word and bounded where a word reads with bit 31), and the
       model's side in ``unit-model``
     - ``hist_read.outcome.corrected``, ``hist_read.outcome.uncorrectable``,
       ``hist_read.outcome.marked``, ``hist_update.outcome.corrected``,
       ``hist_update.outcome.uncorrectable``, ``hist_update.outcome.marked``,
       ``hist_exclusion.cause.parity_hit``, ``hist_exclusion.cause.marked_bin``,
       ``hist_exclusion.cause.counted_nowhere``, ``hist_counted.saturated.set``

Resets and upsets
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - Hard reset in mid-traffic, record cut off, first input at edge E+2, I2C
       answered in the first cycle
     - ``unit-timing``, ``unit-framer``, ``unit-readout``, ``top-reset``
     - ``accept.target.before_lock``
   * - Weight store reset on a clock edge, golden SRAM never corrupted
     - ``unit-store``
     - none
   * - Hard reset falling before a working word's write edge, with the bank's select
       bits cleared at different times: the write completes and no other word changes
     - ``unit-common``
     - none
   * - Each reset synchronizer copy asserted alone
     - ``unit-common``, ``top-reset_sync_upset``
     - ``cov_reset_main_copy0_alone``, ``cov_reset_main_copy1_alone``,
       ``cov_reset_main_copy2_alone``, ``cov_reset_store_copy0_alone``,
       ``cov_reset_store_copy1_alone``, ``cov_reset_store_copy2_alone``
   * - One copy of a triplicated register upset, on a state transition too
     - ``unit-common``, ``formal-tmr``, ``top-upset``, ``top-tmr_transition``
     - ``cov_tmr_upset_before_state_change``, ``cov_tmr_upset_on_state_change``
   * - One copy of the weight store's write control upset while a write is held,
       outvoted and counted in TMR_CORRECTED
     - ``top-store_write_upset``
     - none
   * - A data or word-parity bit of the weight store's write data register upset while
       a write is held: PARITY_HITS, the word written as held, slot suspect at its first
       use and the word back within one round, after a hard reset, in the run state and
       on a load. The register's own parity bit counts in PARITY_HITS only.
     - ``top-store_write_upset``
     - ``trigger_frame.suspect.set``
   * - One copy of a parameter bank's word select upset, with and without a write to the
       bank, in capture, a convolution filter, a dense latent and the scorer
     - ``top-bank_select_upset``
     - none
   * - One copy of the encoder's slot phase upset before lock and in every phase under
       traffic, frames exact at 32 cycles
     - ``top-phase_upset``
     - none
   * - One copy of a trigger frame word upset, every bit of every copy, in each cycle of
       the frame including the one that moves the word into the output register:
       outvoted, every frame equal to the model with a good CRC-8, without suspect and at
       32 cycles, each flip counted once in TMR_CORRECTED
     - ``top-framer_word_upset``
     - ``framer_word_flip.link_offset.offset[0..3]``
   * - Command resets leave frames, buffer, readout and registers alone
     - ``top-counter_reset``, ``top-fast_commands``
     - ``crossing_reset.arrival.mid_frame``

Watchdog
--------

The watchdog tests inject from the testbench the faults that single upsets cannot
cause: two copies of a triplicated register held by force or moved, the present bit of
a slot cleared in two copies of the encoder's side-band, the front end moved to
another phase, or an I2C controller that stops SCL while the target pulls SDA. The
environment watches the scope reset lines of ``bz_top`` (``grid_rst_n``,
``store_rst_n``, ``dec_store_rst_n``, ``readout_rst_n``, ``buffer_read_rst_n`` and
``i2c_rst_n``). A recovery is a run of cycles in which the majority of a scope's lines
is low while the majority of the hard reset's is high. When one starts, the
environment tells the models, so every frame and record after it is compared as in
any other test. Every top-level test ends by reading SEFI_RECOVERIES and I2C_TIMEOUTS
against the number of recoveries it expects, which is 0 unless the test says otherwise,
so a false trip fails any test.

The watchdog tests check the cycle of each trip against its bound. They also check
that the scope's lines are low in exactly the cycles t+2 to t+5 with the counter event
in the first of them, that no other scope recovers, and the flags WD_FRAME to WD_I2C.
SCRUB is timed from the store's last round pulse (``ws_status.round`` and
``dec_ws_status.round``), I2C from the first cycle with ``sda_oe_o`` high, and
FRAME, LOCK and READOUT from the cycle in which the ports show the condition. A sweep
is stopped by holding two copies of its pointer (``u_sweep.u_pointer``), and the force
is released in the first reset cycle of the recovery, so that the recovery resets the
copies. A force held on through a recovery gives a repeated trip.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature
     - Tests
     - Cover points
   * - FRAME: two copies of the timing unit's phase moved by one, and two copies of a
       slot's present bit cleared in the side-band (its data frame sent idle), in the
       run state; grid recovery in the cycle the ports give, relock on the first word 0
       after the reset, training from slot 0, every data frame and record flagged until
       the later of a crossing-counter reset and a period reset, TAG_UNSYNC read while set
       and after it clears
     - ``top-wd_frame``
     - ``cov_wd_frame_trip``, ``cov_wd_grid_recovery_run``,
       ``cov_wd_tag_unsync_cleared``, ``watchdog_read.tag_unsync.set``
   * - LOCK: front end moved by two cycles, the trip at the verdict of the 64th framing
       error, exactly 64 framing errors, relock on the moved front end
     - ``top-wd_lock``, ``top-wd_disabled``
     - ``cov_wd_lock_trip``, ``cov_wd_grid_recovery_config``
   * - Grid recovery while a record is on the readout link, while a copy into an entry
       is in flight (no-data record with its own event number) and during a histogram
       read, in both states
     - ``top-wd_grid_inflight``
     - ``cov_wd_grid_recovery_run``, ``cov_wd_grid_recovery_config``
   * - Grid recovery by LOCK in the run state on the half link with the best-choice list
       (16 latents of 2 bits, TRIG_PAYLOAD 1), the front end moved by two cycles under
       traffic. The fault moves no copy of the slot phase or of the best-choice unit's
       control, so every slot gives one final list, and every assertion stays on,
       ``a_take_slot`` and the framer's format assertions among them. Relock on the first
       word 0 after the reset, training on the half link from slot 0, every data frame up
       to the later of a crossing-counter reset and a period reset suspect with its tag,
       TAG_UNSYNC read while set and after it clears, records flagged by the rule, then
       clean half-link frames. Crafted lists on every fifth slot after the relock, the
       first data frames among them, equal to the list of the specification, no frame on
       the full link, SEFI_RECOVERIES 1 and I2C_TIMEOUTS 0
     - ``top-wd_grid_format``
     - ``cov_wd_grid_recovery_half_best``, ``cov_best_half_link_after_grid_recovery``,
       ``cov_wd_lock_trip``, ``cov_wd_grid_recovery_run``
   * - READOUT: two copies of the serializer's state or of the derandomizer's copy
       control held idle, with a receiver that holds ``ro_ready_i`` high and one that
       raises it only after ``ro_valid_o``, in both states; records owed counted in
       LOST_RECORDS, the event-number gap, all entries held with 40 drops on the
       youngest
     - ``top-wd_readout``, ``top-wd_readout_full``
     - ``cov_wd_readout_trip``, ``cov_wd_readout_recovery_run``,
       ``cov_wd_readout_recovery_config``
   * - SCRUB: each store's sweep stopped right after a round (the decoder's with the
       decoder enabled), the trip 5,120 cycles after the round, one store recovery, no
       trigger frame changed; the encoder's fault held through two bounds in the
       configuration state; RESTORING set by the recovery and cleared by the first
       round after it, which comes within 2,560 cycles, and read over I2C; a working
       word flipped after the recovery flags its frames and is repaired within one
       round
     - ``top-wd_scrub``
     - ``cov_wd_scrub_trip``, ``cov_wd_repeated_trip``, ``cov_wd_store_recovery_run``,
       ``cov_wd_store_recovery_config``, ``cov_wd_dec_store_recovery_run``,
       ``cov_wd_dec_store_recovery_config``, ``watchdog_read.restoring.set``
   * - I2C: the target held on the acknowledge of a read address (configuration state)
       and on a 0 data bit (run state) with SCL stopped low, the trip 2^21 cycles after
       SDA was first pulled, SDA released in the first reset cycle, the next START
       answered with VERSION 0x07, a byte written and a staged low byte kept; WD_FRAME to
       WD_I2C cleared by writing 1 to STICKY2 and STICKY3 with I2C_TIMEOUTS kept
     - ``top-wd_i2c``, ``top-wd_i2c_disabled``
     - ``register_read.name.sticky3``; the points of these two tests are outside the
       cover report (see below)
   * - W3: a SCALE load taken in the last cycles before a store recovery of the
       encoder's store in the configuration state, so that its priority scrub is lost,
       and a run request written at once. The sweep is held through that recovery, so
       STATUS shows the request pending and WATCHDOG shows RESTORING, and is released at
       the next one. The run state starts only after the round that follows, with the
       new word in the working copy, and every frame after it equals the model. A load
       whose commit falls in the reset cycles is written after them.
     - ``top-wd_store_load``
     - ``cov_wd_enter_run_waited_for_restoring``, ``status_read.run_pending.set``
   * - Parameter readbacks before, across and after grid and store recoveries of the
       encoder's store in both states, timed so that a readback is taken two cycles
       before the first reset cycle. Across a grid recovery it completes, and the
       readbacks after it, made while the store restores, return the golden words.
       Across a store recovery it is lost, PARAM_STATUS bit 1 stays clear until the
       next readback completes, and PARAM_DATA returns the word of the readback before
       it. Every word and PARAM_STATUS equal to the model
     - ``top-wd_readback``
     - ``cov_wd_grid_recovery_run``, ``cov_wd_grid_recovery_config``,
       ``cov_wd_store_recovery_run``, ``cov_wd_store_recovery_config``
   * - LOST_RECORDS set to 65,515 in all three copies before a readout recovery that
       loses 48 records (all entries held with 40 drops): the count rises by at most
       one per cycle, stops at 65,535 without wrapping, and LOST is set, both equal to
       the model
     - ``top-wd_lost_saturation``
     - ``cov_wd_readout_recovery_run``
   * - Each monitor's fault with its WATCHDOG bit clear held past its bound (I2C in
       ``top-wd_i2c_disabled``): no recovery,
       nothing counted, no flag. SCRUB then trips one bound after the write that sets its
       bit again with the fault still held, and READOUT, FRAME and LOCK trip when their
       fault is repeated with the bit set. WATCHDOG at its reset value 0x1F, written and
       read back in the configuration state with bits 7:5 ignored, refused in the run
       state
     - ``top-wd_disabled``
     - ``cov_wd_frame_disabled_held``, ``cov_wd_lock_disabled_held``,
       ``cov_wd_scrub_disabled_held``, ``cov_wd_readout_disabled_held``,
       ``watchdog_read.enables.all``,
       ``watchdog_read.enables.none``, ``watchdog_read.enables.some``,
       ``register_write.name.watchdog``, ``register_read.name.watchdog``,
       ``refused_write.reason.watchdog_in_run``
   * - One upset in each copy of each triplicated register of the watchdog, taken from
       the upset target list, and in one recovery line flop of each scope, under
       traffic: no recovery and no trip, every frame and record equal to the model,
       TMR_CORRECTED one per copy flip and one to three per line flip, because the copies
       that a low line resets mismatch until the vote repairs them
     - ``top-wd_upset``
     - none
   * - No false trip: every other top-level test, the upset campaign and
       ``make campaign-long`` run with every monitor enabled and end with
       SEFI_RECOVERIES and I2C_TIMEOUTS at 0
     - every top-level test
     - ``counter_read.index.counter[25..26]``

The I2C monitor's bound is 2^21 cycles, so ``top-wd_i2c`` and ``top-wd_i2c_disabled``
hold SDA with the block unlocked and idle, where a simulated cycle costs least. They
still take about 800 s and 400 s of processor time, so they are listed in
``dv/top/tests_long.list`` and run in ``make top-long``, outside ``make ci``. Their
cover points, cov_wd_i2c_trip, cov_wd_i2c_recovery_run, cov_wd_i2c_recovery_config,
cov_wd_i2c_disabled_held and register_write.name.sticky3, are therefore not in the
coverage data of ``make ci``. They are listed with their reasons in
``dv/coverage_outside.txt``, and the cover report prints them apart and does not count
them as failures. The tests themselves require what the points would show:
the trip in each state, the recovery and the hold past the bound with the bit clear.

The cover points of the watchdog in ``bz_tb_cover`` rebuild each condition from the
ports and the watchdog's inputs (``held_i``, ``verdict_i``, ``trig_req_i``), so a
disabled monitor is covered only once its condition has held for the whole bound.
FRAME keeps its own lock and pairs each verdict with the framer's request 28 cycles
later. A repeated trip is a trip of a monitor within one bound and 64 cycles of its
previous trip. While a fault is in place the tests turn off the assert and assume
directives with ``$assertcontrol`` and leave the cover directives on, because the
simulator applies assertion control to the whole design whatever scope it is given.

Tests that clear a monitor bit on purpose:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Bits cleared and reason
   * - ``top-wd_disabled``
     - each bit in turn, to show that a monitor whose bit is clear neither trips nor
       counts while its condition holds past the bound; every bit is set again before
       the next fault
   * - ``top-wd_i2c_disabled``
     - bit 4, for the same reason, with the block idle
   * - ``unit-watchdog``
     - all bits and then single bits, to check each monitor with its bit clear, the count
       from the cycle in which a bit is set, and a waiting trip that still starts after its
       bit is cleared
   * - ``unit-slowctrl``
     - all bits (a write of 0xE0), then bits 3 and 1 (0x15), to check the write and
       readback of WATCHDOG
   * - ``unit-model``
     - bits 3 and 1 (a write of 0xF5), to check that the register model takes WATCHDOG in
       the configuration state and refuses it in the run state

Corner cases of the statement of work
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Case
     - Tests
     - Cover points
   * - An accept whose latency equals the buffer depth. The specification caps the
       latency at 250 in a 256-slot buffer, so the largest legal latency is used.
     - ``top-latency``, ``unit-readout``
     - ``accept.latency.longest``, ``accept.target.first_slot``
   * - The scrubber rewriting the word that the datapath reads in the same cycle
     - ``top-scrub_same_cycle``
     - ``scrub_broken_word.rewrite.phase[0..3]``,
       ``scrub_stale_word.rewrite.phase[0..3]``
   * - A double-bit SRAM error
     - ``top-golden_double``, ``top-upset``, ``top-buffer_upset``
     - ``cov_golden_uncorrectable``, ``record.raw_uncorrectable.set``,
       ``record.meta_uncorrectable.set``
   * - A counter reset arriving mid-frame
     - ``top-counter_reset``
     - ``crossing_reset.arrival.mid_frame``, ``period_reset.arrival.mid_frame``
   * - An upset in one TMR copy on the cycle of a state transition
     - ``top-tmr_transition``, ``top-upset``
     - ``cov_tmr_upset_before_state_change``, ``cov_tmr_upset_on_state_change``
   * - Accumulator saturation on a full-scale shower
     - ``top-full_scale``, ``unit-dense``
     - ``trigger_frame.energy_saturated.set``, ``trigger_frame.latent_at_max.set``,
       ``trigger_frame.latent_at_min.set``

Top-level assertions
--------------------

The assertions at the end of ``bz_top`` rebuild the slot grid from the ports with
their own lock and phase counter, reset by the vote of the units' reset bits.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Invariant
   * - ``a_trig_word0_latency``
     - after lock, word 0 of the slot's trigger frame is on the link 32 cycles after
       the slot's word 3
   * - ``a_trig_word0_only_after_word3``
     - ``trig_first_o`` is high only 32 cycles after a word 3
   * - ``a_trig_first_valid``, ``a_trig_valid_starts_word0``, ``a_trig_valid_held``
     - ``trig_first_o`` only with ``trig_valid_o``, which rises with word 0 and stays
       high until the next hard reset
   * - ``a_ro_valid_known``, ``a_ro_framing_known``
     - ``ro_valid_o`` is never unknown, first and last are known while it is high
   * - ``a_ro_held_until_ready``
     - a word not transferred stays on the link with its first and last bits
   * - ``a_ro_first_outside_record``, ``a_ro_header_opens_record``
     - a header starts every record and never appears inside one, and a record is at
       least two words
   * - ``a_ro_header_type``
     - the header names a data, no-data or empty record
   * - ``a_ro_last_ends_record``, ``a_ro_record_not_longer``
     - the trailer ends the record at its length, 27 words for data and 2 otherwise
