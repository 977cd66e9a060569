// Open, pick and result rules of the AES pass chains
module arr_esp_hmac_chains_checker #(
    parameter int unsigned CHAINS  = 28,
    parameter int unsigned CHAIN_W = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               chains_aes_free,
    input logic               aes_chains_open_valid,
    input logic               chains_aes_pick_valid,
    input logic               aes_chains_pick,
    input logic [ CHAINS-1:0] pick_grant,
    input logic [ CHAINS-1:0] chain_ready,
    input logic               aes_chains_result_valid,
    input logic [CHAIN_W-1:0] aes_chains_result_chain,
    input logic [ CHAINS-1:0] chain_valid,
    input logic [ CHAINS-1:0] chain_busy
);

  assert_open_free :
  assert property (@(posedge clk) disable iff (!rst_n) aes_chains_open_valid |-> chains_aes_free);

  // The registered ready bits never pick a chain that is not ready now
  assert_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_chains_pick |-> chains_aes_pick_valid && $onehot(
      pick_grant
  ) && (pick_grant & ~chain_ready) == '0);

  // Each chain has one block in a lane at most, and its result comes back to it
  assert_result_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_chains_result_valid |->
      chain_valid[aes_chains_result_chain] && chain_busy[aes_chains_result_chain]);

endmodule

bind arr_esp_hmac_chains arr_esp_hmac_chains_checker #(
    .CHAINS (CHAINS),
    .CHAIN_W(CHAIN_W)
) checker_inst (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .chains_aes_free        (chains_aes_free),
    .aes_chains_open_valid  (aes_chains_open_valid),
    .chains_aes_pick_valid  (chains_aes_pick_valid),
    .aes_chains_pick        (aes_chains_pick),
    .pick_grant             (pick_grant),
    .chain_ready            (chain_ready),
    .aes_chains_result_valid(aes_chains_result_valid),
    .aes_chains_result_chain(aes_chains_result_chain),
    .chain_valid            (chain_valid),
    .chain_busy             (chain_busy)
);
