module bz_rst_sync #(
    parameter bit SyncAssert = 1'b0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic [2:0] rst_no
);

  // three independent synchronizers, so an upset in one resets one copy only
  for (genvar k = 0; k < 3; k++) begin : g_sync
    (* keep *) logic [1:0] stage_q;

    if (SyncAssert) begin : g_sync_assert
      // assertion also waits for a clock edge, so the logic behind it stops on an edge
      (* keep *) always_ff @(posedge clk_i) begin
        stage_q <= {stage_q[0], rst_ni};
      end
    end else begin : g_async_assert
      (* keep *) always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_q <= 2'b00;
        end else begin
          stage_q <= {stage_q[0], 1'b1};
        end
      end
    end

    assign rst_no[k] = stage_q[1];
  end

endmodule
