// Random-word port shared by several consumers. Each consumer has a one-word buffer, and
// empty buffers are filled from the DRBG in round-robin order, so every output is a flop
// and a slow consumer never holds a word that another one is waiting for. A buffered word
// that no longer matches the DRBG's state is dropped: a good word when the DRBG fails or
// is uninstantiated, a fault word once the DRBG stops offering them.
module arr_drbg_rand_arb
  import arr_pkg::*;
#(
    parameter int unsigned NUM_CONSUMERS = 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           drbg_usable,
    input  logic                           drbg_rand_valid,
    output logic                           rand_drbg_ready,
    input  rand_word_t                     drbg_rand_word,
    output logic       [NUM_CONSUMERS-1:0] rand_valid,
    input  logic       [NUM_CONSUMERS-1:0] rand_ready,
    output rand_word_t [NUM_CONSUMERS-1:0] rand_word
);

  localparam int unsigned INDEX_W = (NUM_CONSUMERS > 1) ? $clog2(NUM_CONSUMERS) : 1;

  logic [NUM_CONSUMERS-1:0] request;
  logic [NUM_CONSUMERS-1:0] grant;
  logic [NUM_CONSUMERS-1:0] stale;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_W-1:0] grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_valid;
  logic fill;

  assign request = ~rand_valid;
  assign rand_drbg_ready = grant_valid;
  assign fill = drbg_rand_valid && grant_valid;

  arr_rr_arb #(
      .N(NUM_CONSUMERS)
  ) fill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (drbg_rand_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  for (genvar consumer = 0; consumer < NUM_CONSUMERS; consumer++) begin : g_buffer
    assign stale[consumer] = rand_word[consumer].fault ? !(drbg_rand_valid && drbg_rand_word.fault)
                                                       : !drbg_usable;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rand_valid[consumer] <= 1'b0;
      end else if (fill && grant[consumer]) begin
        rand_valid[consumer] <= 1'b1;
      end else if (rand_valid[consumer] && (rand_ready[consumer] || stale[consumer])) begin
        rand_valid[consumer] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (fill && grant[consumer]) begin
        rand_word[consumer] <= drbg_rand_word;
      end
    end
  end

endmodule
