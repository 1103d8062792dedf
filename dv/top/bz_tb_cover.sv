// cover points of the test plan on reset, state and handshake nets of the block
module bz_tb_cover
  import bz_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          ro_valid,
    input logic          ro_ready,
    input logic    [2:0] main_rst_n,
    input logic    [2:0] store_rst_n,
    input logic          run_state,
    input logic          store_idle,
    input bz_reg_req_t   reg_req,
    input bz_cfg_t       cfg_copy0,
    input bz_cfg_t       cfg_copy1,
    input bz_cfg_t       cfg_copy2,
    input bz_events_t    events,
    input logic          dec_swept,
    input logic          fe_valid,
    input logic          fe_first,
    input logic    [5:0] unit_stride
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

endmodule
