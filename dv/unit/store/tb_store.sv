module tb_store;

  bit encoder_done;
  bit decoder_done;
  bit enabled_done;
  int unsigned encoder_checks;
  int unsigned decoder_checks;
  int unsigned enabled_checks;
  int unsigned encoder_errors;
  int unsigned decoder_errors;
  int unsigned enabled_errors;

  // the encoder's map and the decoder's map side by side, each on its own clock
  tb_store_bench #(
      .Decoder(1'b0)
  ) u_encoder (
      .done_o  (encoder_done),
      .checks_o(encoder_checks),
      .errors_o(encoder_errors)
  );

  tb_store_bench #(
      .Decoder(1'b1)
  ) u_decoder (
      .done_o  (decoder_done),
      .checks_o(decoder_checks),
      .errors_o(decoder_errors)
  );

  // the encoder's map enabled from reset, as in the top
  tb_store_bench #(
      .Decoder    (1'b0),
      .EnableReset(1'b1)
  ) u_enabled (
      .done_o  (enabled_done),
      .checks_o(enabled_checks),
      .errors_o(enabled_errors)
  );

  initial begin
    wait (encoder_done && decoder_done && enabled_done);
    $display("%0d checks, %0d errors", encoder_checks + decoder_checks + enabled_checks,
             encoder_errors + decoder_errors + enabled_errors);
    if (encoder_errors != 0 || decoder_errors != 0 || enabled_errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
