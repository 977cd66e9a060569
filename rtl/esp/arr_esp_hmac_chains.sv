// Chains of the HMAC framer's AES pass, one per outbound AES-CBC packet in progress. A packet
// takes a free chain at its first data block, and the chain then walks the packet's window
// entries one block at a time, because every block needs the ciphertext of the one before. A
// chain can be picked when its next block is in the window and none of its blocks is in a
// lane, and the ready chains are picked round-robin.
module arr_esp_hmac_chains
  import arr_pkg::*;
#(
    parameter  int unsigned CHAINS   = 28,
    parameter  int unsigned INDEX_W  = 11,
    parameter  int unsigned BLOCKS_W = 13,
    localparam int unsigned CHAIN_W  = $clog2(CHAINS)
) (
    input  logic                     clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                     chains_aes_free,
    input  logic                     aes_chains_open_valid,
    input  logic      [ INDEX_W-1:0] aes_chains_open_addr,
    input  logic      [BLOCKS_W-1:0] aes_chains_open_blocks,
    input  logic      [       127:0] aes_chains_open_iv,
    input  logic      [       255:0] aes_chains_open_key,
    input  key_size_e                aes_chains_open_key_size,
    input  logic      [ INDEX_W-1:0] aes_chains_tail,
    output logic                     chains_aes_pick_valid,
    input  logic                     aes_chains_pick,
    output logic      [ CHAIN_W-1:0] chains_aes_pick_chain,
    output logic      [ INDEX_W-1:0] chains_aes_pick_addr,
    input  logic      [ CHAIN_W-1:0] aes_chains_send_chain,
    output logic      [       127:0] chains_aes_send_value,
    output logic      [       255:0] chains_aes_send_key,
    output key_size_e                chains_aes_send_key_size,
    input  logic                     aes_chains_result_valid,
    input  logic      [ CHAIN_W-1:0] aes_chains_result_chain,
    input  logic      [       127:0] aes_chains_result_data
);

  logic [CHAINS-1:0] chain_valid;
  logic [CHAINS-1:0] chain_busy;
  logic [CHAINS-1:0][INDEX_W-1:0] chain_next;
  logic [CHAINS-1:0][BLOCKS_W-1:0] chain_left;
  logic [CHAINS-1:0][127:0] chain_value;
  logic [CHAINS-1:0][255:0] chain_key;
  key_size_e [CHAINS-1:0] chain_key_size;
  logic [CHAINS-1:0] chain_ready;
  logic [CHAINS-1:0] ready_q;
  logic [CHAINS-1:0] picked_q;
  logic [CHAINS-1:0] pick_request;
  logic [CHAINS-1:0] pick_grant;
  logic [CHAIN_W-1:0] free_chain;
  logic chain_done;

  // Lowest free chain
  always_comb begin
    free_chain = '0;
    chains_aes_free = 1'b0;
    for (int index = CHAINS - 1; index >= 0; index--) begin
      if (!chain_valid[index]) begin
        free_chain = CHAIN_W'(index);
        chains_aes_free = 1'b1;
      end
    end
  end

  // A chain's next block is in the window once the tail has passed it
  always_comb begin
    for (int index = 0; index < CHAINS; index++) begin
      chain_ready[index] = chain_valid[index] && !chain_busy[index] &&
          (chain_left[index] != '0) && (chain_next[index] != aes_chains_tail);
    end
  end

  // The pick works on the ready bits of the cycle before, which keeps the tail compare off
  // the window read address. A chain picked last cycle is masked because its busy bit was
  // not yet set, and every other change since only makes a chain ready later, never early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= '0;
      picked_q <= '0;
    end else begin
      ready_q  <= chain_ready;
      picked_q <= aes_chains_pick ? pick_grant : '0;
    end
  end

  assign pick_request = ready_q & ~picked_q;

  arr_rr_arb #(
      .N(CHAINS)
  ) pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .advance    (aes_chains_pick),
      .grant      (pick_grant),
      .grant_index(chains_aes_pick_chain),
      .grant_valid(chains_aes_pick_valid)
  );

  // The window read address goes to the RAM in the pick cycle, so it is selected by the
  // one-hot grant rather than the encoded chain number
  always_comb begin
    chains_aes_pick_addr = '0;
    for (int index = 0; index < CHAINS; index++) begin
      chains_aes_pick_addr |= pick_grant[index] ? chain_next[index] : '0;
    end
  end

  // Chain state
  assign chain_done = aes_chains_result_valid && (chain_left[aes_chains_result_chain] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid <= '0;
      chain_busy  <= '0;
    end else begin
      if (aes_chains_open_valid) begin
        chain_valid[free_chain] <= 1'b1;
      end
      if (chain_done) begin
        chain_valid[aes_chains_result_chain] <= 1'b0;
      end
      if (aes_chains_pick) begin
        chain_busy <= chain_busy | pick_grant;
      end
      if (aes_chains_result_valid) begin
        chain_busy[aes_chains_result_chain] <= 1'b0;
      end
    end
  end

  // The one-hot grant enables the per-chain steps, so no chain number is decoded on the pick path
  always_ff @(posedge clk) begin
    for (int index = 0; index < CHAINS; index++) begin
      if (aes_chains_open_valid && free_chain == CHAIN_W'(index)) begin
        chain_next[index] <= aes_chains_open_addr;
        chain_left[index] <= aes_chains_open_blocks;
      end else if (aes_chains_pick && pick_grant[index]) begin
        chain_next[index] <= chain_next[index] + 1'b1;
        chain_left[index] <= chain_left[index] - 1'b1;
      end
    end
    if (aes_chains_open_valid) begin
      chain_value[free_chain] <= aes_chains_open_iv;
      chain_key[free_chain] <= aes_chains_open_key;
      chain_key_size[free_chain] <= aes_chains_open_key_size;
    end
    if (aes_chains_result_valid) begin
      chain_value[aes_chains_result_chain] <= aes_chains_result_data;
    end

    // A finished chain drops its key, so no AES key stays behind after a zeroize
    if (chain_done) begin
      chain_key[aes_chains_result_chain] <= '0;
    end
  end

  // Send block fields of the chain picked last
  assign chains_aes_send_value = chain_value[aes_chains_send_chain];
  assign chains_aes_send_key = chain_key[aes_chains_send_chain];
  assign chains_aes_send_key_size = chain_key_size[aes_chains_send_chain];

endmodule
