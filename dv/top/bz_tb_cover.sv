// cover points of the test plan on reset, state and handshake nets of the block
module bz_tb_cover
  import bz_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              ro_valid,
    input logic                                              ro_ready,
    input logic          [             2:0]                  main_rst_n,
    input logic          [             2:0]                  store_rst_n,
    input logic                                              run_state,
    input logic                                              store_idle,
    input bz_reg_req_t                                       reg_req,
    input bz_cfg_t                                           cfg_copy0,
    input bz_cfg_t                                           cfg_copy1,
    input bz_cfg_t                                           cfg_copy2,
    input bz_events_t                                        events,
    input logic                                              dec_swept,
    input logic                                              fe_valid,
    input logic                                              fe_first,
    input logic          [             5:0]                  unit_stride,
    input logic          [   NumScopes-1:0]                  recovery,
    input bz_wd_status_t                                     wd_status,
    input logic          [   NumStores-1:0]                  store_round,
    input logic                                              held,
    input bz_verdict_t                                       verdict,
    input bz_trig_req_t                                      trig_req,
    input logic                                              trig_first,
    input logic                                              trig_valid,
    input logic          [            31:0]                  trig_data,
    input logic                                              sda_oe,
    input logic          [LanesPerWord-1:0][EnergyWidth-1:0] energy,
    input logic          [LanesPerWord-1:0]                  energy_dead,
    input logic          [  PhaseWidth-1:0]                  energy_quarter,
    input logic                                              energy_valid
);

  logic cfg_copies_differ;

  assign cfg_copies_differ = cfg_copy0 != cfg_copy1 || cfg_copy1 != cfg_copy2;

  // one synchronizer copy in reset while the others and the pin are not
  cov_reset_main_copy0_alone :
  cover property (@(posedge clk) rst_n && main_rst_n == 3'b110);

  cov_reset_main_copy1_alone :
  cover property (@(posedge clk) rst_n && main_rst_n == 3'b101);

  cov_reset_main_copy2_alone :
  cover property (@(posedge clk) rst_n && main_rst_n == 3'b011);

  cov_reset_store_copy0_alone :
  cover property (@(posedge clk) rst_n && store_rst_n == 3'b110);

  cov_reset_store_copy1_alone :
  cover property (@(posedge clk) rst_n && store_rst_n == 3'b101);

  cov_reset_store_copy2_alone :
  cover property (@(posedge clk) rst_n && store_rst_n == 3'b011);

  // a settings copy upset in the last cycle of a state or in the first cycle of the next
  cov_tmr_upset_before_state_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_copies_differ ##1 run_state != $past(run_state));

  cov_tmr_upset_on_state_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_copies_differ && run_state != $past(run_state));

  // a run request written while the store has work, waiting until the run state is entered
  logic run_request;
  logic request_while_busy;

  assign run_request = reg_req.valid && reg_req.write && reg_req.addr == RegCtrl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_while_busy <= 1'b0;
    else if (run_state) request_while_busy <= 1'b0;
    else if (run_request) request_while_busy <= reg_req.wdata[0] && !store_idle;
  end

  // state changes while the weight store has work
  cov_enter_run_store_was_busy :
  cover property (@(posedge clk) disable iff (!rst_n) request_while_busy && run_state);

  cov_leave_run_store_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_state && !store_idle ##1 !run_state);

  // a run request made with the decoder enabled before its store has swept, entered later
  logic request_before_swept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_before_swept <= 1'b0;
    else if (run_state) request_before_swept <= 1'b0;
    else if (run_request)
      request_before_swept <= reg_req.wdata[0] && decoder_enabled(cfg_copy0) && !dec_swept;
  end

  cov_enter_run_waited_for_dec_swept :
  cover property (@(posedge clk) disable iff (!rst_n) request_before_swept && run_state);

  // the run state with the decoder off and on
  cov_run_decoder_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && !decoder_enabled(cfg_copy0));

  cov_run_decoder_enabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_state && decoder_enabled(cfg_copy0) && dec_swept);

  // both stores report the same kind of golden error in one cycle
  cov_golden_corrected_both_stores :
  cover property (@(posedge clk) disable iff (!rst_n)
      events.golden_corrected && events.dec_golden_corrected);

  cov_golden_uncorrectable_both_stores :
  cover property (@(posedge clk) disable iff (!rst_n)
      events.golden_uncorrectable && events.dec_golden_uncorrectable);

  // readout backpressure on a word waiting for transfer
  cov_readout_word_held :
  cover property (@(posedge clk) disable iff (!rst_n) ro_valid && !ro_ready ##1 ro_valid);

  // SHAPE fields in the run state, by field value (count minus one), from the vote of the
  // register file's copies
  bz_cfg_t cfg_voted;
  logic [3:0] filters_stride2;
  logic [3:0] filters_stride1;

  assign cfg_voted = bz_cfg_t'((cfg_copy0 & cfg_copy1) | (cfg_copy1 & cfg_copy2) |
                               (cfg_copy0 & cfg_copy2));
  assign filters_stride2 = cfg_voted.shape.conv_stride ? {1'b0, cfg_voted.shape.conv_filters} :
      4'd15;
  assign filters_stride1 = cfg_voted.shape.conv_stride ? 4'd15 :
      {1'b0, cfg_voted.shape.conv_filters};

  covergroup shape_run @(posedge clk iff (rst_n && run_state));
    stride: coverpoint cfg_voted.shape.conv_stride {
      bins one = {1'b0};
      bins two = {1'b1};
    }
    filters_stride2: coverpoint filters_stride2 {bins field[] = {[0 : 7]};}
    filters_stride1: coverpoint filters_stride1 {bins field[] = {[0 : 1]};}
    latents: coverpoint cfg_voted.shape.latents {bins field[] = {[0 : 15]};}
    dec_filters: coverpoint cfg_voted.shape.dec_filters {bins field[] = {[0 : 7]};}
  endgroup

  shape_run u_shape_run = new();

  // a SHAPE write refused for its value
  cov_shape_refused :
  cover property (@(posedge clk) disable iff (!rst_n) events.shape_refused);

  // the stride copy of each stride-1 filter unit reading stride 1 while frame words arrive
  // in the run state, and the word of step 0
  cov_conv_unit0_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[0]);

  cov_conv_unit1_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[1]);

  cov_conv_unit2_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[2]);

  cov_conv_unit3_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[3]);

  cov_conv_unit4_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[4]);

  cov_conv_unit5_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n) run_state && fe_valid && !unit_stride[5]);

  cov_conv_step0_stride1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_state && fe_valid && fe_first && unit_stride == 6'b000000);


  // DEAD_MASK in the run state while frames arrive, from the vote of the register file's
  // copies: the live neighbors of a masked channel, its row and grid edge, and a live
  // neighbor in the word after or before its own
  function automatic logic channel_live(input logic [NumChannels-1:0] mask, input int row,
                                        input int column);
    if (row < 0 || row >= GridSize || column < 0 || column >= GridSize) return 1'b0;
    return !mask[GridSize*row+column];
  endfunction

  logic [4:0] masked_live;
  logic [GridSize-1:0] masked_row;
  logic masked_top;
  logic masked_bottom;
  logic masked_left;
  logic masked_right;
  logic masked_lower_next_word;
  logic masked_upper_previous_word;
  logic mask_frames;

  always_comb begin
    masked_live = '0;
    masked_row = '0;
    masked_top = 1'b0;
    masked_bottom = 1'b0;
    masked_left = 1'b0;
    masked_right = 1'b0;
    masked_lower_next_word = 1'b0;
    masked_upper_previous_word = 1'b0;
    for (int row = 0; row < GridSize; row++) begin
      for (int column = 0; column < GridSize; column++) begin
        if (cfg_voted.dead_mask[GridSize*row+column]) begin
          masked_live[32'(channel_live(cfg_voted.dead_mask, row - 1, column)) +
                      32'(channel_live(cfg_voted.dead_mask, row + 1, column)) +
                      32'(channel_live(cfg_voted.dead_mask, row, column - 1)) +
                      32'(channel_live(cfg_voted.dead_mask, row, column + 1))] = 1'b1;
          masked_row[row] = 1'b1;
          if (row == 0) masked_top = 1'b1;
          if (row == GridSize - 1) masked_bottom = 1'b1;
          if (column == 0) masked_left = 1'b1;
          if (column == GridSize - 1) masked_right = 1'b1;
          if (row % 2 == 1 && channel_live(cfg_voted.dead_mask, row + 1, column))
            masked_lower_next_word = 1'b1;
          if (row % 2 == 0 && channel_live(cfg_voted.dead_mask, row - 1, column))
            masked_upper_previous_word = 1'b1;
        end
      end
    end
  end

  assign mask_frames = run_state && fe_valid && fe_first;

  cov_mask_live_neighbors0 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_live[0]);

  cov_mask_live_neighbors1 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_live[1]);

  cov_mask_live_neighbors2 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_live[2]);

  cov_mask_live_neighbors3 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_live[3]);

  cov_mask_live_neighbors4 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_live[4]);

  cov_mask_row0 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[0]);

  cov_mask_row1 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[1]);

  cov_mask_row2 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[2]);

  cov_mask_row3 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[3]);

  cov_mask_row4 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[4]);

  cov_mask_row5 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[5]);

  cov_mask_row6 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[6]);

  cov_mask_row7 :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_row[7]);

  cov_mask_top_edge :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_top);

  cov_mask_bottom_edge :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_bottom);

  cov_mask_left_edge :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_left);

  cov_mask_right_edge :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_right);

  cov_mask_lower_in_next_word :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_lower_next_word);

  cov_mask_upper_in_previous_word :
  cover property (@(posedge clk) disable iff (!rst_n) mask_frames && masked_upper_previous_word);

  // watchdog: each monitor tripping, and each held past its bound with its enable clear
  cov_wd_frame_trip :
  cover property (@(posedge clk) disable iff (!rst_n) events.wd_frame);

  cov_wd_lock_trip :
  cover property (@(posedge clk) disable iff (!rst_n) events.wd_lock);

  cov_wd_scrub_trip :
  cover property (@(posedge clk) disable iff (!rst_n) events.wd_scrub);

  cov_wd_readout_trip :
  cover property (@(posedge clk) disable iff (!rst_n) events.wd_readout);

  cov_wd_i2c_trip :
  cover property (@(posedge clk) disable iff (!rst_n) events.i2c_timeout);

  // The conditions are rebuilt from the ports and the watchdog's inputs. FRAME keeps its own
  // lock, taken like the block's after a hard reset or a grid recovery, and compares
  // trig_first_o with the phase of word 3; it also pairs each verdict with the request 28
  // cycles later.
  localparam int FrameRequestDelay = 28;
  localparam int FrameFirstWord = 35;

  logic frame_locked;
  logic [1:0] frame_phase;
  logic [5:0] frame_age;
  logic [FrameRequestDelay-1:0] frame_carried;
  logic frame_condition;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_locked <= 1'b0;
      frame_phase <= '0;
      frame_age <= '0;
      frame_carried <= '0;
    end else begin
      if (recovery[ScopeGrid]) begin
        frame_locked <= 1'b0;
      end else if (!frame_locked && fe_valid && fe_first) begin
        frame_locked <= 1'b1;
        frame_phase <= 2'd1;
        frame_age <= '0;
      end else if (frame_locked) begin
        frame_phase <= frame_phase + 2'd1;
        if (frame_age != '1) frame_age <= frame_age + 6'd1;
      end
      frame_carried <= {frame_carried[FrameRequestDelay-2:0], verdict.valid && verdict.present};
    end
  end

  assign frame_condition =
      (frame_locked && frame_age >= 6'(FrameFirstWord) && trig_first != (frame_phase == 2'd3)) ||
      (frame_carried[FrameRequestDelay-1] && trig_req.valid && !trig_req.present);

  // LOCK counts verdicts of slots without a frame while front-end words arrive
  logic [5:0] lock_words;
  logic [7:0] lock_slots;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_words <= '0;
      lock_slots <= '0;
    end else begin
      lock_words <= {lock_words[4:0], fe_valid};
      if (recovery[ScopeGrid]) lock_slots <= '0;
      else if (verdict.valid && !verdict.present && |lock_words && lock_slots != '1)
        lock_slots <= lock_slots + 8'd1;
      else if (verdict.valid && (verdict.present || !(|lock_words))) lock_slots <= '0;
    end
  end

  // SCRUB counts cycles since each enabled store's last round
  logic [13:0] scrub_cycles[NumStores];
  logic [NumStores-1:0] store_enabled;
  logic scrub_condition;

  assign store_enabled = {decoder_enabled(cfg_voted), 1'b1};

  for (genvar s = 0; s < NumStores; s++) begin : g_scrub
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) scrub_cycles[s] <= '0;
      else if (store_round[s] || !store_enabled[s] || recovery[ScopeStore+s]) scrub_cycles[s] <= '0;
      else if (scrub_cycles[s] != '1) scrub_cycles[s] <= scrub_cycles[s] + 14'd1;
    end
  end

  assign scrub_condition = scrub_cycles[0] >= 14'(ScrubBoundCycles) ||
      (store_enabled[1] && scrub_cycles[1] >= 14'(ScrubBoundCycles));

  // READOUT counts cycles with an entry in use and ro_valid_o low, I2C cycles with SDA pulled
  logic [10:0] readout_cycles;
  logic [21:0] i2c_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      readout_cycles <= '0;
      i2c_cycles <= '0;
    end else begin
      if (!held || ro_valid || recovery[ScopeReadout]) readout_cycles <= '0;
      else if (readout_cycles != '1) readout_cycles <= readout_cycles + 11'd1;
      if (!sda_oe || recovery[ScopeI2c]) i2c_cycles <= '0;
      else if (i2c_cycles != '1) i2c_cycles <= i2c_cycles + 22'd1;
    end
  end

  cov_wd_frame_disabled_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_voted.watchdog[MonFrame] && frame_condition);

  cov_wd_lock_disabled_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_voted.watchdog[MonLock] && lock_slots >= 8'(LockBoundSlots));

  cov_wd_scrub_disabled_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_voted.watchdog[MonScrub] && scrub_condition);

  cov_wd_readout_disabled_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_voted.watchdog[MonReadout] && readout_cycles >= 11'(ReadoutBoundCycles));

  cov_wd_i2c_disabled_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !cfg_voted.watchdog[MonI2c] && i2c_cycles >= 22'(I2cBoundCycles - 1));

  // a trip of a monitor whose cause persisted through its last recovery: the next trip comes
  // one bound after that recovery (FRAME and LOCK after the relock as well)
  localparam int RepeatMargin = 64;

  logic [13:0] since_trip[NumMonitors - 1];
  logic [NumMonitors-2:0] tripped_once;
  logic [NumMonitors-2:0] trips;
  logic repeated_trip;

  assign trips = {events.wd_readout, events.wd_scrub, events.wd_lock, events.wd_frame};

  for (genvar m = 0; m < NumMonitors - 1; m++) begin : g_repeat
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_trip[m] <= '0;
        tripped_once[m] <= 1'b0;
      end else if (trips[m]) begin
        since_trip[m] <= '0;
        tripped_once[m] <= 1'b1;
      end else if (since_trip[m] != '1) begin
        since_trip[m] <= since_trip[m] + 14'd1;
      end
    end
  end

  assign repeated_trip =
      (trips[MonFrame] && tripped_once[MonFrame] && since_trip[MonFrame] <= 14'(RepeatMargin)) ||
      (trips[MonLock] && tripped_once[MonLock] &&
       since_trip[MonLock] <= 14'(WordsPerFrame * LockBoundSlots + RepeatMargin)) ||
      (trips[MonScrub] && tripped_once[MonScrub] &&
       since_trip[MonScrub] <= 14'(ScrubBoundCycles + RepeatMargin)) ||
      (trips[MonReadout] && tripped_once[MonReadout] &&
       since_trip[MonReadout] <= 14'(ReadoutBoundCycles + RepeatMargin));

  cov_wd_repeated_trip :
  cover property (@(posedge clk) disable iff (!rst_n) repeated_trip);

  // each recovery in each state, at its first reset cycle
  logic [NumScopes-1:0] recovery_q;
  logic [NumScopes-1:0] recovery_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) recovery_q <= '0;
    else recovery_q <= recovery;
  end

  assign recovery_start = recovery & ~recovery_q;

  cov_wd_grid_recovery_run :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeGrid] && run_state);

  cov_wd_grid_recovery_config :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeGrid] && !run_state);

  cov_wd_store_recovery_run :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeStore] && run_state);

  cov_wd_store_recovery_config :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeStore] && !run_state);

  cov_wd_dec_store_recovery_run :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeDecStore] && run_state);

  cov_wd_dec_store_recovery_config :
  cover property (@(posedge clk) disable iff (!rst_n)
      recovery_start[ScopeDecStore] && !run_state);

  cov_wd_readout_recovery_run :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeReadout] && run_state);

  cov_wd_readout_recovery_config :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeReadout] && !run_state);

  cov_wd_i2c_recovery_run :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeI2c] && run_state);

  cov_wd_i2c_recovery_config :
  cover property (@(posedge clk) disable iff (!rst_n) recovery_start[ScopeI2c] && !run_state);

  // TAG_UNSYNC cleared by the later of the two resets, not by a hard reset
  logic unsync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) unsync_q <= 1'b0;
    else unsync_q <= wd_status.unsync;
  end

  cov_wd_tag_unsync_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) unsync_q && !wd_status.unsync);

  // a run request that waits for a restoring store, then enters the run state
  logic request_while_restoring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_while_restoring <= 1'b0;
    else if (run_state) request_while_restoring <= 1'b0;
    else if (run_request) request_while_restoring <= reg_req.wdata[0] && |wd_status.restoring;
  end

  cov_wd_enter_run_waited_for_restoring :
  cover property (@(posedge clk) disable iff (!rst_n) request_while_restoring && run_state);

  // Best-choice lists at the port. A frame counts when it is a clean data frame and the run
  // state, TRIG_PAYLOAD 1 and the link have been held since before its slot began, so that
  // the list was selected and packed in that payload.
  localparam int BestSettledCycles = 48;

  logic [5:0] best_held;
  logic [1:0] best_word;
  logic [95:0] best_words;
  logic best_link_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_held <= '0;
      best_word <= '0;
      best_words <= '0;
      best_link_half <= 1'b0;
    end else begin
      best_link_half <= cfg_voted.shape.link_half;
      if (!run_state || cfg_voted.trig_payload != PayloadBest ||
          cfg_voted.shape.link_half != best_link_half)
        best_held <= '0;
      else if (best_held != '1) best_held <= best_held + 6'd1;
      if (trig_valid) begin
        best_words <= {best_words[63:0], trig_data};
        best_word <= trig_first ? 2'd1 : best_word + 2'd1;
      end
    end
  end

  logic [127:0] best_full;
  logic [63:0] best_half;
  logic best_frame;
  logic [95:0] best_field;
  logic [BestEntries-1:0] best_filled;
  logic [BestEntries-1:0] best_zero;
  logic best_tie_within;
  logic best_tie_across;
  logic [10:0] best_exponents;
  int best_count;

  assign best_full = {best_words, trig_data};
  assign best_half = {best_words[79:64], best_words[47:32], best_words[15:0], trig_data[15:0]};

  always_comb begin
    logic header_data;
    logic suspect;
    if (cfg_voted.shape.link_half) begin
      header_data = best_half[63:62] == 2'b10;
      suspect = best_half[9];
      best_field = 96'(best_half[51:20]);
      best_count = BestEntriesHalf;
    end else begin
      header_data = best_full[127:126] == 2'b10;
      suspect = best_full[9];
      best_field = best_full[115:20];
      best_count = BestEntries;
    end
    best_frame = trig_valid && !trig_first && best_word == 2'd3 && header_data && !suspect &&
        best_held >= 6'(BestSettledCycles);
    best_tie_within = 1'b0;
    best_tie_across = 1'b0;
    best_exponents = '0;
    for (int k = 0; k < BestEntries; k++) begin
      bz_best_entry_t entry;
      entry = bz_best_entry_t'(best_field[BestEntryWidth*k+:BestEntryWidth]);
      best_filled[k] = best_frame && k < best_count && entry.code != 0;
      best_zero[k] = best_frame && k < best_count && entry == '0;
      if (best_filled[k] && entry.code[BestCodeWidth-1-:BestExpWidth] <= 4'd10)
        best_exponents[entry.code[BestCodeWidth-1-:BestExpWidth]] = 1'b1;
      if (k > 0 && best_filled[k]) begin
        bz_best_entry_t previous;
        previous = bz_best_entry_t'(best_field[BestEntryWidth*(k-1)+:BestEntryWidth]);
        if (previous.code == entry.code) begin
          if (previous.channel[5:4] == entry.channel[5:4]) best_tie_within = 1'b1;
          else best_tie_across = 1'b1;
        end
      end
    end
  end

  cov_best_full_link :
  cover property (@(posedge clk) disable iff (!rst_n) best_frame && !cfg_voted.shape.link_half);

  cov_best_half_link :
  cover property (@(posedge clk) disable iff (!rst_n) best_frame && cfg_voted.shape.link_half);

  cov_best_full_entry0_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[0]);

  cov_best_full_entry1_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[1]);

  cov_best_full_entry2_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[2]);

  cov_best_full_entry3_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[3]);

  cov_best_full_entry4_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[4]);

  cov_best_full_entry5_filled :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_filled[5]);

  cov_best_full_entry0_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[0]);

  cov_best_full_entry1_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[1]);

  cov_best_full_entry2_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[2]);

  cov_best_full_entry3_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[3]);

  cov_best_full_entry4_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[4]);

  cov_best_full_entry5_zero :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_voted.shape.link_half && best_zero[5]);

  cov_best_half_entry0_filled :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_voted.shape.link_half && best_filled[0]);

  cov_best_half_entry1_filled :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_voted.shape.link_half && best_filled[1]);

  cov_best_half_entry0_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_voted.shape.link_half && best_zero[0]);

  cov_best_half_entry1_zero :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_voted.shape.link_half && best_zero[1]);

  // equal codes in neighbouring entries, the two channels in one front-end word or in two
  cov_best_tie_within_word :
  cover property (@(posedge clk) disable iff (!rst_n) best_tie_within);

  cov_best_tie_across_words :
  cover property (@(posedge clk) disable iff (!rst_n) best_tie_across);

  // exponent of a sent entry, bits 9:6 of its code
  cov_best_exponent0 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[0]);

  cov_best_exponent1 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[1]);

  cov_best_exponent2 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[2]);

  cov_best_exponent3 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[3]);

  cov_best_exponent4 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[4]);

  cov_best_exponent5 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[5]);

  cov_best_exponent6 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[6]);

  cov_best_exponent7 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[7]);

  cov_best_exponent8 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[8]);

  cov_best_exponent9 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[9]);

  cov_best_exponent10 :
  cover property (@(posedge clk) disable iff (!rst_n) best_exponents[10]);

  // a grid recovery in the run state with the list on the half link, and a clean list
  // frame on the half link after it
  logic grid_recovered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grid_recovered <= 1'b0;
    else if (recovery_start[ScopeGrid]) grid_recovered <= 1'b1;
  end

  cov_wd_grid_recovery_half_best :
  cover property (@(posedge clk) disable iff (!rst_n)
      recovery_start[ScopeGrid] && run_state && cfg_voted.shape.link_half &&
      cfg_voted.trig_payload == PayloadBest);

  cov_best_half_link_after_grid_recovery :
  cover property (@(posedge clk) disable iff (!rst_n)
      grid_recovered && best_frame && cfg_voted.shape.link_half);

  // Super cells at the port. A frame counts when it is a clean data frame and the run
  // state, TRIG_PAYLOAD 2 and the link have been held for 48 cycles, as for the list.
  logic [5:0] super_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) super_held <= '0;
    else if (!run_state || cfg_voted.trig_payload != PayloadSuper ||
             cfg_voted.shape.link_half != best_link_half)
      super_held <= '0;
    else if (super_held != '1) super_held <= super_held + 6'd1;
  end

  logic super_settled;
  logic super_frame;
  logic [SuperSize*SuperSize-1:0] super_peaks;
  logic [17:0] super_exponents;

  assign super_settled = super_held >= 6'(BestSettledCycles);

  always_comb begin
    logic header_data;
    logic suspect;
    header_data = cfg_voted.shape.link_half ? best_half[63:62] == 2'b10 :
        best_full[127:126] == 2'b10;
    suspect = cfg_voted.shape.link_half ? best_half[9] : best_full[9];
    super_frame = trig_valid && !trig_first && best_word == 2'd3 && header_data && !suspect &&
        super_settled;
    super_peaks = '0;
    super_exponents = '0;
    for (int k = 0; k < SuperCells; k++) begin
      bz_super_cell_t fields;
      logic [SuperCodeWidth-1:0] code;
      fields = bz_super_cell_t'(best_field[SuperCellWidth*k+:SuperCellWidth]);
      code = best_field[SuperCodeWidth*k+:SuperCodeWidth];
      if (super_frame && !cfg_voted.shape.link_half) super_peaks[fields.peak] = 1'b1;
      if (super_frame && cfg_voted.shape.link_half && code != '0 &&
          code[SuperCodeWidth-1-:SuperExpWidth] <= 5'd17)
        super_exponents[code[SuperCodeWidth-1-:SuperExpWidth]] = 1'b1;
    end
  end

  cov_super_full_link :
  cover property (@(posedge clk) disable iff (!rst_n) super_frame && !cfg_voted.shape.link_half);

  cov_super_half_link :
  cover property (@(posedge clk) disable iff (!rst_n) super_frame && cfg_voted.shape.link_half);

  // peak position of a cell sent on the full link
  cov_super_peak0 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[0]);

  cov_super_peak1 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[1]);

  cov_super_peak2 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[2]);

  cov_super_peak3 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[3]);

  cov_super_peak4 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[4]);

  cov_super_peak5 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[5]);

  cov_super_peak6 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[6]);

  cov_super_peak7 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[7]);

  cov_super_peak8 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[8]);

  cov_super_peak9 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[9]);

  cov_super_peak10 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[10]);

  cov_super_peak11 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[11]);

  cov_super_peak12 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[12]);

  cov_super_peak13 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[13]);

  cov_super_peak14 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[14]);

  cov_super_peak15 :
  cover property (@(posedge clk) disable iff (!rst_n) super_peaks[15]);

  // exponent of a code sent on the half link, bits 7:3; exponent 0 counts a sum of 1 to 7
  cov_super_exponent0 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[0]);

  cov_super_exponent1 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[1]);

  cov_super_exponent2 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[2]);

  cov_super_exponent3 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[3]);

  cov_super_exponent4 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[4]);

  cov_super_exponent5 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[5]);

  cov_super_exponent6 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[6]);

  cov_super_exponent7 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[7]);

  cov_super_exponent8 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[8]);

  cov_super_exponent9 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[9]);

  cov_super_exponent10 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[10]);

  cov_super_exponent11 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[11]);

  cov_super_exponent12 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[12]);

  cov_super_exponent13 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[13]);

  cov_super_exponent14 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[14]);

  cov_super_exponent15 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[15]);

  cov_super_exponent16 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[16]);

  cov_super_exponent17 :
  cover property (@(posedge clk) disable iff (!rst_n) super_exponents[17]);

  // Peak ties in the energies that capture hands to the units. Word q holds rows 2q and
  // 2q + 1, so cells 2a and 2a + 1 take their upper half from word 2a and their lower half
  // from word 2a + 1. A tie is the cell's highest energy, above 0, on two channels of one
  // word or on one channel of each word.
  logic [1:0][EnergyWidth-1:0] half_high;
  logic [1:0] half_tie;
  logic [1:0][EnergyWidth-1:0] upper_high;
  logic [1:0] upper_tie;
  logic upper_fresh;
  logic super_tie_within;
  logic super_tie_across;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      half_high[b] = '0;
      half_tie[b] = 1'b0;
      for (int j = 0; j < LanesPerWord; j++) begin
        logic [EnergyWidth-1:0] value;
        value = energy_dead[j] ? '0 : energy[j];
        if ((j % GridSize) / SuperSize == b) begin
          if (value > half_high[b]) begin
            half_high[b] = value;
            half_tie[b] = 1'b0;
          end else if (value == half_high[b] && value != '0) begin
            half_tie[b] = 1'b1;
          end
        end
      end
    end
    super_tie_within = 1'b0;
    super_tie_across = 1'b0;
    if (energy_valid && energy_quarter[0] && upper_fresh) begin
      for (int b = 0; b < 2; b++) begin
        logic [EnergyWidth-1:0] high;
        high = (upper_high[b] > half_high[b]) ? upper_high[b] : half_high[b];
        if (high != '0) begin
          if ((upper_tie[b] && upper_high[b] == high) || (half_tie[b] && half_high[b] == high))
            super_tie_within = 1'b1;
          if (upper_high[b] == half_high[b]) super_tie_across = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_high <= '0;
      upper_tie <= '0;
      upper_fresh <= 1'b0;
    end else begin
      upper_fresh <= energy_valid && !energy_quarter[0];
      if (energy_valid && !energy_quarter[0]) begin
        upper_high <= half_high;
        upper_tie <= half_tie;
      end
    end
  end

  cov_super_tie_within_word :
  cover property (@(posedge clk) disable iff (!rst_n) super_settled && super_tie_within);

  cov_super_tie_across_words :
  cover property (@(posedge clk) disable iff (!rst_n) super_settled && super_tie_across);

  // a TRIG_PAYLOAD write of 3 in bits 1:0 in the configuration state, refused for its value
  cov_payload_refused_value3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && reg_req.write && reg_req.addr == RegTrigPayload &&
      reg_req.wdata[1:0] == 2'd3 && !run_state ##1 events.refused_write);

endmodule
