// Reset synchronizer: asynchronous assertion, synchronous release
module arr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  logic [STAGES-1:0] sync_chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_chain <= '0;
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  // The input gates the output too, so reset reaches every flop in the same cycle even when
  // the chain powers up high, which simulation from random state relies on
  assign rst_n_out = sync_chain[STAGES-1] && rst_n_in;

endmodule
