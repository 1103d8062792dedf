Brienz-AE design
================

This document describes how the units of Brienz-AE fit together: their ports, the
cycle in which each internal interface is valid, and the rules that keep the
latency fixed and the control state safe from upsets. What is seen at the block's
ports is specified in the interface specification.

Units
-----

=====================  ===================================================================
Module                 Contents
=====================  ===================================================================
``bz_top``             reset synchronizers, recovery reset lines, unit instances, event
                       merge with the decoder store's events moved to the decoder's
                       fields
``bz_timing``          phase counter and lock, fast-command decode and actions, crossing
                       and period counters, slot index and count, snapshot
``bz_encoder``         ``bz_capture``, ``bz_conv``, ``bz_dense``, ``bz_scorer``,
                       ``bz_best_choice``, ``bz_super_cells``, the triplicated side-band,
                       the alignment delay, the payload select and the anomaly-bit
                       registers
``bz_decoder``         ``bz_dec_dense``, ``bz_dec_tconv``, ``bz_dec_act_delay`` and
                       ``bz_dec_error``, see `Decoder`_
``bz_best_choice``     best-choice list: energy codes, ``bz_best_select`` (word order and
                       merge into the slot's list, each merge a ``bz_best_merge``) and the
                       hold chain, see `Best-choice unit`_
``bz_super_cells``     super cells: sums and peaks of the half cells of each word, the
                       cells, the half-link codes and the held field, see
                       `Super-cell unit`_
``bz_param_bank``      working parameter words with parity, placed inside each consumer
``bz_weight_store``    golden SRAM, sweep, priority queue, marks, load and readback, in
                       two instances: ``u_store`` for the encoder's words and
                       ``u_dec_store`` for the decoder's
``bz_trig_framer``     trigger frames, CRC-8, idle frames, training
``bz_latency_buffer``  four data banks, metadata array, SECDED encode, read sequencer
``bz_readout``         accept controller, derandomizer, serializer with CRC-16
``bz_i2c_target``      I2C target with synchronizers and glitch filter
``bz_regfile``         triplicated registers, states, parameter load and readback
``bz_seu_mgr``         event counters and sticky flags
``bz_score_hist``      score histogram: bins, two SECDED banks, marks, swaps and the
                       host's read port, see `Score histogram`_
``bz_watchdog``        five monitors, its own record of the grid, the verdict delay,
                       TAG_UNSYNC, the restoring states, the recovery sequencer and the
                       recovery line flops, see `Watchdog`_
``bz_wd_monitor``      triplicated count of one monitor against its bound
=====================  ===================================================================

The common library in ``rtl/common`` holds ``bz_pkg`` with every shared type,
``bz_tmr_reg``, ``bz_par_reg``, ``bz_secded_enc``, ``bz_secded_dec``, ``bz_crc``,
``bz_ram_1p``, ``bz_sync``, ``bz_rst_sync`` and ``bz_rst_vote``.

Resets
------

``bz_top`` holds two ``bz_rst_sync`` instances, each with three independent
two-flop synchronizers. The first asserts asynchronously and releases on the
clock, and feeds every unit except the two weight stores, the decoder included. The
second also asserts on a clock edge and feeds both weight stores, so that each SRAM
is deselected on an edge before any of the logic that drives it is reset. Every unit takes a 3-bit
``rst_ni``. Copy k of every ``bz_tmr_reg`` is reset by bit k, so an upset in one
synchronizer resets one copy only and voting repairs it. Other reset flops use the
majority of the three bits from ``bz_rst_vote``.

The watchdog (`Watchdog`_) drives ``recover_n``, three flops per recovery scope, each a
registered copy of the voted recovery request. ``bz_top`` forms the reset of each scope
copy by copy, ANDing copy k of a synchronizer with copy k of the scope's lines.

=====================  ================================================  ================================
Net                    Copy k                                            Reset ports
=====================  ================================================  ================================
``rst_n``              first synchronizer                                ``u_regfile``, ``u_seu``,
                                                                         ``u_hist``, ``u_watchdog``,
                                                                         ``rst_ni`` of ``u_timing``,
                                                                         ``u_buffer`` and ``u_readout``,
                                                                         ``hard_rst_ni`` of ``u_store``
                                                                         and ``u_dec_store``
``grid_rst_n``         ``rst_n[k] & recover_n[ScopeGrid][k]``            ``grid_rst_ni`` of ``u_timing``
                                                                         and ``u_buffer``, ``u_encoder``,
                                                                         ``u_decoder``, ``u_framer``
``store_rst_n``        ``rst_store_n[k] & recover_n[ScopeStore][k]``     ``u_store``
``dec_store_rst_n``    ``rst_store_n[k] & recover_n[ScopeDecStore][k]``  ``u_dec_store``
``readout_rst_n``      ``rst_n[k] & recover_n[ScopeReadout][k]``         ``readout_rst_ni`` of
                                                                         ``u_readout``
``buffer_read_rst_n``  ``rst_n[k] & recover_n[ScopeGrid][k] &``          ``read_rst_ni`` of
                       ``recover_n[ScopeReadout][k]``                    ``u_buffer``
``i2c_rst_n``          ``rst_n[k] & recover_n[ScopeI2c][k]``             ``u_i2c``
=====================  ================================================  ================================

A unit that keeps state outside its scope takes the hard reset on ``rst_ni`` as well:
the timing unit for SNAP_CROSSING and SNAP_PERIOD, the buffer for its cut flag, and the
readout for the event number, the count of records owed and the lost-record queue.
Both operands of every AND are flop outputs, so a recovery asserts and releases on a
clock edge, and only a hard reset asserts asynchronously. The hard reset also sets the
line flops asynchronously, so a store recovery under way when ``rst_ni`` falls releases
off the edge for the one or two cycles before ``u_rst_sync_store`` asserts. The store's
port then takes no write, because it sees the hard reset on ``hard_rst_ni``. An upset of one line flop
lowers one copy for one cycle, which resets copy k of the unit's ``bz_tmr_reg``
registers only, and the vote repairs them at the next edge. Its ``bz_rst_vote``
ignores it.

The top-level checkers in ``bz_top`` run the trigger-link and decoder checks on the
voted ``grid_rst_n`` and the readout handshake and record checks on the voted
``readout_rst_n``, so a recovery restarts them like a reset of its scope, and a record
cut by a readout recovery is not taken for a framing error. Assertions compare every
unit's reset ports with these nets copy by copy, so a scope's reset never reaches a unit
outside it.

Common library
--------------

==================  ============================================================================
Module              Ports and behaviour
==================  ============================================================================
``bz_tmr_reg``      ``#(type T, T ResetValue)``: ``clk_i``, ``rst_ni[2:0]``, ``en_i``, ``d_i``,
                    ``q_o``, ``mismatch_o``. Three copies with keep attributes. Each copy loads
                    ``d_i`` when ``en_i`` is high and the voted ``q_o`` otherwise, so a single
                    upset is gone after one edge. ``mismatch_o`` is high while the copies
                    differ.
``bz_par_reg``      ``#(Width)``: ``clk_i``, ``en_i``, ``d_i``, ``q_o``, ``error_o``. Not reset.
                    One parity bit per group of at most 32 bits, computed from ``d_i`` and
                    checked at ``q_o``. ``error_o`` is the OR over groups.
``bz_secded_enc``   ``#(DataWidth)``: ``data_i``, ``code_o``. Extended Hamming, code width
                    DataWidth + ``secded_check_bits(DataWidth)``, data in the low bits.
``bz_secded_dec``   ``#(DataWidth)``: ``code_i``, ``data_o``, ``single_o``, ``double_o``.
``bz_crc``          ``#(CrcWidth, Poly, DataWidth)``: ``crc_i``, ``data_i``, ``crc_o``. One
                    combinational step over ``data_i``, most significant bit first.
``bz_ram_1p``       ``#(Words, Width)``: ``clk_i``, ``req_i``, ``we_i``, ``addr_i``,
                    ``wdata_i``, ``rdata_o``. Read data in the cycle after a read request,
                    held until the next read. The simulation array is ``mem``. For synthesis
                    it is tiled from IHP SG13G2 macros.
``bz_sync``         ``#(Width, Stages, ResetValue)``: ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``.
``bz_rst_sync``     ``#(SyncAssert)``: ``clk_i``, ``rst_ni``, ``rst_no[2:0]``.
``bz_rst_vote``     ``rst_ni[2:0]``, ``rst_no``: majority of three resets.
==================  ============================================================================

Slot timing inside the block
----------------------------

The timing unit drives ``bz_slot_t`` and ``bz_cmd_t`` from registers. ``phase`` is
the phase of the current cycle at the input ports, and ``locked`` rises in phase 1
of slot 0. ``index`` (slot number modulo 256), ``count`` (slot number saturated at
256), ``crossing`` and ``period`` describe slot s in phases 1, 2 and 3 of slot s and
phase 0 of slot s+1. Command pulses for slot s (``accept``, ``link_reset``,
``cal_pulse``, ``snapshot``, ``crossing_reset``, ``period_reset``) are high in phase 1
of slot s. The watchdog's ``wd_status.tag_unsync`` for slot s is valid in the same
cycles as ``crossing``, and ``wd_status.train`` is high in phase 1 of slot 0 of the
first lock after a grid recovery.

With cycle 0 the cycle of word 3 of a slot and c_q the cycle of word q, the
internal interfaces are valid as follows.

=========================================  =======================================
Interface                                  Cycle
=========================================  =======================================
activations of word q, capture to conv     c_q + 5
convolution outputs of row q, to dense     c_q + 8
latents, dense to scorer                   13
energies of word q, capture to ``u_best``  c_q + 2
energies of word q to ``u_super``          c_q + 2
score, distance bits and energy sum        18
``u_best`` list into the alignment entry   18
``u_super`` field to the alignment entry   18
``bz_dec_latents_t`` to the decoder        13
``bz_dec_act_t`` of word q to the decoder  c_q + 5
``bz_dec_rsp_t`` from the decoder, err     28
``bz_hist_score_t`` to the histogram       18
anomaly bits registered in ``u_anomaly``   29
``bz_trig_req_t`` to the framer            30
trigger word 0 at ``trig_data_o``          32
raw values of word q to the buffer         c_q + 4, one quarter per cycle
metadata to the buffer                     8
accept decision in ``bz_readout``          phase 1 of the accepting slot
histogram update written                   32
histogram swap                             phase 1 of the swapping slot
``bz_verdict_t`` from capture's verdict    2
=========================================  =======================================

The capture unit writes a quarter to the latency buffer in every cycle after lock,
frame or not, so exactly one bank is written in each cycle. The buffer's read
sequencer reads bank (w + 2) mod 4, w the bank being written, and returns one
quarter per cycle for four consecutive cycles with the metadata word in one of
them. The framer receives one ``bz_trig_req_t`` per slot, in cycle 30, and throttle
from the readout in the same cycle.

The decoder takes the same latents and activations as the scorer and the
convolution. In cycle 28 the encoder registers the slot's distance bits from its
alignment entry together with the decoder's recon bits in ``u_pair``. In cycle 29 it
forms the anomaly bits by ANOMALY_MODE and registers them in ``u_anomaly``, so the
request in cycle 30 takes them straight from a register in every mode. Both are
``bz_par_reg`` registers. A parity error in ``u_pair`` marks the slot suspect in
cycle 29, one in ``u_anomaly`` marks it at the request, and both count in
PARITY_HITS. While the decoder is enabled, a decoder response with suspect set, or
no response in cycle 28, marks the slot suspect. While it is disabled, the recon bits
are taken as zero and the decoder's suspect is ignored.

The alignment entry written in cycle 18 holds the slot's latent field, distance bits
and energy sum. The latent field is the scorer's latents, the list of the
best-choice unit ``u_encoder.u_best`` or the field of the super-cell unit
``u_encoder.u_super``. Both units hand over the slot's result while ``take_i`` is
high in cycle 18. The three-way select is the encoder's own two-bit ``bz_tmr_reg``
copy of TRIG_PAYLOAD, ``u_encoder.u_payload``, loaded from ``cfg_i.trig_payload`` in
every cycle. A value of 3, which only a double upset of the copy can give, selects
the latents. The list and the super-cell field have the width of the
latents, so the alignment entries, the request and their parity are the same in
every payload. The decoder, the scorer and the histogram take the latents in every
payload.

Both units read capture's energy registers through the ports ``energy_o``,
``energy_dead_o``, ``energy_quarter_o`` and ``energy_valid_o`` of ``bz_capture``,
which carry word q in c_q + 2 with the word's lanes masked by capture's copy of
DEAD_MASK. They run in every payload, but the reports of each count only while
``u_payload`` selects its payload. Then a parity hit on any of its registers
(``parity_hit_o``) counts in PARITY_HITS, and a hit on a register while it held the
slot's data (``list_error_o`` or ``field_error_o`` with ``take_i``) marks side-band
entry 5, which holds the slot in cycle 18, like a suspect score. With another payload
selected nothing from the unit is flagged or counted. A mismatch between the copies of
``u_payload`` or of a triplicated register of either unit counts in TMR_CORRECTED in
every payload.

Capture and dead-channel mask
-----------------------------

Each of the 16 capture lanes (``u_encoder.u_capture.g_lane[j].u_lane``) takes channel
16q + j of word q. Pedestal, gain, saturation and zero suppression form one stage, and
the scale multiply with rounding and saturation the next, so the activation is
registered in c_q + 3. Each lane selects its pedestal, gain and threshold words from
the four of its channel with its own copy of the input register's quarter. The raw
value follows through registers of its own and reaches the latency buffer in c_q + 4
as before. The mask stage ``u_encoder.u_capture.u_mask`` (``bz_capture_mask``) holds
word q for one cycle and forms its 16 outputs in the next.

=======  ==========================================  ===================================
Cycle    Register                                    Contents
=======  ==========================================  ===================================
c_q + 1  ``g_lane[j].u_lane.u_input_reg``            sample of word q
c_q + 2  ``g_lane[j].u_lane.u_energy_reg``           energy e and raw value r of word q
c_q + 3  ``g_lane[j].u_lane.u_act_reg``              activation a of word q
c_q + 3  ``g_lane[j].u_lane.u_raw_delay_reg``        raw value of word q
c_q + 4  ``u_mask.g_lane[j].u_hold_reg``             activation a of word q, held
c_q + 4  ``g_lane[j].u_lane.u_raw_reg``              raw value of word q, to the buffer
c_q + 5  ``u_mask.g_lane[j].u_out_reg``              activation a' of word q, to the
                                                     convolution and the decoder
=======  ==========================================  ===================================

In cycle c_q + 4 the mask stage reads rows 2q and 2q + 1 from the hold registers, row
2q + 2 from the activation registers, which then hold word q + 1, and row 2q - 1 from
its own output registers, which hold word q - 1. A masked channel of row 2q - 1 is
not a live neighbor, so the replaced values in the output registers are never read.
Row 0 has no upper neighbor and row 7 no lower one, so the previous slot's row 7 and
the next slot's row 0 are never read, and a slot's outputs depend only on its own
values. Activations leave capture in c_q + 5, and no later unit changes its cycle.

The number of live neighbors n depends only on the mask, so no divider is needed.
For n = 1, 2 and 4 the replacement is S, (S + 1) >> 1 and (S + 2) >> 2. For n = 3 it
is ((2S + 3) x 683) >> 12, which equals (2S + 3) div 6 for every 2S + 3 up to 2,049,
that is S up to 1,023, and S is at most 765. The mask stage holds its own
``bz_tmr_reg`` copy of DEAD_MASK, ``u_mask.u_dead_mask``, loaded in every cycle like
the shift settings. The energy sum adds the energies of unmasked channels only.

Every lane register and mask-stage register checks its parity in the side-band stage
of the word that it holds in that cycle. A hit sets the suspect and raw-suspect bits
of that word's slot and counts in PARITY_HITS. The activation register in the cycle
after word 3 holds the next slot's word 0, so a hit there flags the next slot. A
``bz_par_reg`` forms its parity from its input, so a value corrupted in the activation
register reaches the hold register with good parity, and the activation register's
own check is the only one that sees it.

==========================================  =====
Register                                    Stage
==========================================  =====
``u_input_reg``                             1
``u_energy_reg``                            2
``u_act_reg``, ``u_raw_delay_reg``          3
``u_hold_reg``, ``u_raw_reg``               4
``u_out_reg``                               5
==========================================  =====

Replicated selects
------------------

A select or address that would drive thousands of loads is registered in copies
placed beside its loads. Such a copy is control state, and each kind is guarded as
follows.

=====================  ===================================================================
Unit                   Copies and their protection
=====================  ===================================================================
``bz_weight_store``    The 2,373 uncorrectable marks are kept in 38 groups of 64. Each
                       group registers its own copy of the mark set, the mark clear of a
                       load and the parity-report lookup, each as a group select and a
                       6-bit offset with one parity bit. A copy that fails parity writes
                       no mark, makes the report look marked so that it is dropped, and
                       counts a PARITY_HITS event. A lost mark write has the same effect
                       as an upset mark and is repaired by the next sweep read of the
                       word. The report address itself is triplicated.
``bz_param_bank``      Each bank registers its own copy of the scrubber's broadcast write,
                       so a word is written one cycle after the broadcast. The word
                       select (a hit bit and the offset in the bank) is decoded before
                       the copy and triplicated, because a lost or misdirected write
                       would leave the intended word in use with its old value and good
                       parity. A mismatch of the select copies counts in
                       TMR_CORRECTED. Data and parity are plain flops, as the parity
                       bit is checked at use against the bank's own addresses. The
                       select has no reset, like the words it steers. The grid reset
                       falls at any point of a cycle and would clear the select bits
                       at different times, so that the next edge could write the
                       copy into a word whose offset differs in the bits already
                       cleared, with parity that may still check. Held, the select
                       completes the write in flight, and the broadcast stops once the
                       store's own reset, which asserts on an edge, clears its valid.
``bz_latency_buffer``  The bank select of the read response has a triplicated copy for
                       each of the eight 26-bit slices of the row.
``bz_derand``          The serializer names the row it will read two cycles ahead. Each
                       of the eight row slices and the metadata word has a triplicated
                       copy of that select, and the selected codewords are registered.
                       The row and metadata registers hold SECDED codewords, so an upset
                       in them is corrected or flagged in the record like one in the
                       entry flops.
=====================  ===================================================================

A parity report reaches the weight store's queue two cycles after it arrives, and a
mark is written one cycle after its read is decoded. Mark writes of the two cycles in
between are forwarded by address, so a report is judged as if it had arrived two
cycles later. A record starts only after its head entry has been ready and not
popped for two cycles, which leaves one idle cycle on the link after a no-data
record that is followed at once by another. None of these changes moves an
interface cycle of the table above.

Weight store
------------

``bz_weight_store`` holds the golden SRAM ``u_golden`` (``bz_ram_1p``), the decode of
slow-control requests and parity reports, and four submodules, each with the
assertions of its own logic.

====================  ==============  ================================================
Module                Instance        Contents
====================  ==============  ================================================
``bz_store_port``     ``u_port``      pending load and readback, port arbitration,
                                      SECDED encoder, port register (``u_port_ctrl``,
                                      ``u_port_data``), read and decode stages, SECDED
                                      decoder, write-back slot
``bz_store_queue``    ``u_queue``     priority queue entries (``u_entries``), lookup
                                      and insert stages of the parity reports with
                                      the forwarding of mark writes
``bz_store_marks``    ``u_marks``     registered mark set and clear, the mark groups
                                      with their parity-checked copies, the marks
                                      (``bad_q``)
``bz_store_sweep``    ``u_sweep``     sweep pointer (``u_pointer``) and round budget
                                      (``u_budget``)
====================  ==============  ================================================

The readback response, the bad-address log, the working-copy write registers
(``u_write_ctrl`` and ``u_write_data``), the event register and the enable register
(``u_enable``) stay in ``bz_weight_store``.

The store's address map is set by three parameters, whose defaults are the encoder's
map in ``bz_pkg``. ``u_store`` in ``bz_top`` takes the defaults, and ``u_dec_store``
takes ``DecoderMap`` and ``DecScrubBudget``.

==============  ==============================  ============================================
Parameter       Default                         Meaning
==============  ==============================  ============================================
``Map``         ``EncoderMap``                  word count (2,373, or 2,253 in
                                                ``DecoderMap``) and the base address and
                                                working width of each region, in rising
                                                order from word 0
``DataWidth``   ``ParamDataWidth`` (16)         data bits of a golden word, the SECDED code
                                                width follows
``Budget``      ``ScrubBudget`` (187)           cycles of a round that may be taken from the
                                                sweep (307 for ``DecScrubBudget``)
==============  ==============================  ============================================

The golden SRAM holds ``Map.words`` + ``Budget`` words, one for every cycle of the
longest round (2,560 cycles in both maps). The 16 cycles reserved for slow control
(``ScrubReserve``) are the same in every map. The parity bit of the working-copy write
covers the address and the word at its width from ``map_width``, the same table that
the parameter banks of that map check. Elaboration stops on a map whose regions do not
rise from word 0 or lie outside the words, and ``a_write_range`` checks that every
broadcast write has an address inside the map.

Enable
~~~~~~

``enable_i`` is tied high in ``u_store`` and driven by ``decoder_enabled(cfg)`` in
``u_dec_store``. The store uses only its registered copy in the ``bz_tmr_reg``
``u_enable``, which the store's own reset clears to disabled. ``cfg_i.run`` is
registered in the same register, and write-backs are granted and cancelled on the
copy, one cycle after the register file changes state. The port therefore sees the
enable and the run state change on a clock edge only, never with the asynchronous
reset of the configuration, and an upset in one copy is outvoted. Neither can start a
write-back or split one port operation between two choices.

While the registered enable is low, the store behaves as follows:

* The sweep pointer and the round budget are held at zero and no sweep read is made,
  so the sweep starts at word 0 when the store is enabled.
* Write-backs and priority scrubs are not granted. The queue is emptied and takes
  neither loads nor parity reports, so a load writes the golden SRAM and is not
  scrubbed ahead of the sweep.
* A sweep or scrub read in flight is dropped at the first stage that finds the store
  disabled, so no read made before a disable is decoded after it.
* No golden-corrected, golden-uncorrectable or parity event is raised and the
  bad-address log keeps its value.

Loads and readbacks are granted as in the enabled state and are not counted against
the round budget, and ``status_o.idle`` keeps its meaning.

``status_o.swept`` is the ``swept`` bit of ``u_enable``. The decoded sweep read of word
``Map.words`` - 1 sets the ``last`` bit of ``u_write_ctrl``, together with the
working-copy write of that word unless it is uncorrectable, and ``swept`` rises in the
next cycle, in the first pass after the enable rose. It falls on the first edge at
which ``enable_i`` is low.

Requests, rounds and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file holds a load or readback on ``ws_req_i`` until the store takes it.
The port copies a request into its pending register (``u_load`` or ``u_readback``) in
the cycle after it appears, when that register is empty, and takes it in the cycle in
which the port is granted to it. ``status_o.ready`` is high in that cycle, so a request
is taken in its second cycle at the earliest, and later while the round's budget is
spent. A readback past the map is taken at once and answered with zero. A taken load
is in the port register at the next edge, and a taken readback is answered four cycles
after the take.

The store's reset (``store_rst_n`` or ``dec_store_rst_n``) clears the pending
registers together with the sweep, the queue and the marks. A request that was not
taken is copied again from the held request once the reset ends, so a load is never
lost. The port register is not reset and writes the golden SRAM at the edge after the
take, so a load taken before the reset is written before it. A readback taken in the
last cycles before the reset loses its answer, and ``ready`` stays low during the
reset.

A hard reset clears the register file asynchronously, one or two edges before the
store's own reset asserts, so the request bits clear one by one and a copy taken at
that edge can hold a torn address or word. Each store therefore also takes the hard
reset itself on ``hard_rst_ni`` (``rst_n`` of ``u_rst_sync``). While its vote is low
the port drops both pending copies and takes no write into the port register, so a
copy taken during the clear is dropped at the next edge and never reaches the SRAM.
Each use drives one bit per copy, so an edge that sees the hard reset fall takes a
whole operation or none. A load taken in the cycle the hard reset falls may be lost
with the rest of the register file's state, and the sweep and scrubs go on reading
until the store's own reset. The grant of a write-back reads registers only, and a
load of the same word still at request stage clears the write-back slot without
holding back a grant in the same cycle, because the load reaches the array after it.
The live request still reaches the slot's fill and the queue's choice of a scrub.
Neither decides a write: the register file presents loads only in the configuration
state, where the registered run state keeps the slot empty, and a slot or scrub taken
while a hard reset clears the request is cancelled once the run copy falls, while the
port takes no write.

``status_o.round`` is the ``last`` bit of ``u_write_ctrl``, high for one cycle with
the working-copy write of word ``Map.words`` - 1 from the decoded sweep read, four
cycles after that read was granted. After a reset or an enable the first pulse ends a
full pass from word 0. Loads, readbacks and priority scrubs lengthen a round by the
cycles they take from the sweep, and the write of the last word by a priority scrub
ends no round.

Checks and proofs
~~~~~~~~~~~~~~~~~

The simulation checks of the five store modules start once a reset has been seen.
``bz_weight_store`` forms this condition once and passes it to each submodule as
``checking_i``, which is tied to zero under ``SYNTHESIS``, so that synthesis sees an
unused input. ``a_round_budget`` and ``a_scrub_share`` in ``bz_weight_store`` count
the cycles of each round that the port did not grant to the sweep, from the grants
themselves and not from ``u_budget``. They bound the count by ``Budget`` and, at every
scrub or write-back grant, by ``Budget`` - ``ScrubReserve``.

The sweep's ``a_round_bound`` and the checker ``bz_scrub_check``, bound to
``bz_store_sweep``, restart the round while the store is disabled. ``make formal-scrub``
proves the round bound of 2,560 cycles for ``EncoderMap`` and ``make
formal-scrub_decoder`` for ``DecoderMap``, both by k-induction with the store enabled
throughout. The bound holds only while the store is enabled.

Size
~~~~

Splitting the store into its four submodules changed no logic. Before technology
mapping, release 1.0 has the same 4,476 flops as the store before the split and 36,186
generic gates against 36,043. The larger step in ``make synth`` (25,219 against 23,480
cells) comes from the mapping of that logic, whose result depends on the netlist's
order and context: synthesized alone (``SYNTH_TOP=bz_weight_store``) the two give
24,733 and 24,054 cells, each about 500 cells away from its count inside ``bz_top``.
The enable and the swept flag add nine flops.

Dense layer
-----------

``bz_dense`` is 16 instances of ``bz_dense_latent``, one per latent, with the parity
reports of the slices merged lowest latent first. A slice holds the 128 weights and
the bias of its latent, 32 multipliers, the two adder-tree stages, the accumulator
and the requantization, each stage with its own triplicated valid, row and suspect
bits, so that no control net of one latent leaves its slice. The dense shift setting
is kept in a ``bz_tmr_reg`` copy in every slice and takes effect one cycle after the
register file changes it.

The weight row is selected before the cycle that uses it. Because the four rows of a
slot arrive on consecutive cycles and a slot starts with row 0, a slice predicts the
next row from the current row and valid, and loads it into eight one-hot select
registers, one per filter group of four multipliers. In the cycle of use every copy
is compared with the decoded ``in_row_i``. A copy that differs, which includes a copy
that an upset has left with no bit or two bits set, marks the slot suspect and is
counted as a parity hit. The copies are reloaded on every edge, so an upset affects
one row of one slot only. The parity of a selected weight is taken through the same
copy and reported with the address of the row in use.

Each slice keeps a ``bz_tmr_reg`` ``u_shape`` of CONV_STRIDE, CONV_FILTERS and LATENTS.
A slice whose latent k is at or above K loads 0 into its output register, after the
rounding and saturation, so its bias and weights never reach the latents. The slice
checks a weight only where the convolution delivers an output in the current step:
lane l with l div 4 < F at stride 2, and lane l < 12F in steps 1 to 3 at stride 1
(lanes 24 to 31 never). The other lanes multiply an input of 0. Their weight parity
errors and row select copies are masked before the suspect bit, the report and the
parity-hit event, and a slice not in use masks all of them and its bias as well. The
product, sum, accumulator and output registers keep their parity check in every slice
and every shape. Because ``in_row_i`` arrives late in the cycle and the parity events leave the slice
without a register, the masked weight and select checks are formed for each of the
four rows from registered state, and ``in_row_i`` only picks one of the four results.

The copy ``u_shape`` also holds LATENT_BITS. The bounds of the W-bit range (the mask
of the bits from W-1 up, the largest and the smallest value, each sign-extended to six
bits) are decoded from the copy, so they settle in parallel with the accumulator's
shift and add no logic in series with it. The saturation compares the shifted sum's
bits from W-1 up with its sign, as the first release compared bits 5 and up, and the
rounding carry is clamped at the W-bit maximum. The output register stays six bits
wide and holds the latent sign-extended, so the scorer, the decoder and the framer
read it unchanged.

Scorer
------

``bz_scorer`` has five stages, each with its ``bz_par_reg`` and its triplicated valid
and suspect bits: distance to the mean, square, weighting by the inverse variance, sum
and threshold compare. The scorer keeps a ``bz_tmr_reg`` ``u_shape`` of LATENTS. The
distance of a latent at or above K is loaded as 0, so that latent adds nothing to the
sum whatever its MEAN and IV words hold, and the parity errors of those words are
masked before the suspect bit, the report and the event. The thresholds are checked
in every shape. The stages and their cycles are the same in every shape.

Best-choice unit
----------------

``bz_best_choice`` (``u_encoder.u_best``) forms the best-choice list of every slot in
every payload. It turns the 16 energies of each word into codes with ``best_code``,
orders the word in ``bz_best_select`` (``u_best.u_select``), merges it into the slot's
running list and holds the final list until the encoder takes it in cycle 18. The key
of channel c is {code, 63 - c}, so two channels never tie.

================  =====  =================================================================
Port              Dir    Meaning
================  =====  =================================================================
``energy_i``      in     capture's 16 energy registers, word q in c_q + 2
``dead_i``        in     lanes of the word masked by capture's copy of DEAD_MASK
``quarter_i``     in     word index q of ``energy_i``
``valid_i``       in     ``energy_i`` holds a word after lock
``take_i``        in     cycle 18 of a slot, the encoder takes the slot's list
``list_o``        out    the list of the slot in its cycle 18, ``bz_best_list_t``, an
                         entry of code 0 as 16 zero bits
``list_error_o``  out    with ``take_i``, a register of the unit failed parity while it
                         held the slot's codes or list
``parity_hit_o``  out    a parity hit on a register of the unit in this cycle
``mismatch_o``    out    a triplicated register of the unit has a mismatch
================  =====  =================================================================

``bz_best_select`` takes a parameter ``CodeWidth`` (``BestCodeWidth``) so that its
proof can run at a smaller code. Its list is the running list, in which an entry of
code 0 can carry any channel. ``bz_best_choice`` clears such entries as the list enters
the hold chain.

================  =====  =================================================================
Port              Dir    Meaning
================  =====  =================================================================
``valid_i``       in     ``codes_i`` holds a word
``quarter_i``     in     word index q
``codes_i``       in     16 codes of the word, lane j is channel 16q + j, masked lanes 0
``error_i``       in     parity error of the register that drives ``codes_i``
``valid_o``       out    ``list_o`` holds the running list with the word of ``quarter_o``
``quarter_o``     out    last word merged, the list is final at 3
``list_o``        out    six entries of {channel, code}, entry 0 the highest key
``error_o``       out    a register failed parity while it held the slot's words or list
``parity_hit_o``  out    a parity hit on a register of the select in this cycle
``mismatch_o``    out    a triplicated register of the select has a mismatch
================  =====  =================================================================

A word reaches ``list_o`` ``BestSelectLatency`` (3) cycles after it is on ``codes_i``.
The word is ordered by a tree of merges, first the eight pairs of lanes and then the
four quads in one stage, then the two halves and the word's six highest in the next.
The merge with the running list follows in the third stage. Every merge takes two
ordered lists in which all channels of the second lie above all channels of the first,
so an entry of the second passes an entry of the first only with a higher code. The
rank of each entry is found with code compares alone, and a merge takes one compare
level and one select. Word 0 restarts the running list, and so does a word that follows
a cycle without one.

Each merge is an instance of ``bz_best_merge``, a combinational module with the
parameters ``LowEntries``, ``HighEntries``, ``OutEntries`` and ``CodeWidth``. It takes
two lists of {channel, code} entries in key order on ``low_i`` and ``high_i`` and gives
the ``OutEntries`` highest keys of both on ``list_o``, in key order. Entries of code 0
come last in each list and may carry any channel, so the running list can restart as
six zero entries of channel 0. Only the channels of entries above code 0 need to lie in
``high_i`` above those in ``low_i``.

====================================  ==========  ===========  ==========
Instance in ``u_select``              LowEntries  HighEntries  OutEntries
====================================  ==========  ===========  ==========
``g_quad[g].g_pair[p].u_pair_merge``  1           1            2
``g_quad[g].u_quad_merge``            2           2            4
``g_half[h].u_half_merge``            4           4            6
``u_word_merge``                      6           6            6
``u_list_merge``                      6           6            6
====================================  ==========  ===========  ==========

=========  ====================================  ===========================================
Cycle      Register                              Contents
=========  ====================================  ===========================================
c_q + 3    ``u_code_reg``, ``u_code_ctl``        codes of word q
c_q + 4    ``u_select.u_quad_reg``,              word q as four ordered quads
           ``u_select.u_quad_ctl``
c_q + 5    ``u_select.u_word_reg``,              the six highest entries of word q, ordered
           ``u_select.u_word_ctl``
c_q + 6    ``u_select.u_list_reg``,              the running list after word q, final in
           ``u_select.u_list_ctl``               cycle 6
7 to 10    ``g_hold[0].u_hold_reg``              the slot's final list
11 to 14   ``g_hold[1].u_hold_reg``              the slot's final list
15 to 18   ``g_hold[2].u_hold_reg``              the slot's final list, on ``list_o``
=========  ====================================  ===========================================

The table gives the cycles in which each register holds the data. The three hold
entries form a chain that moves with every final list. The list of slot s enters
``g_hold[0]`` at the end of cycle 6 and moves on at the end of cycles 10 and 14, when slots
s+1 and s+2 have their lists, so it is in ``g_hold[2]`` at its take.

The chain moves with the final lists and not with the slots, so a take returns its own
slot's list only while every slot gives exactly one final list. This holds from lock to
the next reset. Capture marks a word valid in every cycle after lock, whatever
``fe_valid_i`` does, with the word index taken from the slot phase, and the take is
decoded from the encoder's copy of the same phase, which steps by one in every cycle
after lock. Every slot therefore gives words 0 to 3 in turn and one final list in its
cycle 6. The events that could break the rule leave it intact:

- A hard reset or a grid recovery resets the timing unit's lock and the whole encoder
  from one reset line, so a slot in flight loses its words and its take together. Every
  stage valid bit and ``u_hold_ctl`` are reset, and the hold entries' data, which is
  not reset, is marked empty. After the relock the first final list is that of slot 0.
  The takes before slot 0's take belong to no slot, find ``g_hold[2]`` empty and give
  no frame.
- The store, readout and I2C recoveries reset neither the grid nor the encoder.
- The unit runs in every payload, so a change of TRIG_PAYLOAD changes only the field
  that the encoder takes in cycle 18.
- Capture and this unit do not read SHAPE, whose fields include LINK_HALF and
  LATENT_BITS. DEAD_MASK sets the codes of masked lanes to 0 and keeps the word, and the
  configuration state only marks frames suspect.
- A link reset acts on the framer alone.

Two upset copies of the slot phase or of one of the unit's control registers, which
the fault model excludes, can give a slot no final list or two. Up to three takes then
return another slot's list, and the chain is right again once three slots in a row have
given one final list each. ``a_take_slot`` checks the chain at every take whose three
final lists before it came 12, 8 and 4 cycles earlier, with all three reset lines of the
unit high in the cycle of the take.

Every datapath register is a ``bz_par_reg`` with one parity bit per 32 bits. The valid
bit and word index of each stage are a ``bz_tmr_reg`` (``u_code_ctl``, ``u_quad_ctl``,
``u_word_ctl``, ``u_list_ctl``), which from the second stage on also holds the error
flag of the word, as are the three hold-entry valid bits ``u_hold_ctl``, bit i for
``g_hold[i]``. A parity error travels with the word or list
that the register held, so exactly the slot whose data failed is flagged.

==========================  ==============================================================
Register                    Checked
==========================  ==============================================================
``u_code_reg``              with a word in it, the hit flags the word's slot
``u_quad_reg``              with a word in it, the hit flags the word's slot
``u_word_reg``              with a word in it, the hit flags the word's slot
``u_list_reg``              with a list in it, the hit flags the list's slot
``g_hold[i].u_hold_reg``    as the chain moves, in cycle 10 + 4i of the held slot, the hit
                            sets the error flag of the next entry, or of ``list_o`` for
                            ``g_hold[2]``
==========================  ==============================================================

The error flag of a hold entry lies inside the entry's parity, so a flip of the flag
is seen as well. ``list_error_o`` is the flag of ``g_hold[2]`` or its parity check in
the cycle of the take. Checking the hold entries as the chain moves, not in every cycle
they hold a list, counts an upset once and keeps ``take_i`` off ``parity_hit_o``.
``u_hold_ctl`` keeps entries that never held a list, as after reset, from reporting.
The taken entry's valid bit falls at a take without a move.

Super-cell unit
---------------

``bz_super_cells`` (``u_encoder.u_super``) forms the super-cell field of every slot in
every payload. Word q holds rows 2q and 2q + 1, so it carries the upper or the lower
half of two cells. Lanes 0 to 3 and 8 to 11 belong to the left cell and lanes 4 to 7
and 12 to 15 to the right one, and words 0 and 1 give cells 0 and 1, words 2 and 3
cells 2 and 3. The word's energies are registered first in ``u_energy_reg``, with
masked lanes set to 0. The dead bits arrive late from capture's quarter select, so the
mask is applied ahead of this register and not ahead of the trees. From the register
an adder tree sums the eight energies of each half cell, and a compare tree finds the
highest energy of each half cell and its position. The half cells of an even word are
held. With the odd word that follows, the held sums are added in, and the peak of the
upper rows is kept unless the lower rows hold a strictly higher energy. The compare
trees keep the lower position of two equal energies in the same way, so the peak
follows the tie rule of the interface specification.

==================  =====  ===============================================================
Port                Dir    Meaning
==================  =====  ===============================================================
``energy_i``        in     capture's 16 energy registers, word q in c_q + 2
``dead_i``          in     lanes of the word masked by capture's copy of DEAD_MASK, taken
                           as energy 0
``quarter_i``       in     word index q of ``energy_i``
``valid_i``         in     ``energy_i`` holds a word after lock
``link_half_i``     in     ``cfg_i.shape.link_half``, loaded into ``u_link_half`` in every
                           cycle
``take_i``          in     cycle 18 of a slot, the encoder takes the slot's field
``field_o``         out    ``g_hold[2]``, the field of the slot in its cycle 18,
                           ``bz_super_field_t``, the cells on the full link, the four
                           codes in bits 31:0 and 0 above on the half link
``field_error_o``   out    with ``take_i``, a register of the unit failed parity while it
                           held the slot's data
``parity_hit_o``    out    a parity hit on a register of the unit in this cycle
``mismatch_o``      out    a triplicated register of the unit has a mismatch
==================  =====  ===============================================================

The table below gives the cycles in which each register holds the slot's data, from
the load to the next load, with c_q = q - 3.

=========  ======================================  ===========================================
Cycle      Register                                Contents
=========  ======================================  ===========================================
c_q + 3    ``u_energy_reg``, ``u_energy_ctl``      masked energies of word q
c_q + 4    ``u_half_reg``, ``u_word_ctl``          sums and peaks of the two half cells of
                                                   word q
2 to 3     ``u_held_reg``                          half cells of word 0, the upper halves of
                                                   cells 0 and 1
4 to 5     ``u_held_reg``                          half cells of word 2, the upper halves of
                                                   cells 2 and 3
2, 4       ``u_held_ctl``                          valid and word index of the word just held
3 to 6     ``g_cells[0].u_cells_reg``              cells 0 and 1
5 to 8     ``g_cells[1].u_cells_reg``              cells 2 and 3
5          ``u_cells_ctl``                         complete, the four cells are in place
6          ``u_cells_ctl``                         ready, the field is formed
6          ``u_link_half``                         LINK_HALF as SHAPE held it in cycle 5
7 to 10    ``g_hold[0].u_hold_reg``                the slot's field
11 to 14   ``g_hold[1].u_hold_reg``                the slot's field
15 to 18   ``g_hold[2].u_hold_reg``                the slot's field, on ``field_o``
=========  ======================================  ===========================================

In cycle 6 ``u_cells_ctl`` marks the cells ready, and the unit's ``bz_tmr_reg`` copy of
LINK_HALF, ``u_link_half``, selects the four cells or their codes from ``super_code`` of
``bz_pkg`` as the field enters ``g_hold[0]``. The copy is loaded in every cycle, so the
field is formed for the link that SHAPE held in cycle 5. Cycle 6 is the last cycle in
which ``g_cells[0]`` holds the slot's cells 0 and 1, because the next slot's word 1
replaces them at its end. Of the three bits of ``u_cells_ctl``, ``upper`` is set by the
combine of a word 1 and falls in a cycle without a word, ``complete`` is set by the
combine of word 3 only while ``upper`` is set, and ``ready`` follows ``complete`` one
cycle later.

The three hold entries form a chain that moves with every field, in cycle 6 of each
slot. The field of slot s enters ``g_hold[0]`` at the end of cycle 6 and moves on at
the end of cycles 10 and 14, when slots s+1 and s+2 form theirs, so it is in
``g_hold[2]`` at its take in cycle 18. That cycle is cycle 6 of slot s+3, so the chain
moves at the same edge and the taken entry is refilled. As in the best-choice unit,
the chain gives each take its own slot's field while every slot forms one field, which
holds from lock to the next reset. ``a_take_slot`` checks the taken field at every
take whose three fields before it were formed 12, 8 and 4 cycles earlier, with all
three reset lines of the unit high. ``a_field_reference`` compares every field formed
after words 0 to 3 in order with cells summed channel by channel from the unit's
inputs.

Every datapath register is a ``bz_par_reg`` with one parity bit per 32 bits, the
masked energies and the held half cells included. The valid bit and word index of each
stage and the hold-entry valid bits are a ``bz_tmr_reg``. The half cells of a word, the
held word, each cell pair and each hold entry carry an error flag inside their parity,
so a flip of the flag is seen too. A parity error travels with the data and exactly
the slot whose data failed is flagged. The held half cells are replaced with every
even word, and an odd word combines only with the even word of the cycle before, so a
corrupted partial sum never reaches a second slot.

==========================  ====  ==============  ============================================
Register                    Bits  Kind            Parity checked
==========================  ====  ==============  ============================================
``u_energy_reg``            256   ``bz_par_reg``  in cycle c_q + 3 with a word in it, the
                                                  hit sets the flag of the word in
                                                  ``u_half_reg``
``u_half_reg``              77    ``bz_par_reg``  in cycle c_q + 4 with a word in it, the
                                                  hit sets the flag of ``u_held_reg`` for an
                                                  even word and of the cell pair for an odd
                                                  one
``u_held_reg``              77    ``bz_par_reg``  in cycles 2 and 4, as the odd word adds it
                                                  in, the hit sets the flag of the cell pair
``g_cells[p].u_cells_reg``  49    ``bz_par_reg``  in cycle 6, as the field is formed, the hit
                                                  sets the flag of ``g_hold[0]``
``g_hold[i].u_hold_reg``    97    ``bz_par_reg``  in cycle 10 + 4i, as the chain moves, the
                                                  hit sets the flag of the next entry, or of
                                                  ``field_o`` for ``g_hold[2]``
``u_energy_ctl``            3     ``bz_tmr_reg``  none, copies compared in every cycle
``u_word_ctl``              3     ``bz_tmr_reg``  none, copies compared in every cycle
``u_held_ctl``              3     ``bz_tmr_reg``  none, copies compared in every cycle
``u_cells_ctl``             3     ``bz_tmr_reg``  none, copies compared in every cycle
``u_link_half``             1     ``bz_tmr_reg``  none, copies compared in every cycle
``u_hold_ctl``              3     ``bz_tmr_reg``  none, copies compared in every cycle
==========================  ====  ==============  ============================================

Each register is checked in the cycle that reads it, once for every word or field it
holds, so an upset is counted once. A register keeps its value until it is loaded
again, but an upset after the cycle that reads the value is overwritten unseen and
changes no frame, as in ``u_held_reg`` in cycles 3 and 5 or in ``g_cells[1]`` in cycles
7 and 8. ``g_hold[2]`` is checked as it leaves the chain at the move in cycle 18, not
at ``take_i``, which keeps ``take_i`` off ``parity_hit_o``. A hit there counts in
``parity_hit_o`` and raises ``field_error_o`` in the same cycle. ``field_error_o`` is
the error flag of ``g_hold[2]`` or its parity check while the entry is valid.
``u_hold_ctl`` keeps entries that never held a field, as after reset, from reporting.
At a take without a move, which only a relock or an upset control register can give,
the taken entry's valid bit falls, and a hit in a valid entry raises
``field_error_o`` without ``parity_hit_o``.

Decoder dense layer
-------------------

``bz_dec_dense`` is eight instances of ``bz_dec_dense_group``, one per filter f, with
the parity reports of the groups merged lowest group first. Group f computes the 16
values h'[16f + 4i + j] of its filter, one row i of four values in each of the four
cycles after the latents arrive, so a new slot can start every four cycles. It holds
the 256 weights and 16 biases of its values (``u_weight_bank`` and ``u_bias_bank``),
its own parity-checked copy of the latents, 64 multipliers of an 8-bit weight by a
6-bit latent, a ``bz_tmr_reg`` copy of ``dec_dense_shift`` and the triplicated valid,
row and suspect bits of every stage, so that no control net of one group leaves it.

==============================  ============================================  =====
Register                        Loaded with                                   Cycle
==============================  ============================================  =====
``u_latent_reg``, ``u_in_ctl``  the slot's latents, row 0 in use next         13
``u_product_reg``               the 64 products of row i                      14+i
``u_partial_reg``               two sums of eight products per value          15+i
``u_sum_reg``                   the sum of both and the bias EB of the value  16+i
``u_hidden_reg``                h' after ReLU, rounding, shift and clamp      17+i
==============================  ============================================  =====

Each register is loaded at the end of the cycle in the table, so row i of h' is on
``hidden_o`` in cycle 18+i. The latents are held for the four rows, and their parity
is checked in every row that reads them.

The layer shape reaches each group through its ``bz_tmr_reg`` ``u_shape``, a copy of the
LATENTS and DEC_FILTERS fields of SHAPE. The copy masks the parity errors of the
weights EW[n][k] with k >= K, which multiply a latent of 0, so such a weight sets no
suspect bit, makes no report and raises no event. The group drives ``used_o`` while its
filter is below D. For a group out of use, ``bz_dec_dense`` forces the four values to 0
behind ``u_hidden_reg`` and drops the group's suspect bit, parity report and parity
event, so that no word or register of the group reaches h' or a flag, whatever its
weights, biases and registers hold. The group's triplicated registers still report
their mismatches. Group 0 is always in use and gives the row and valid of ``hidden_o``.

The weight row is selected as in the encoder's dense layer. A group predicts the next
row from the row in use and loads it into four one-hot select registers
``g_output[j].select_q``, one beside the 16 multipliers of each output j. In the cycle
of use every copy is compared with the row in ``u_in_ctl``, and a wrong copy marks
that row suspect and counts as a parity hit. The bias of the row is selected by the
triplicated row of the second adder stage. The first failing weight of the row is
reported with its decoder address 256f + 64i + 16j + k, ahead of a failing bias in the
same cycle, from the group's ``bz_tmr_reg`` ``u_hit`` one cycle after its use. The
group's parity event is raised from the ``bz_tmr_reg`` ``u_parity_event`` in the same
cycle as the report, so that no path runs from the selects through the bank's parity
to the event merge.
``hidden_suspect_o`` covers one row. It is set when a weight or bias of that row
failed parity, a select copy was wrong, or a register holding the row, the latent
register included, failed parity.

Decoder
-------

``bz_decoder`` rebuilds the activation grid of every slot from its latents, sums the
squared differences to the slot's own activations and compares the sum with the two
reconstruction thresholds. It takes every slot after lock and has a fixed latency like
the encoder.

====================  ===============  ================================================
Module                Instance         Contents
====================  ===============  ================================================
``bz_dec_dense``      ``u_dense``      latent registers and the eight filter groups of
                                       the dense layer, one row of h' per cycle
``bz_dec_tconv``      ``u_tconv``      transposed convolution in scatter form, one grid
                                       step per cycle
``bz_dec_act_delay``  ``u_act_delay``  the slot's activations, carried from capture to
                                       the error stage
``bz_dec_error``      ``u_error``      squares of the completed rows, step sum,
                                       accumulator, RTHR banks and comparison
====================  ===============  ================================================

Cycle 0 is the cycle of the slot's word 3, and i (0 to 3) is the row of h' or the grid
step. Each stage loads its register at the end of the cycle in the table.

======  ===================================================================
Cycle   Stage
======  ===================================================================
2+i     activations of word i into the activation delay
13      latents into the latent registers of the dense groups
14+i    dense row i: products
15+i    dense row i: first adder-tree stage
16+i    dense row i: second adder-tree stage with the bias
17+i    dense row i: ReLU, rounding and clamp, ``hidden`` valid in 18+i
18+i    transposed convolution of h' row i: products
19+i    sums with the carried partial sums and TB
20+i    ReLU, rounding and clamp, ``grid`` step i valid in 21+i
21+i    squares of the completed rows of step i
22+i    sum of the step's 24 squares
23+i    accumulation, the slot's err complete at the end of cycle 26
27      comparison with RTHR[0] and RTHR[1]
28      ``rsp_o`` and ``err_q``
======  ===================================================================

Every layer shape runs on this table. Dense groups and transposed-convolution filters
past DEC_FILTERS give 0 in the same cycles as the others, as described in `Decoder dense
layer`_ and `Decoder transposed convolution`_.

Step i holds rows 2i-1, 2i and 2i+1. One of them is complete in step 0, two in steps 1
and 2, and all three in step 3. The error stage squares all 24 differences of a step and
sets those of incomplete rows to zero, so every step is the same sum. Step 0 clears the
accumulator, the slot's suspect bit is carried beside it in a ``bz_tmr_reg``, and its
parity is checked whenever it is read. The RTHR words are checked in cycle 27.

Word q of a slot arrives in cycle 2+q, and its rows 2q and 2q+1 are taken by the error
stage in cycles 21+q and 22+q (rows 6 and 7 both in cycle 24). The activation delay holds
20 word entries (``g_entry[e]``), each of two ``bz_par_reg`` rows (``g_row[r].u_row``)
with one parity bit per 32 bits, and the entry pointer ``u_write_entry``, a
``bz_tmr_reg`` that counts from 0 to 19 and wraps, one step in every cycle. A valid word
is written into the entry of the pointer, and the other entries are not loaded. The
three rows of grid step i are read one cycle early into the output registers
``g_out[r].u_out_reg``, so that the error stage takes them from flops: rows 2i and 2i+1
from the second entry after the pointer, written 18 cycles earlier, and row 2i-1 from
the first entry after it, written 19 cycles earlier and overwritten at the end of that
cycle. The reads are fixed offsets from the one pointer, so no read pointer is kept and
gaps between slots need no care. The delay takes 2,859 flops (2,560 in the entries, 80
entry parity bits, 204 in the output registers and 15 in the pointer), and only the
entry written and the output registers are loaded in a cycle.
Five slot entries written in turn would need a read select that depends on the slot
phase as well as on the write pointer, because a slot is read while the fourth and the
fifth slot after it are written.

Parity is formed when a row is written and checked when it is read. The verdict of the
read travels with the row in its output register, whose own parity is checked at the
output, and ``error_o`` flags each of the three rows on its own. A flagged row marks the
slot suspect only where the error stage uses it, and the error stage raises the
parity-hit event of such a use from a ``bz_tmr_reg`` one cycle later, so no path runs
from the activation delay's parity to the event merge. The pointer's mismatch reaches
``events_o.tmr_mismatch`` through ``tmr_mismatch_o``.

The units register their own parity reports, and ``bz_decoder`` merges them into its
``bz_tmr_reg`` ``u_hit``, one per cycle, the dense layer first, then the transposed
convolution, then the thresholds. A report that is not taken is made again at the next
use of its word. The datapath runs whether the decoder is enabled or not. While
``decoder_enabled(cfg_i)`` is low, ``param_hit_o``, the suspect bit of ``rsp_o`` and
``events_o.dec_parity_hit`` are held at zero. The report register is gated at its input
and at its output, so no report leaves in the first disabled cycle.
``events_o.tmr_mismatch`` covers every triplicated register of the decoder in every
state, and ``events_o.parity_hit`` stays zero.

Decoder transposed convolution
------------------------------

``bz_dec_tconv`` computes the transposed convolution in scatter form. Row i of h'
arrives in cycle 18+i, and each of its 32 values is multiplied by all nine weights of
its filter in that cycle. The weights are the same in every cycle, so no weight select
is needed. A product of value column j and tap TW[f][u][v] belongs to grid row 2i-1+u
and grid column 2j-1+v, so row i adds to the three rows 2i-1, 2i and 2i+1 of grid
step i. Row -1 and column -1 are dropped, and the three multipliers of each filter
that would feed column -1 are left out.

Each of the eight ``bz_dec_tconv_filter`` instances (``g_filter[f].u_filter``) holds
the nine weights of its filter in ``u_weight_bank`` and the multipliers and product
registers of its four values. In the sums cycle a filter adds its products per tap row
and grid column, which is one or two products, and eight column slices
(``g_column[c]``) add the partial sums of the eight filters. The whole sum of a pixel,
at most 16 products with the bias or the carry, is formed in that one cycle. Each slice
also requantizes its three pixels with its own ``bz_tmr_reg`` copy of
``dec_conv_shift`` (``u_shift``).

==========================================  =====  =========================================
Stage                                       Cycle  Registers
==========================================  =====  =========================================
products of row i                           18+i   ``g_products[j].u_products_reg`` in each
                                                   filter, ``u_side_products``
rows 2i-1 and 2i summed, row 2i+1 carried   19+i   ``u_sums_reg`` and ``u_carry_reg`` in
                                                   each slice, ``u_side_sums``,
                                                   ``u_carry_suspect``
ReLU, rounding, shift and clamp             20+i   ``u_out_reg`` in each slice,
                                                   ``u_side_out``
==========================================  =====  =========================================

Grid step i is on ``grid_o`` in cycle 21+i. Row 2i takes the bias TB from
``u_bias_bank``. Row 2i+1 also takes the bias and is kept in ``u_carry_reg`` as the
carried partial sum, which step i+1 adds to its own products of row 2i+1. At step 3 the
carry is row 7 itself and is requantized directly. Row -1 of step 0 and row 2i+1 of
steps 0 to 2 are not complete and read 0. The rows of a slot must arrive in consecutive
cycles, because a carry is kept for one cycle only. The carry is cut off at step 0, so
that the carry of the previous slot or of an idle cycle reaches neither a sum nor a
parity check.

The parity of a carry is checked by the step that completes its row, in the sums cycle
of step i+1 or in the output cycle of step 3. Beside the carry, ``u_carry_suspect``
holds the suspect bit of the step that made it (its row of h', the weights, the bias
and the product registers) without the carry that this step consumed itself. A suspect
row of h' therefore flags its own step and the next step of the slot, and no later one.
A weight that fails parity in the products cycle flags its step and, through the
carry, the next one, and the bias is checked in the sums cycle. The unit reports the
first failing weight ahead of the bias from its ``bz_tmr_reg`` ``u_param_hit``, one
cycle after the use.

Each filter holds a ``bz_tmr_reg`` copy of DEC_FILTERS (``u_shape``). A filter at or
past D passes 0 to the column slices behind its product registers and masks the parity
of its weights and product registers, so TW of that filter and its products reach
neither a pixel nor a flag. Its values of h' are 0 already from the dense layer. TB is
used in every shape.

Local copies of settings and selects
------------------------------------

A setting or select that reaches many lanes is copied next to its loads, to keep its
net short after placement. Every filter of the convolution (``bz_conv_filter``) holds
its own ``bz_tmr_reg`` of ``conv_shift``, and every capture lane its own of
``act_shift``. Every capture lane also keeps one ``bz_tmr_reg`` copy of the quarter
of the word in its input register (``u_input_quarter``), which selects its pedestal,
gain and threshold words inside the lane. The copy is loaded with
the slot phase, which is the quarter of the next cycle because the phase steps by
one in every cycle after lock. For the same reason ``bz_encoder`` keeps a
``bz_tmr_reg`` of the phase, loaded with the phase plus one, for the enables of its
energy-sum and alignment registers and for the shift of its slot side-band. Before
lock this copy reads 1, and nothing is in flight.

The copies load in every cycle, so a setting copy follows the register file one
cycle late. Settings change only outside the run state, where the frames in flight
are suspect. An upset in one flop of a copy is outvoted and repaired at the next
edge like that of any other triplicated register, and it raises ``tmr_mismatch``.

Every filter unit of the convolution, ``u_encoder.u_conv.g_filter[u].u_filter``, holds
a ``bz_tmr_reg`` ``u_shape`` of {CONV_STRIDE, CONV_FILTERS}, loaded from ``cfg_i.shape``
in every cycle. It drives the unit's window select, its weight and bias select and the
forcing of its outputs to 0, and it masks the parity errors of the words that the unit
does not read.

The convolution's line buffer holds both grid rows of the previous word, so the window
of step q spans grid rows 2q-2 to 2q+1. It is cleared after row 3 and in cycles without
activations, so that row 0 reads its zero padding from it at stride 2. Its parity is
checked on every row. Each multiplier input of units 0 to 5 has a 2:1 select between
its stride-2 and its stride-1 window position, both fixed by the lane. At stride 1,
units 1 to 5 read the weights and bias of filter u div 3 in place of their own through
a second 2:1 select, so units 1 and 2 read filter 0 and units 3 to 5 filter 1. These
words stay in the banks of units 0 and 1 and reach the other units through ports of
``bz_conv_filter``, together with their parity errors. Units 6 and 7 have no stride-1
lane and no select. The selects add one 2:1 level in front of the multipliers, and
every output leaves in the same cycle as before.

A unit reports a parity error only for a word that it reads in the step, which is one
of its own words while its filter is in use, or at stride 1 a word of filter 0 or 1 in
steps 1 to 3. ``bz_conv`` gathers the errors of all units at the address of each word,
so a filter-0 word that fails parity in unit 2 is reported at its own address. The
outputs of a unit not in use, and at stride 1 every output of step 0, are set to 0 in
front of ``u_out_reg``. The rows of the products, sums and requantization stages come
from the side-band registers of ``bz_conv``. The product, sum and output registers of a
unit not in use still flag the slot when they fail parity.

Each dense slice ``u_encoder.u_dense.g_latent[k].u_latent`` holds a ``bz_tmr_reg``
``u_shape`` of {CONV_STRIDE, CONV_FILTERS, LATENTS}, which forces the latent to 0 when
k >= K and masks the slice's weight, bias and select errors to the lanes and steps in
use. The scorer holds one ``bz_tmr_reg`` ``u_encoder.u_scorer.u_shape`` of LATENTS,
which zeroes the distances of the latents not in use and masks their MEAN and IV
errors. Both load ``cfg_i.shape`` in every cycle.

The decoder's layer shape is copied into every unit that it gates. Each dense group
``u_decoder.u_dense.g_group[f].u_group`` holds a ``bz_tmr_reg`` ``u_shape`` of
{LATENTS, DEC_FILTERS}, which masks its weight errors to the latents in use and tells
``bz_dec_dense`` whether the group is in use. Each transposed-convolution filter
``u_decoder.u_tconv.g_filter[f].u_filter`` holds a ``bz_tmr_reg`` ``u_shape`` of
DEC_FILTERS, which gates its partial sums and parity errors. Both load
``cfg_i.shape`` in every cycle.

Trigger framer
--------------

The framer assembles the body of a slot's frame (data, idle or training) and its
CRC-8 combinationally in cycle 30 and loads the 128-bit result into four 32-bit word
registers. Word w holds frame bits 127-32w down to 96-32w. A word sequencer then
moves one word per cycle into the output register that drives ``trig_data_o``, word
0 in cycle 32. The training step of the next request is prepared a cycle ahead, so
that the PRBS generator and the training counters stay off the CRC path.

Every framer register is a ``bz_tmr_reg``.

======================  ========================================================
Register                Contents
======================  ========================================================
``u_pending``           link resets in flight, one tap per cycle
``u_upcoming``          training step of the next request: mode, frames left,
                        PRBS state
``u_format``            TRIG_PAYLOAD, LINK_HALF and LATENT_BITS, loaded in every
                        cycle
``u_train``             training state after the last request, training flag
``g_frame[w].u_word``   frame word w, loaded with each request
``u_link``              word sequencer: loaded, word index, valid and first
``u_out``               output register, reset to zero
``u_events``            training-frame and suspect-frame events
======================  ========================================================

The framer keeps its own ``bz_tmr_reg`` ``u_format`` of TRIG_PAYLOAD, LINK_HALF and
LATENT_BITS, loaded from ``cfg_i.trig_payload`` and ``cfg_i.shape`` in every cycle. In
cycle 30 the copy selects the latent field and the frame width, and every format goes
through one CRC-8 tree. The LATENT_BITS packing applies to the latents only. With
TRIG_PAYLOAD 1 or 2 the request's 96 bits form the latent field unchanged on the full
link, and on the half link its low 32 bits (list entries 0 and 1, or the four codes)
form it alone. The two payloads share one path, so the super cells add nothing to the
cycle-30 logic. A payload of 3, which only a double upset of the copy can give, is
packed as the latents.
A half frame's 56 body bits enter it with 64 zero bits in front, which leave the CRC
at its initial value 0. The word registers are loaded once per slot, with the
request, so the format of a frame cannot change between its words. The framer holds
no copy of LATENTS, because the latents from K on arrive as 0, and a LATENT_BITS code
above 4, which only a double upset of the copy can give, leaves the latent field 0. On the half link
word w holds frame bits 63-16w down to 48-16w in its low 16 bits and 0 in its upper
16 bits, and the word sequencer is the same for both formats. The PRBS-7 generator
gives 96 bits per step and the state after the first 32 of them as well, and the
training step takes the state that matches the format of the request.

The frame words and the output register follow the CRC-8, where a parity check could
only count an upset and the frame would still leave with the flipped bit. With
triplication a single upset is outvoted and repaired at the next edge, and it is
counted in TMR_CORRECTED. The frame leaves unchanged, so its suspect bit and CRC-8
describe the frame on the link. The framer reports no parity hits. The word voters
add one gate level in front of the word select into ``u_out``.

Readout
-------

The accept controller, the derandomizer and the serializer take the readout's own
reset ``readout_rst_ni``, so a readout recovery empties the derandomizer, drops the
word on the link and starts the serializer at a header. Three registers of the accept
controller take the hard reset ``rst_ni`` alone, because they must survive the
recovery. All are ``bz_tmr_reg``.

==================================  =======  ===============================================
Register                            Reset    Contents
==================================  =======  ===============================================
``u_queue``                         readout  write and read pointers, entries in use, full
``g_descriptor[e].u_descriptor``    readout  pending, ready, no data, event number, drops
``u_event_number``                  hard     event number of the next accept
``u_owed``                          hard     records owed, and whether the readout was in
                                             reset in the cycle before (``recovering``)
``u_lost``                          hard     lost records not yet sent as events
==================================  =======  ===============================================

The count of records owed rises with every accept that takes an entry or counts a drop,
and falls when a trailer is transferred. Accepts in the reset cycles see an empty queue,
so they count as taking an entry and are owed like any other. In the first cycle after the reset (``restart``, ``recovering`` set
and the reset released) the count moves to ``u_lost`` and the new count starts from
the accept of that cycle. ``lost_o`` is high in every cycle in which ``u_lost`` holds
an event or one arrives, and ``u_lost`` keeps the rest. A drop beyond the per-entry
count joins the same queue, so two lost records never meet in one cycle of the
event counter. The count and the queue are ``OwedWidth`` (20) bits wide. The owed
count is at most nine times 65,536 (eight entries and the record being sent, each with
its drops), and their sum never grows while the queue is not empty, since it sends one
event per cycle and gains at most one.

``held_o`` is high while an entry is in use, taken from the voted ``u_queue``. The
watchdog reads it in place of the descriptors, so a stuck serializer with entries held
counts for READOUT whatever ``ro_ready_i`` does.

A grid recovery resets the latency buffer's read sequencer but not the readout. When
the buffer stops a copy, it sends ``rd_rsp_i.cut``. ``bz_derand`` completes the copy with
``copy_cut_o``, and also cuts a copy that still misses rows when the next request
leaves, because a grid recovery can fall between the two. The accept controller then
marks the entry ready with no data, so it sends a no-data record with its own event
number. The serializer copies ``meta.unsync`` into header bit 25 of a data record.

Assertions in ``bz_readout`` check that the owed count equals the records held by
the pending descriptors with their drops plus what the serializer has left of its
record, in every cycle outside ``restart``, and that the link, throttle, ``held_o``
and the read request are low in the readout's reset. ``bz_serializer`` checks that
every word after a reset or a trailer carries ``ro_first_o``. ``make formal-accept``
proves the accept controller against ``bz_accept_check`` by k-induction, with
readout recoveries of up to four cycles at any time: occupancy, throttle,
``held_o``, the decisions, the entries and their order, no-data marks including cut
copies, the event number, the owed count and the lost queue. The sum over the
entries is left to simulation, because it keeps the induction from completing.

Score histogram
---------------

``bz_score_hist`` (``u_hist`` in ``bz_top``) sits beside the trigger path. It takes the
slot grid and the snapshot command from the timing unit, the score from the encoder in
cycle 18, err with the decoder's response in cycle 28 and the framer's request in cycle
30, and answers the register file's reads of the frozen bank. It drives nothing that
the trigger path, the buffer or the readout uses.

The unit bins the selected value as soon as it arrives and keeps only the 5-bit bin.
The score of a slot arrives in cycle 18, which is phase 1 like cycle 30, so the bins of
the three slots between them wait in a chain of three ``bz_par_reg`` registers that
advances in phase 1. The bin of err is loaded in cycle 28 and read two cycles later.
Each bin register carries a sticky error bit beside the bin, set when the register
before it failed parity, so a hit is not lost when the bin moves on with good parity.
The request in cycle 30 takes ``present`` and ``suspect`` from ``trig_req_i``, because
only then is the slot's suspect bit final, and picks the bin of the source in the
active bank's setting.

=====  =========================================  ===========================================
Cycle  Register                                   Contents
=====  =========================================  ===========================================
18     ``g_score_bin[0].u_bin_reg``               bin of the slot's score, error bit clear
22     ``g_score_bin[1].u_bin_reg``               the same bin, one slot on
26     ``g_score_bin[2].u_bin_reg``               the same bin, read by the request in 30
28     ``u_err_bin_reg``                          bin of the slot's err, read in 30
30     ``u_request``                              valid, bank, word and parity hit of the
                                                  update
31     ``u_update``, ``update_code_q``            valid, bank and word, and the codeword read
32     ``bank_q[b][w]``, ``u_marks``              the word written, or its mark set
=====  =========================================  ===========================================

Each register is loaded at the end of the cycle in the table. In cycle 30 the request
forms the word to update: the bin, or EXCLUDED (word 32) for a suspect frame, the error
source with the decoder disabled, a bin register error or a bin marked in the active
bank. A frame sent to a marked EXCLUDED starts no update. In cycle 31 the word is read
from the bank into ``update_code_q``, which holds the codeword as it is stored. In cycle
32 it is decoded and corrected, incremented with saturation and encoded again, and the
result is written at the end of the cycle, so the count is a codeword in every register
it passes and an upset between the read and the write is corrected like one in the
bank. An uncorrectable word sets its mark instead. One update starts per slot and it
ends in phase 3, so two updates never touch a word at the same time and no bypass is
needed. The events of the update and of the request are raised from the ``bz_tmr_reg``
``u_events`` one cycle later.

The banks are ``bank_q[b][w]``, 66 words of 30 bits in flops with data in bits 23:0, as
``bz_secded_enc #(24)`` forms them, below the size that the RAM wrapper maps to
macros. The all-zero word is a codeword of count 0, so a clear writes zero to every
word of a bank in one cycle. The marks are the ``bz_tmr_reg`` ``u_marks``, bit 33b + w
for word w of bank b.

A swap takes place in phase 1 of a slot after lock, when ``cmd_i.snapshot`` is high and
the active setting has HIST_SNAPSHOT set, or when the triplicated ``u_swap_request`` is
set. The host's swap command and a difference between ``cfg_i.hist_setup`` and the
active setting set the request, and the swap clears it. At the end of the swap cycle
the active-bank pointer ``u_active`` flips, the new active bank and its marks are
cleared, ``u_seq`` increments, ``u_last`` latches the active setting and the crossing
and period numbers of ``slot_i``, and the active setting ``u_setup`` loads
``cfg_i.hist_setup``. The request of cycle 30 in the same cycle still names the old
bank, and its update writes that bank after the swap.

The host's read takes the word named by ``hist_req_i.word`` from the frozen bank,
decodes it and sets ``uncorrectable`` for a double error or a mark, all
combinationally in the cycle of the bus request, so the register file registers it
like any other read. Each frozen word is decoded by its own ``bz_secded_dec`` ahead of
the word select, because a single decoder behind the select left too little of the
cycle for the register file's read multiplexer. ``hist_rsp_o`` also carries ``u_seq`` and ``u_last``.

======================  ========================================================
Register                Contents
======================  ========================================================
``u_setup``             setting of the active bank, ``bz_hist_setup_t``
``u_active``            index of the active bank
``u_seq``               HIST_SEQ
``u_swap_request``      swap requested by the host or by a setting change
``u_last``              latched setting, crossing and period of the frozen bank
``u_marks``             uncorrectable marks of both banks
``u_request``           update request of cycle 30
``u_update``            update control of cycles 31 and 32
``u_events``            corrected, uncorrectable and parity-hit events
======================  ========================================================

All of these are ``bz_tmr_reg`` and reset by ``rst_ni``. The banks are reset to zero
as well. ``bin_reg`` registers and ``update_code_q`` are not reset, and a bin register
with bad parity after reset holds no frame's bin, so it is not counted.

Watchdog
--------

``bz_watchdog`` (``u_watchdog`` in ``bz_top``) watches five conditions and resets the
units of a scope for four cycles when one of them has held for its bound. It is reset by
``rst_n`` alone, so no recovery touches it. Its inputs are the block's ``fe_valid_i``,
``fe_first_i``, ``trig_first_o``, ``ro_valid_o`` and ``sda_oe_o``, the command pulses of
the timing unit, capture's verdict ``bz_verdict_t`` (``verdict``, cycle 2), the framer's
request of cycle 30, the round pulses of both stores and ``held_o`` of the readout, which
the accept controller drives from a register while any derandomizer entry is in use.
The timing unit's ``slot_o`` is read by an assertion only.

The watchdog keeps its own record of the grid in ``u_record`` rather than reading
``slot_o``, so that a phase counter moved by a multiple upset cannot hide its own fault.
It locks on the first cycle with ``fe_valid_i`` and ``fe_first_i`` high, exactly like the
timing unit, and steps its phase in every cycle after. A grid recovery clears the record
from the cycle after its request to its last reset cycle, so the record relocks in the
same cycle as the timing unit once the reset has ended. The record also counts the slots
since the lock up to 9 and notes whether ``fe_valid_i`` was high in any cycle of the
current and of the previous slot.

Monitors
~~~~~~~~

With cycle 0 the cycle of word 3 at the ports, the monitors sample as follows.

=======  =============================================  ==================  =================
Monitor  Sampled                                        Counted             Trip
=======  =============================================  ==================  =================
FRAME    ``trig_first_i`` in every cycle from cycle 32  nothing, bound one  the cycle of the
         of slot 0, the delayed verdict and the         occurrence          violation
         request of cycle 30 in cycle 34
LOCK     ``verdict_i`` in phase 1 of slot s+1 with      slots, one step in  phase 1 after the
         ``fe_valid_i`` over the four cycles of         phase 1             64th slot
         slot s
SCRUB    ``store_status_i[i].round`` and the store's    cycles per store    5,120th cycle
         enable, in every cycle
READOUT  ``held_i`` and ``ro_valid_i`` in every cycle   cycles              1,024th cycle
I2C      ``sda_oe_i`` in every cycle                    cycles              2^21st cycle
=======  =============================================  ==================  =================

FRAME compares ``trig_first_i`` with the record's phase 3 from phase 3 of slot 8, which
is cycle 32 of slot 0. ``u_verdicts`` shifts in the verdict's present bit in phase 1 of
every slot from slot 1 on and keeps eight of them, and it registers the present bit of
the framer's request in every phase 1. In phase 1 of slot s+9, which is cycle 34 of slot
s, the oldest verdict is that of slot s and the request registered one slot earlier is
that of cycle 30 of slot s. A present verdict with a request without a frame trips FRAME.
A missing verdict counts as no frame for LOCK.

The counted monitors are ``bz_wd_monitor`` instances. The count holds the number of
steps before the current one in which the condition held, and the monitor trips when the
condition holds in a step while the count is one less than the bound. The count is
cleared in a step without the condition, at the trip, while the monitor's WATCHDOG bit
is clear, and while its scope has a trip waiting or a recovery requested or in reset,
that is from the cycle after the trip to the last reset cycle. LOCK is also cleared
while the record is unlocked. FRAME and LOCK share the grid scope, so a trip of either
masks both until the grid recovery has ended.

Recovery sequencer
~~~~~~~~~~~~~~~~~~

``u_sequencer`` runs one recovery of the grid, the two stores and the readout at a time
and the I2C recovery beside it. A trip in cycle t requests its scope in cycles t+1 to
t+4, and each line flop of the scope loads the inverted voted request, so the scope's
lines are low in cycles t+2 to t+5. Trips that arrive while a request is active wait in
``waiting``. In the last request cycle the lowest waiting scope in the order grid, store,
decoder store, readout starts, so its lines are low from the cycle after the previous
recovery's last reset cycle. A trip in the last reset cycle of another recovery finds
the sequencer idle and starts like any other, with its lines low from t+2 and one cycle
with all lines high in between.

==========  ==========================  ===============================================
Cycle       Register or output          Contents
==========  ==========================  ===============================================
t           ``events_o.wd_*``           trip of a monitor, from the voted count and the
                                        inputs of the cycle
t+1 to t+4  ``u_sequencer``             request of the scope (``active``, ``scope``,
                                        ``step`` 0 to 3)
t+2 to t+5  ``recover_no``,             the scope's lines low, one flop per copy, and
            ``u_sequencer.held``        their triplicated image
t+2         ``events_o.sefi_recovery``  first reset cycle, counted once
            or ``i2c_timeout``
t+2         ``status_o.restoring``      set for a store or grid recovery
t+2         ``status_o.unsync``         set for a grid recovery
t+6         ``bz_wd_monitor``           first cycle counted again after the recovery
==========  ==========================  ===============================================

The training pulse, the slot flag and TAG_UNSYNC are formed in ``u_tag``. A grid recovery
sets ``unsync`` and ``relock`` and clears the record of both counter resets. In phase 1
of every slot the slot is flagged when TAG_UNSYNC is set and the crossing-counter reset
and the period reset have not both been seen after the recovery, counting the pulses of
``cmd_i`` in that cycle, and TAG_UNSYNC clears with the slot that completes the pair.
``status_o.tag_unsync`` is that flag in phase 1 and its registered copy in the other
three phases, so it is valid with ``slot_o.crossing``. ``status_o.train`` is high in the
first locked cycle after ``relock`` was set, phase 1 of slot 0, and clears ``relock``. A
hard reset clears all of them.

``u_restoring`` holds for each store the number of round pulses it still owes, 0 to 2,
and the store is restoring while its count is not 0. While a grid recovery waits or
runs, the count of each enabled store is set to 2. The stores keep sweeping through
that recovery, so the first pulse after it may end a round that began before it. While the
store's own recovery waits or runs, the count is raised to at least 1, because the
sweep restarts from word 0 and its first pulse ends a full round. Outside both, each
round pulse lowers a count that is not 0 by one. A disabled decoder store keeps its
count through a grid recovery, and a pulse from it in that time pays nothing either.
The count is written from cycle t+1, so the state reads 1 from cycle t+2, and a pulse
in the last reset cycle pays nothing.

A store recovery keeps a count of 2. Lowering it to 1 would also be safe, because the
first round after the store recovery is full and later than the grid recovery, but
the rule stays simpler at the cost of one more round in that rare case.

All registers are ``bz_tmr_reg`` and reset by ``rst_ni``. The line flops are
``g_line[s].g_copy[k].value_q``, reset to 1 by ``rst_ni[k]``.

==============================  ================================================================
Register                        Contents
==============================  ================================================================
``u_record``                    locked, phase, slots since lock (saturated at 9), ``fe_valid_i``
                                seen in the current and in the previous slot
``u_verdicts``                  present bits of the last eight verdicts and the framer's
                                present bit of the last request
``u_lock.u_count``              LOCK count, in slots
``g_scrub[i].u_scrub.u_count``  SCRUB count of store i, 0 the encoder's and 1 the decoder's
``u_readout.u_count``           READOUT count
``u_i2c.u_count``               I2C count
``u_sequencer``                 waiting trips, the running recovery (``active``, ``scope``,
                                ``step``), the I2C recovery (``i2c_active``, ``i2c_step``), the
                                lines' image ``held`` and the recovery events
``u_tag``                       TAG_UNSYNC (``unsync``), the resets seen since the recovery,
                                the slot's flag (``slot_unsync``) and the pending training
                                pulse (``relock``)
``u_restoring``                 round pulses each store owes before it stops restoring
==============================  ================================================================

The bounds are parameters, so that the unit test and the proof can use small ones.

================  ==============================  =======================
Parameter         Default                         Meaning
================  ==============================  =======================
``LockBound``     ``LockBoundSlots`` (64)         LOCK bound in slots
``ScrubBound``    ``ScrubBoundCycles`` (5,120)    SCRUB bound in cycles
``ReadoutBound``  ``ReadoutBoundCycles`` (1,024)  READOUT bound in cycles
``I2cBound``      ``I2cBoundCycles`` (2^21)       I2C bound in cycles
================  ==============================  =======================

Checks and proofs
~~~~~~~~~~~~~~~~~

Assertions at the end of ``bz_watchdog`` check that each voted line is low for exactly
four cycles and moves only at a clock edge, that every line flop equals the vote again
one cycle after it differs, that a recovery starts only after a trip of an enabled
monitor and two cycles after it when the sequencer is idle, that no two of the first
three kinds are low at once, that TAG_UNSYNC is set only by a grid recovery and a
restoring state only by a recovery of its store or of the grid, and that an owed count
stays at most 2 and falls only by one at a round pulse outside those recoveries. Each
``bz_wd_monitor`` checks its trip against a plain count of the steps.

The unit test ``dv/unit/watchdog`` runs the watchdog with bounds of 5 slots and 40, 24
and 32 cycles against a cycle model of the rules and checks every output in every cycle.
Its scenarios hold each cause for one cycle less than the bound and for the bound,
repeat a persisting cause, trip all five monitors in one cycle and one during another
recovery, clear each enable bit, run TAG_UNSYNC through both command orders and a
recovery while it is set, and flip single copies of every register and line flop under
traffic. Further scenarios check the restoring state after a grid recovery with round
pulses in its last reset cycle and in the cycle after it, with the decoder enabled and
disabled, a store recovery with one and with two rounds owed, a round pulse of a
disabled decoder store during a grid recovery, and a flip of every copy and bit of the
owed counts while both stores restore. ``make formal-watchdog`` proves
with bounds of 2 slots and 3, 3 and 4 cycles, unbounded by property-directed
reachability, that each monitor trips exactly when its condition has held for its bound,
that every recovery holds its lines low for four cycles starting two cycles after its
trip or after the recovery before it, and that each store's restoring state matches a
reference of the rounds owed.

Unit ports
----------

Every unit has ``clk_i`` and ``rst_ni[2:0]`` and drives ``events_o``
(``bz_events_t``, zero in unused fields), which ``bz_top`` ORs into the event
input of ``bz_seu_mgr``. A unit with state inside and outside a recovery scope also
takes the scope's reset on a 3-bit port of its own (`Resets`_).

=====================  =========================================================================
Module                 Other ports
=====================  =========================================================================
``bz_timing``          ``grid_rst_ni``, ``fe_valid_i``, ``fe_first_i``, ``fc_valid_i``,
                       ``fc_data_i``, ``cfg_i``, ``slot_o``, ``cmd_o``, ``cal_pulse_o``,
                       ``snap_crossing_o``, ``snap_period_o``
``bz_encoder``         ``fe_valid_i``, ``fe_first_i``, ``fe_data_i``, ``slot_i``, ``cfg_i``,
                       ``wd_i``, ``param_wr_i``, ``param_hit_o``, ``lb_wr_o``,
                       ``lb_meta_wr_o``, ``trig_req_o``, ``verdict_o``, ``dec_latents_o``,
                       ``dec_act_o``, ``dec_rsp_i``, ``hist_score_o``
``bz_decoder``         ``cfg_i``, ``latents_i``, ``act_i``, ``param_wr_i``, ``param_hit_o``,
                       ``rsp_o``
``bz_trig_framer``     ``cmd_i``, ``cfg_i``, ``train_i``, ``trig_req_i``, ``throttle_i``,
                       ``trig_valid_o``, ``trig_first_o``, ``trig_data_o``, ``training_o``
``bz_weight_store``    ``hard_rst_ni``, ``cfg_i``, ``enable_i``, ``ws_req_i``, ``ws_rsp_o``,
                       ``status_o``, ``param_hit_i``, ``param_wr_o``
``bz_latency_buffer``  ``grid_rst_ni``, ``read_rst_ni``, ``slot_i``, ``lb_wr_i``,
                       ``lb_meta_wr_i``, ``rd_req_i``, ``rd_rsp_o``
``bz_readout``         ``readout_rst_ni``, ``slot_i``, ``cmd_i``, ``cfg_i``, ``rd_req_o``,
                       ``rd_rsp_i``, ``throttle_o``, ``held_o``, ``ro_valid_o``, ``ro_ready_i``,
                       ``ro_first_o``, ``ro_last_o``, ``ro_data_o``
``bz_i2c_target``      ``scl_i``, ``sda_i``, ``i2c_addr_i``, ``sda_oe_o``, ``reg_req_o``,
                       ``reg_rsp_i``
``bz_regfile``         ``reg_req_i``, ``reg_rsp_o``, ``cfg_o``, ``ws_req_o``, ``ws_rsp_i``,
                       ``ws_status_i``, ``dec_ws_req_o``, ``dec_ws_rsp_i``,
                       ``dec_ws_status_i``, ``wd_status_i``, ``locked_i``, ``throttle_i``,
                       ``training_i``, ``snap_crossing_i``, ``snap_period_i``,
                       ``counters_i``, ``sticky_i``, ``clear_counters_o``,
                       ``sticky_clear_o``, ``hist_req_o``, ``hist_rsp_i``
``bz_seu_mgr``         ``events_i``, ``clear_counters_i``, ``sticky_clear_i``, ``counters_o``,
                       ``sticky_o``
``bz_score_hist``      ``slot_i``, ``cmd_i``, ``cfg_i``, ``score_i``, ``dec_rsp_i``, ``trig_req_i``,
                       ``hist_req_i``, ``hist_rsp_o``
``bz_watchdog``        ``cfg_i``, ``fe_valid_i``, ``fe_first_i``, ``slot_i``, ``cmd_i``,
                       ``trig_first_i``, ``trig_req_i``, ``verdict_i``, ``store_status_i``
                       (``bz_ws_status_t [NumStores-1:0]``, 0 the encoder's store),
                       ``held_i``, ``ro_valid_i``, ``sda_oe_i``, ``recover_no``
                       (``logic [NumScopes-1:0][2:0]``, indexed by ``scope_e``),
                       ``status_o`` (``bz_wd_status_t``)
=====================  =========================================================================

``counters_o`` is ``logic [NumCounters-1:0][CounterWidth-1:0]`` and ``sticky_o``
and ``sticky_clear_i`` are ``logic [NumSticky-1:0]``, both indexed by the
enumerations in ``bz_pkg``.

The nets between the decoder, its store and the register file are named in
``bz_top`` as follows.

=================  ====================  ==========================================
Net                Type                  From, to
=================  ====================  ==========================================
``dec_latents``    ``bz_dec_latents_t``  ``u_encoder`` to ``u_decoder``
``dec_act``        ``bz_dec_act_t``      ``u_encoder`` to ``u_decoder``
``dec_rsp``        ``bz_dec_rsp_t``      ``u_decoder`` to ``u_encoder``
``dec_param_wr``   ``bz_param_wr_t``     ``u_dec_store`` to ``u_decoder``
``dec_param_hit``  ``bz_param_hit_t``    ``u_decoder`` to ``u_dec_store``
``dec_ws_req``     ``bz_ws_req_t``       ``u_regfile`` to ``u_dec_store``
``dec_ws_rsp``     ``bz_ws_rsp_t``       ``u_dec_store`` to ``u_regfile``
``dec_ws_status``  ``bz_ws_status_t``    ``u_dec_store`` to ``u_regfile``
=================  ====================  ==========================================

The watchdog's nets in ``bz_top`` are these.

=============  ==============================  =============================================
Net            Type                            From, to
=============  ==============================  =============================================
``verdict``    ``bz_verdict_t``                ``u_encoder`` to ``u_watchdog``
``held``       ``logic``                       ``u_readout`` to ``u_watchdog``
``recover_n``  ``logic [NumScopes-1:0][2:0]``  ``u_watchdog`` to the scope resets
``wd_status``  ``bz_wd_status_t``              ``u_watchdog`` to ``u_encoder``, ``u_framer``
                                               (``train``) and ``u_regfile``
=============  ==============================  =============================================

The register file sends a load or readback to one store only, with the address
within that store (PARAM_ADDR less 4,096 for the decoder's). It keeps a count of the
readbacks outstanding at each store and the store of the newest one, and takes a
response only when it is the last one outstanding from that store. Each store answers
its own readbacks in order, so an older answer never overwrites a newer one, whichever
store answers first. The run state is entered with the mode that the same cycle's
write leaves, so that an ANOMALY_MODE write in the cycle that the stores go idle still
waits for DEC_SWEPT. A store's status shows a load only from the edge after the store
copies it from the port, so the run state also waits while a load is taken in the
same cycle or is still on ``ws_req_o`` or ``dec_ws_req_o``.

A request to a store stays on ``ws_req_o`` or ``dec_ws_req_o`` until that store's
``ready`` is high. While it waits, a further load to the same store is refused and
counted in REFUSED_WRITES with PARAM_ADDR unchanged, and a readback from it is not made
and clears PARAM_STATUS bit 1. A store is held off for longer than an I2C byte only by a
fault, so neither happens in normal operation. While a store's bit of
``wd_status_i.restoring`` is set and that store is idle with no answer on its port, it
owes no answer, so its count of outstanding readbacks is set to one for a readback still
waiting on the port and to zero otherwise. A readback lost to the recovery therefore
never blocks a later answer. The run request is also held while the encoder's store, or
the decoder's store with the decoder enabled, is restoring. A store that starts
restoring in the run state leaves the run state in force.

WATCHDOG is the field ``watchdog`` of ``u_cfg``, a setting like the others, and bits
6:5 are read from ``wd_status_i`` (``unsync`` and the OR of ``restoring``). STICKY2
holds flags 23:16 and STICKY3 flags 25:24, and counters 25 and 26 are read from
``RegWdCounterBase``. ``bz_seu_mgr`` counts ``sefi_recovery`` and ``i2c_timeout`` and
sets WD_I2C from ``i2c_timeout``, in the first reset cycle of the I2C recovery, and the
four other watchdog flags from the trip events.

TRIG_PAYLOAD is the two-bit field ``trig_payload`` of ``u_cfg``, written and refused
like the other one-byte settings. Bits 7:2 of a write are dropped and read back as 0,
and a write whose bits 1:0 are 3 is refused in the configuration state as well and
raises ``refused_write``.

The I2C target is reset by ``i2c_rst_n`` alone, which the I2C recovery lowers for four
cycles. The reset clears its state machine, synchronizers and filters, so SDA is
released and the transfer in progress ends. The target passes a written byte to the
register file at the falling SCL edge after its eighth bit, ahead of its acknowledge,
so a byte is written whole or not at all. The staging byte and the snapshot are in the
register file and keep their values, so the low byte of a wide register written before
the reset is still staged. After the reset the target waits for a START.

SHAPE is the field ``shape`` of ``u_cfg`` and is written like the other wide settings,
from the staged low byte and the high byte. Bits 14:0 are kept and bit 15 is dropped.
The write is checked as a whole by ``shape_legal`` of ``bz_pkg``, which requires both
the stride rule (``shape_allowed``) and the format rule (``format_allowed``, which
allows LATENT_BITS up to 4 and K x W within the latent field of the link). A value
that fails either rule leaves ``u_cfg`` unchanged and raises ``refused_write`` and
``shape_refused`` in the register file's events together for one cycle, so the refusal
counts once whatever the number of causes. In the run state every SHAPE write is
refused as a setting and raises ``refused_write`` alone. ``bz_seu_mgr`` sets
SHAPE_REFUSED (sticky bit 17) from ``shape_refused``, which has no counter of its own.

Access points
-------------

The testbench loads the golden copy by deposit and injects upsets through these
hierarchical names below ``bz_top``.

==================================================  ==========================================
Name                                                Contents
==================================================  ==========================================
``u_store.u_golden.mem[a]``                         golden word a, 22-bit SECDED codeword from
                                                    ``bz_secded_enc #(16)``
``u_buffer.u_bank[q].u_ram.mem[row]``               quarter q of a latency-buffer row, 208 bits
``u_buffer.u_meta.mem[row]``                        metadata of a row, 23 bits
``<unit>.<instance>.g_copy[k].value_q``             copy k of a ``bz_tmr_reg``, for example
                                                    ``u_timing.u_numbers``,
                                                    ``u_regfile.u_cfg``,
                                                    ``u_readout.u_accept_ctrl.u_queue``,
                                                    ``u_store.u_sweep.u_pointer``,
                                                    ``u_encoder.u_capture.u_mask.u_dead_mask``
``<bank>.g_word[i].word_q`` and ``parity_q``        working parameter words in each
                                                    ``bz_param_bank``
``<register>.data_q``, ``<register>.parity_q``      a ``bz_par_reg`` pipeline register
``u_regfile.u_cfg.g_copy[k].value_q``               copy k of the settings (``bz_cfg_t``),
                                                    TRIG_PAYLOAD in bits 1:0 (field
                                                    ``trig_payload``)
``u_encoder.u_payload.g_copy[k].value_q``           copy k of the encoder's TRIG_PAYLOAD, 1
                                                    selects the best-choice list and 2 the
                                                    super cells
``u_framer.g_frame[w].u_word.g_copy[k].value_q``    copy k of trigger frame word w, frame
                                                    bits 127-32w down to 96-32w, or on the
                                                    half link bits 63-16w down to 48-16w
                                                    in bits 15:0 and 0 above
==================================================  ==========================================

The working parameter banks are ``u_encoder.u_capture.u_pedestal_bank``,
``u_gain_bank``, ``u_threshold_bank`` and ``u_scale_bank`` in capture,
``u_encoder.u_conv.g_filter[f].u_filter.u_weight_bank`` (the 9 weights of filter f)
and ``u_bias_bank`` (its bias),
``u_encoder.u_dense.g_latent[k].u_latent.u_weight_bank`` (the 128 weights of
latent k) and ``u_bias_bank`` (its bias), and
``u_encoder.u_scorer.u_mean_bank``, ``u_inv_var_bank`` and, for threshold t,
``g_threshold[t].u_low_bank`` and ``u_high_bank``. Word i of a bank is
``g_word[i].word_q`` with its parity bit ``g_word[i].parity_q``, and the bank's
first address is its parameter base. The scrubber's broadcast write is the
``bz_param_wr_t`` net ``param_wr`` in ``bz_top``, and the copy of it in each bank is
``write_data_q``, ``write_parity_q`` and the ``bz_tmr_reg`` ``u_select``. The weight
store drives that write from the ``bz_tmr_reg`` ``u_store.u_write_ctrl`` (valid, scrub
and address) and the parity-checked ``bz_par_reg`` ``u_store.u_write_data`` (data and
the word's parity bit). The reset synchronizer copies are
``u_rst_sync.g_sync[k].stage_q`` and ``u_rst_sync_store.g_sync[k].stage_q``. The
one-hot row select of filter group f in latent k is
``u_encoder.u_dense.g_latent[k].u_latent.g_filter[f].select_q``.

The copies of the trigger format are ``u_encoder.u_dense.g_latent[k].u_latent.u_shape``
(a ``shape_copy_t`` of {CONV_STRIDE, CONV_FILTERS, LATENTS, LATENT_BITS}, LATENT_BITS in
bits 2:0) and ``u_framer.u_format`` (a ``bz_trig_format_t``, TRIG_PAYLOAD in bits 5:4,
LINK_HALF in bit 3 and LATENT_BITS in bits 2:0), each with its copies at
``g_copy[k].value_q``. The register file holds LINK_HALF and LATENT_BITS in
``u_regfile.u_cfg`` with the rest of SHAPE, and TRIG_PAYLOAD in its field
``trig_payload``. The latent register of latent k is the ``bz_par_reg``
``u_encoder.u_dense.g_latent[k].u_latent.u_latent_reg``, six bits with the latent
sign-extended.

The decoder ``u_decoder`` and its store ``u_dec_store`` have these access points. The
decoder store's golden word a (decoder word 4,096 + a) is ``u_dec_store.u_golden.mem[a]``
and its broadcast write is the net ``dec_param_wr`` in ``bz_top``. Decoder bank
addresses are those of the decoder's store (0 to 2,252).

==================================================  ==========================================
Name                                                Contents
==================================================  ==========================================
``u_decoder.u_dense.g_group[f].u_group``            dense group f: ``u_weight_bank`` (256
                                                    words EW[n][k], n = 16f to 16f+15, word
                                                    16(n - 16f) + k) and ``u_bias_bank`` (16
                                                    words EB[16f] to EB[16f+15])
``u_decoder.u_tconv.g_filter[f].u_filter``          transposed-convolution filter f:
                                                    ``u_weight_bank`` (TW[f][u][v] at word
                                                    3u + v)
``u_decoder.u_tconv.u_bias_bank``                   TB
``u_decoder.u_error.g_threshold[t]``                ``u_low_bank`` and ``u_high_bank`` of
                                                    RTHR[t]
``u_decoder.hidden``                                ``bz_dec_hidden_t``, row i of h' valid in
                                                    cycle 18+i
``u_decoder.grid``                                  ``bz_dec_grid_t``, step i valid in cycle
                                                    21+i
``u_decoder.err_q``                                 the slot's err, in the cycle that
                                                    ``u_decoder.rsp_o.valid`` is high (28)
==================================================  ==========================================

The histogram ``u_hist`` has these access points. Copies of its ``bz_tmr_reg`` registers
are at ``g_copy[k].value_q`` as everywhere.

==================================================  ==========================================
Name                                                Contents
==================================================  ==========================================
``u_hist.bank_q[b][w]``                             word w of bank b (bins 0 to 31, EXCLUDED
                                                    at 32), 30-bit codeword of
                                                    ``bz_secded_enc #(24)``
``u_hist.u_marks``                                  marks, bit 33b + w
``u_hist.u_active``                                 active bank, 1 bit
``u_hist.u_seq``                                    HIST_SEQ
``u_hist.u_setup``                                  active setting, ``bz_hist_setup_t``
``u_hist.u_swap_request``                           pending swap, 1 bit
``u_hist.u_last``                                   latched setting, crossing and period
``u_hist.g_score_bin[i].u_bin_reg``                 ``bz_par_reg`` of {error, bin}, i = 0 to 2
``u_hist.u_err_bin_reg``                            ``bz_par_reg`` of {error, bin}
``u_hist.u_request``                                update request of cycle 30
``u_hist.u_update``                                 update control of cycles 31 and 32
``u_hist.update_code_q``                            codeword read, loaded at the end of cycle
                                                    31 and held in cycle 32
==================================================  ==========================================

The best-choice unit ``u_encoder.u_best`` has these access points. Its ``bz_par_reg``
registers have ``data_q`` and ``parity_q``, and its ``bz_tmr_reg`` registers their
copies at ``g_copy[k].value_q``. Cycles are those of the slot whose data the register
holds, with c_q = q - 3.

==================================================  ==========================================
Name                                                Contents
==================================================  ==========================================
``u_best.u_code_reg``                               codes of word q, lane j in bits 10j+9:10j,
                                                    in cycle c_q + 3
``u_best.u_code_ctl``                               {valid, quarter} of ``u_code_reg``
``u_best.u_select.u_quad_reg``                      word q in cycle c_q + 4, quad g entry k in
                                                    bits 48g+12k+11:48g+12k as {lane in the
                                                    quad, code}
``u_best.u_select.u_word_reg``                      word q in cycle c_q + 5, entry k in bits
                                                    14k+13:14k as {lane, code}
``u_best.u_select.u_list_reg``                      running list after word q in cycle c_q +
                                                    6, entry k in bits 16k+15:16k as
                                                    {channel, code}
``u_best.u_select.u_quad_ctl``, ``u_word_ctl``,     {valid, quarter, error} of the stage
``u_list_ctl``
``u_best.g_hold[i].u_hold_reg``                     the slot's final list in cycles 7+4i to
                                                    10+4i, entries in bits 95:0 as in
                                                    ``list_o`` and the error flag in bit 96
``u_best.u_hold_ctl``                               hold-entry valid bits, bit i for
                                                    ``g_hold[i]``
==================================================  ==========================================

The super-cell unit ``u_encoder.u_super`` has access points of the same kinds, with
cycles counted in the same way.

==================================================  ==========================================
Name                                                Contents
==================================================  ==========================================
``u_super.u_energy_reg``                            masked energies of word q in cycle c_q +
                                                    3, lane j in bits 16j+15:16j
``u_super.u_energy_ctl``                            {valid, quarter} of ``u_energy_reg``
``u_super.u_half_reg``                              half cells of word q in cycle c_q + 4,
                                                    half cell h in bits 38h+37:38h as {sum,
                                                    peak energy, position} of 19, 16 and 3
                                                    bits, the error flag in bit 76
``u_super.u_word_ctl``                              {valid, quarter} of ``u_half_reg``
``u_super.u_held_reg``                              half cells of word 0 in cycles 2 and 3
                                                    and of word 2 in cycles 4 and 5, laid
                                                    out as in ``u_half_reg``
``u_super.u_held_ctl``                              {valid, quarter} of the word just held,
                                                    valid in cycles 2 and 4
``u_super.g_cells[p].u_cells_reg``                  cells 2p and 2p+1, cell 2p+h in bits
                                                    24h+23:24h as in the full-link field and
                                                    the error flag in bit 48, in cycles 3 to
                                                    6 for p = 0 and 5 to 8 for p = 1
``u_super.u_cells_ctl``                             {upper, complete, ready}, complete in
                                                    cycle 5 and ready in cycle 6
``u_super.u_link_half``                             the unit's copy of LINK_HALF, 1 bit
``u_super.g_hold[i].u_hold_reg``                    the slot's field in cycles 7+4i to
                                                    10+4i, the field in bits 95:0 as on
                                                    ``field_o`` and the error flag in bit 96
``u_super.u_hold_ctl``                              hold-entry valid bits, bit i for
                                                    ``g_hold[i]``
==================================================  ==========================================

The watchdog's tests deposit faults that single upsets cannot cause, two copies at a
time, and upsets of single copies, through these names. Each is a ``bz_tmr_reg`` with
its copies at ``g_copy[k].value_q`` unless named otherwise.

===============================================  ================================================
Name                                             Contents
===============================================  ================================================
``u_watchdog.<register>.g_copy[k].value_q``      copy k of a watchdog register of the table in
                                                 `Watchdog`_, for example ``u_sequencer`` or
                                                 ``g_scrub[1].u_scrub.u_count``
``u_watchdog.g_line[s].g_copy[k].value_q``       line flop k of scope s (``scope_e``), 1 while no
                                                 recovery is requested
``u_timing.u_grid``                              the timing unit's lock and phase, the phase in
                                                 bits 1:0 and ``locked`` in bit 2
``u_encoder.u_records``                          the side-band, entry i (1 to 8) in bits 11i-1
                                                 down to 11i-11 as {``exists``, ``present``,
                                                 ``tag``, ``suspect``}, so its present bit is
                                                 bit 11i-2
``<store>.u_sweep.u_pointer``, ``u_budget``      sweep address and spent budget of ``u_store`` or
                                                 ``u_dec_store``
``u_readout.u_serializer.u_serial``, ``u_link``  serializer state and link word control
``u_readout.u_derand.u_copy``                    derandomizer copy sequencer
``u_i2c.u_state``                                I2C target state, ``target_state_t``, with the
                                                 driven SDA in ``sda_oe``
===============================================  ================================================
