// Random-word sharing: a buffer fills only from its own grant, and a held word stays put
module arr_drbg_rand_arb_checker
  import arr_pkg::*;
#(
    parameter int unsigned NUM_CONSUMERS = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           drbg_rand_valid,
    input logic                           rand_drbg_ready,
    input logic       [NUM_CONSUMERS-1:0] grant,
    input logic       [NUM_CONSUMERS-1:0] rand_valid,
    input logic       [NUM_CONSUMERS-1:0] rand_ready,
    input rand_word_t [NUM_CONSUMERS-1:0] rand_word
);

  assert_ready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) rand_drbg_ready |-> ((grant & rand_valid) == '0));

  for (genvar consumer = 0; consumer < NUM_CONSUMERS; consumer++) begin : g_consumer
    assert_word_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rand_valid[consumer] && !rand_ready[consumer] && $stable(
        rand_word[consumer].fault
    ) |=> !rand_valid[consumer] || $stable(
        rand_word[consumer]
    ));

    assert_fill_only :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        rand_valid[consumer]
    ) |-> $past(
        drbg_rand_valid && rand_drbg_ready && grant[consumer]
    ));

    cover_taken :
    cover property (@(posedge clk) disable iff (!rst_n)
        rand_valid[consumer] && rand_ready[consumer]);
  end

endmodule

bind arr_drbg_rand_arb arr_drbg_rand_arb_checker #(
    .NUM_CONSUMERS(NUM_CONSUMERS)
) checker_inst (
    .clk            (clk),
    .rst_n          (rst_n),
    .drbg_rand_valid(drbg_rand_valid),
    .rand_drbg_ready(rand_drbg_ready),
    .grant          (grant),
    .rand_valid     (rand_valid),
    .rand_ready     (rand_ready),
    .rand_word      (rand_word)
);
