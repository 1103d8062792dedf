// one bit of a row select copy in the dense layer, flipped in a cycle that uses the copy
`define DS_SELECT(k, f) dut.u_encoder.u_dense.g_latent[k].u_latent.g_filter[f].select_q
`define DS_VALID dut.u_encoder.u_dense.in_valid_i

localparam int DsPoints = 8;
localparam int DsFlips = 32;

task automatic ds_flip(input int point, input int bit_index);
  case (point)
    0: `DS_SELECT(0, 0) [bit_index] ^= 1'b1;
    1: `DS_SELECT(3, 5) [bit_index] ^= 1'b1;
    2: `DS_SELECT(5, 2) [bit_index] ^= 1'b1;
    3: `DS_SELECT(7, 7) [bit_index] ^= 1'b1;
    4: `DS_SELECT(9, 1) [bit_index] ^= 1'b1;
    5: `DS_SELECT(11, 4) [bit_index] ^= 1'b1;
    6: `DS_SELECT(13, 6) [bit_index] ^= 1'b1;
    default: `DS_SELECT(15, 3) [bit_index] ^= 1'b1;
  endcase
endtask

// Every flip must flag exactly the one frame that used the copy and count one parity hit.
// A frame that differs from the model must be suspect, which the upset checker enforces.
task automatic test_dense_select_upset();
  bz_rng rng;
  int hits_before;
  int hits_after;
  int flagged_before;
  int wrong_before;
  int wrong_frames;
  longint fault_cycle;
  int indices[$];
  rng = new(seed + 1700);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntParityHits), hits_before);

  wrong_frames = 0;
  for (int flip = 0; flip < DsFlips; flip++) begin
    env.wait_cycles(int'(rng.below(8)));
    while (`DS_VALID !== 1'b1) env.wait_cycles(1);
    flagged_before = int'(up_flagged);
    wrong_before = int'(up_wrong_flagged);
    fault_cycle = env.now();
    up_open_window(fault_cycle, 1);
    #1ps;
    ds_flip(flip % DsPoints, int'(rng.below(ConvOutSize)));
    env.wait_cycles(2 * TriggerLatency + 16);
    if (int'(up_flagged) != flagged_before + 1)
      env.error($sformatf(
                "select flip %0d at cycle %0d flagged %0d frames, expected 1",
                flip,
                fault_cycle,
                int'(up_flagged) - flagged_before
                ));
    wrong_frames += int'(up_wrong_flagged) - wrong_before;
  end

  up_read16(up_counter_pointer(CntParityHits), hits_after);
  if (hits_after != hits_before + DsFlips)
    env.error(
        $sformatf(
        "PARITY_HITS went from %0d to %0d over %0d select flips", hits_before, hits_after, DsFlips
        ));
  // a flip changes the latents only where the activations of its four inputs are not zero
  if (wrong_frames == 0) env.error("no select flip changed a frame");
  $display("dense_select_upset: %0d flips, %0d frames differ from the model, all suspect", DsFlips,
           wrong_frames);

  env.wait_cycles(400);
  indices = {CntSuspectFrames, CntFramingErrors};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  pass_or_fail(1000, 0);
endtask
