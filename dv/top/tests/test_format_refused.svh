// SHAPE with a latent width and link, as written
function automatic logic [15:0] fr_shape(input int stride, input int filters, input int latents,
                                         input int width, input bit half);
  return 16'(make_format_shape(stride, filters, latents, 4, width, half));
endfunction

int unsigned fr_cases;

// the register model must share the block's verdict, or the comparisons below prove nothing
task automatic fr_accept(input logic [15:0] value);
  if (!model_shape_accepted(value))
    env.error($sformatf("SHAPE %h is legal, the register model refuses it", value));
  sr_accept(value);
  fr_cases++;
endtask

task automatic fr_refuse(input logic [15:0] value, input bit split = 1'b0);
  if (model_shape_accepted(value))
    env.error($sformatf("SHAPE %h is refused, the register model accepts it", value));
  if (value[14:0] == sr_shape[14:0])
    env.error($sformatf("refused SHAPE %h equals SHAPE, so keeping it proves nothing", value));
  sr_refuse(value, 1'b1, split);
  fr_cases++;
endtask

task automatic test_format_refused();
  int indices[$];
  int refused_before;
  planned_cycles = 2_000_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  sr_refused = 0;
  fr_cases = 0;

  // configuration state under traffic, every frame suspect
  bring_up(64, 1'b0, 100);
  sr_shape = 16'(ShapeReset);
  sr_expect(RegVersion, 1, 8'h09, "VERSION");
  sr_expect(RegShape, 2, 16'h07FF, "SHAPE after reset");
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, 0, "REFUSED_WRITES after reset");

  // the widest half-link formats, each read back as written
  fr_accept(fr_shape(2, 8, 5, 6, 1'b1));
  fr_accept(fr_shape(2, 8, 6, 5, 1'b1));
  fr_accept(fr_shape(2, 8, 8, 4, 1'b1));
  fr_accept(fr_shape(2, 8, 10, 3, 1'b1));
  fr_accept(fr_shape(2, 8, 16, 2, 1'b1));

  // one latent bit past the half link's field, SHAPE left at 16 x 2
  fr_refuse(fr_shape(2, 8, 11, 3, 1'b1), 1'b1);
  fr_refuse(fr_shape(2, 8, 6, 6, 1'b1));
  fr_refuse(fr_shape(2, 8, 7, 5, 1'b1));
  fr_refuse(fr_shape(2, 8, 9, 4, 1'b1));
  fr_refuse(fr_shape(2, 8, 16, 3, 1'b1));
  fr_refuse(fr_shape(2, 8, 16, 6, 1'b1));

  // LATENT_BITS 5 to 7 on both links, with one latent so that the width is the only cause
  for (int code = 5; code <= 7; code++) begin
    fr_refuse(fr_shape(2, 8, 1, 6 - code, 1'b0), code == 5);
    fr_refuse(fr_shape(2, 8, 1, 6 - code, 1'b1));
  end
  fr_refuse(16'hFC1B);
  fr_refuse(16'h7FFF);

  // every width on the full link, the stride rule kept beside the format
  fr_accept(fr_shape(2, 8, 16, 6, 1'b0));
  fr_accept(fr_shape(1, 2, 16, 2, 1'b0));
  fr_accept(fr_shape(2, 1, 16, 3, 1'b0));
  fr_accept(fr_shape(1, 1, 16, 4, 1'b0));
  fr_accept(fr_shape(2, 4, 16, 5, 1'b0));

  // two causes in one value, counted once
  fr_refuse(fr_shape(1, 3, 4, 0, 1'b0), 1'b1);
  fr_refuse(fr_shape(1, 8, 11, 3, 1'b1));
  fr_refuse(fr_shape(1, 5, 16, 6, 1'b1));

  // bit 15 is ignored on a legal value and reads as 0
  fr_accept(16'h8000 | fr_shape(1, 2, 5, 6, 1'b1));
  fr_accept(fr_shape(2, 8, 16, 6, 1'b0));

  // the half-link edge once more, which the run state then keeps
  fr_accept(fr_shape(2, 4, 8, 4, 1'b1));

  // the run state refuses legal and illegal values alike with REFUSED alone
  env.enter_run();
  env.wait_cycles(1000);
  refused_before = sr_refused;
  sr_refuse(fr_shape(2, 8, 16, 6, 1'b0), 1'b0, 1'b0);
  sr_refuse(fr_shape(2, 8, 16, 2, 1'b1), 1'b0, 1'b0);
  sr_refuse(fr_shape(2, 8, 11, 3, 1'b1), 1'b0, 1'b0);
  sr_refuse(fr_shape(2, 8, 1, 0, 1'b0), 1'b0, 1'b0);
  if (sr_refused - refused_before != 4)
    env.error($sformatf("%0d run-state refusals counted, 4 written", sr_refused - refused_before));
  env.wait_cycles(2000);

  // counters, flags and the format of the frames against the models
  indices = {CntRefusedWrites, CntFramingErrors, CntParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntTmrCorrected, CntSuspectFrames};
  env.check_counters(indices);
  if (env.chain.cfg.shape != bz_shape_t'(sr_shape[ShapeWidth-1:0]))
    env.error($sformatf("the chain model runs SHAPE %h, the block holds %h",
                        16'(env.chain.cfg.shape), sr_shape));
  if (fr_cases != 30) env.error($sformatf("%0d SHAPE values tried, 30 written", fr_cases));
  if (env.half_frames_checked < 500 || env.full_frames_checked < 500)
    env.error($sformatf("%0d half-link and %0d full-link frames compared, 500 of each needed",
                        env.half_frames_checked, env.full_frames_checked));
  $display("format_refused: %0d values, %0d writes accepted, %0d refused, REFUSED_WRITES %0d, SHAPE %h, %0d full and %0d half frames compared",
           fr_cases, sr_accepted_writes, sr_refused_writes, sr_refused, sr_shape,
           env.full_frames_checked, env.half_frames_checked);
  pass_or_fail(2000, 0);
endtask
