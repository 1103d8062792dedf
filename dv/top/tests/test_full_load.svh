// One part of one store loaded over I2C at 1 Mbit/s and read back, then frames in the run
// state. The part's golden words start as the complement of the words loaded, so a load
// that does not land shows in the readback and in the frames. The parts of both stores
// together cover every word.
task automatic test_full_load(input int store, input int part, input int parts);
  logic [15:0] words[$];
  int indices[$];
  int total;
  int first;
  int last;
  int chunk;
  int accepts;
  planned_cycles = 2_500_000;
  env.ro_rx.ready_percent = 80;
  env.params.draw_decoder(seed * 7 + 6);
  total = (store == EncoderStore) ? ParamWords : DecParamWords;
  first = total * part / parts;
  last  = total * (part + 1) / parts;
  $display("full_load: %s words %0d to %0d", (store == EncoderStore) ? "encoder" : "decoder",
           first, last - 1);

  // golden words of both stores, the part inverted
  vif.rst_n = 1'b0;
  env.wait_cycles(4);
  deposit_golden();
  deposit_dec_golden();
  for (int address = first; address < last; address++) begin
    golden_data = ~((store == EncoderStore) ? env.params.words[address] :
        env.params.dec_words[address]);
    #1ps;
    if (store == EncoderStore) `BZ_GOLDEN_MEM[address] = golden_code;
    else `BZ_DEC_GOLDEN_MEM[address] = golden_code;
  end
  env.hard_reset(8);
  env.wait_cycles(ScrubRoundCycles + 100);
  env.write_settings(48);

  // the decoder is enabled ahead of its loads, so every load also refreshes its working word
  if (store == DecoderStore) begin
    env.write_anomaly_mode({2'(ModeEither), 2'(ModeReconstruction)});
    dec_probe_on = 1'b1;
  end

  chunk = 128;
  for (int address = first; address < last; address += chunk) begin
    words = {};
    for (int i = address; i < address + chunk && i < last; i++) begin
      words.push_back((store == EncoderStore) ? env.params.words[i] : env.params.dec_words[i]);
    end
    if (store == EncoderStore) env.param_load(address, words);
    else env.dec_param_load(address, words);
  end
  for (int address = first; address < last; address += chunk) begin
    if (store == EncoderStore) env.param_check(address, (address + chunk <= last) ? chunk :
                                                   last - address);
    else env.dec_param_check(address, (address + chunk <= last) ? chunk : last - address);
  end
  $display("full_load: load and readback of %0d words done at cycle %0d", last - first,
           env.now());

  env.enter_run();
  env.start_frames(env.now() + 50);
  env.wait_until(env.now() + 54);
  accepts = 0;
  for (int slot = 60; slot < 600; slot += 5) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(612, 3));
  env.drain(10_000);
  if (store == DecoderStore && dec_probe_slots < 550)
    env.error($sformatf("only %0d slots of the decoder compared", dec_probe_slots));
  indices = {
    CntRefusedWrites,
    CntAccepts,
    CntFramingErrors,
    CntGoldenCorrected,
    CntGoldenUncorrectable,
    CntParityHits,
    CntDecGoldenCorrected,
    CntDecGoldenUncorrectable,
    CntDecParityHits
  };
  env.check_counters(indices);
  pass_or_fail(600, accepts);
endtask
