// Block dispatch of the hash cluster. A core asks for its next block as soon as it starts one.
// We serve one core per cycle: a core ending an HMAC inner hash gets the outer block, a core
// whose context has its next block ready keeps that context, and any other core gets the next
// ready context in round-robin order. The loader then fills the core's shadow registers with
// the chaining value and the padded block while the core is still busy.
module arr_hash_dispatch
  import arr_hash_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Open
    input  logic                                open_fire,
    input  logic             [   CONTEXT_W-1:0] open_context,
    input  hash_open_t                          open_request,
    // Cores
    input  logic             [   NUM_CORES-1:0] core_dispatch_request,
    input  logic             [   NUM_CORES-1:0] core_dispatch_live,
    input  logic             [   NUM_CORES-1:0] core_dispatch_running,
    input  hash_job_t                           core_dispatch_current            [NUM_CORES],
    output logic             [   NUM_CORES-1:0] dispatch_core_grant,
    output hash_job_t                           dispatch_core_job,
    output logic             [   NUM_CORES-1:0] loader_core_word_valid,
    output logic             [             2:0] loader_core_word_index,
    output logic             [           127:0] loader_core_word,
    output logic             [   NUM_CORES-1:0] loader_core_chain_valid,
    output hash_words_t                         loader_core_chain,
    output logic             [   NUM_CORES-1:0] loader_core_done,
    input  logic             [   NUM_CORES-1:0] core_out_valid,
    input  hash_out_t                           core_out                         [NUM_CORES],
    output logic             [   NUM_CORES-1:0] core_out_taken,
    // Context table
    input  logic             [NUM_CONTEXTS-1:0] contexts_dispatch_available,
    input  logic             [NUM_CONTEXTS-1:0] contexts_dispatch_continuable,
    input  logic             [NUM_CONTEXTS-1:0] contexts_dispatch_ends_hash,
    output logic                                dispatch_contexts_claim_valid,
    output logic             [   CONTEXT_W-1:0] dispatch_contexts_claim_context,
    output logic             [   CONTEXT_W-1:0] dispatch_contexts_lookup_context,
    input  hash_block_info_t                    contexts_dispatch_block,
    output logic                                dispatch_contexts_grant_valid,
    output logic                                loader_contexts_read_valid,
    output logic             [   CONTEXT_W+3:0] loader_contexts_read_addr,
    input  logic             [           127:0] contexts_loader_read_data,
    output logic                                loader_contexts_free_valid,
    output logic             [   CONTEXT_W-1:0] loader_contexts_free_context,
    output logic                                dispatch_contexts_release_valid,
    output logic             [   CONTEXT_W-1:0] dispatch_contexts_release_context,
    // Result queue
    output logic                                dispatch_result_valid,
    output hash_out_t                           dispatch_result,
    input  logic                                result_dispatch_pop
);

  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);

  // Decision stage
  logic [NUM_CORES-1:0] core_candidates;
  logic [NUM_CORES-1:0] core_pick;
  logic [CORE_W-1:0] core_index;
  logic core_pick_valid;
  logic [NUM_CONTEXTS-1:0] context_candidates;
  logic [NUM_CONTEXTS-1:0] context_pick;
  logic [CONTEXT_W-1:0] context_index;
  logic context_pick_valid;
  logic [CREDIT_W-1:0] credits;
  logic credit_free;
  hash_job_t current;

  logic decide_valid;
  logic decide_table;
  logic decide_reserve;
  logic [CONTEXT_W-1:0] decide_context;
  block_source_e decide_source;
  block_role_e decide_role;

  logic d1_valid;
  logic [CORE_W-1:0] d1_core;
  logic [CONTEXT_W-1:0] d1_context;
  block_source_e d1_source;
  block_role_e d1_role;

  assign credit_free = (credits != '0);

  // The core decided last cycle is still requesting, because its grant lands only now
  always_comb begin
    core_candidates = core_dispatch_request;
    if (d1_valid) begin
      core_candidates[d1_core] = 1'b0;
    end
    context_candidates = contexts_dispatch_available &
        (credit_free ? '1 : ~contexts_dispatch_ends_hash);
  end

  arr_rr_arb #(
      .N(NUM_CORES)
  ) core_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (core_candidates),
      .advance    (1'b1),
      .grant      (core_pick),
      .grant_index(core_index),
      .grant_valid(core_pick_valid)
  );

  arr_rr_arb #(
      .N(NUM_CONTEXTS)
  ) context_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (context_candidates),
      .advance    (decide_table),
      .grant      (context_pick),
      .grant_index(context_index),
      .grant_valid(context_pick_valid)
  );

  function automatic block_role_e final_role(input hash_mode_e mode);
    return hmac_mode(mode) ? ROLE_INNER_LAST : ROLE_LAST;
  endfunction

  always_comb begin
    current = core_dispatch_current[core_index];
    decide_valid = 1'b0;
    decide_table = 1'b0;
    decide_reserve = 1'b0;
    decide_context = current.context_id;
    decide_source = SOURCE_TABLE;
    decide_role = ROLE_DATA;
    if (core_pick_valid) begin
      if (core_dispatch_live[core_index] && (current.role == ROLE_INNER_LAST)) begin
        decide_valid  = 1'b1;
        decide_source = SOURCE_OUTER;
        decide_role   = ROLE_OUTER;
      end else if (core_dispatch_running[core_index] && (current.role == ROLE_DATA) &&
                   contexts_dispatch_continuable[current.context_id] &&
                   (credit_free || !contexts_dispatch_ends_hash[current.context_id])) begin
        decide_valid = 1'b1;
        decide_source = SOURCE_CONTINUE;
        decide_reserve = contexts_dispatch_ends_hash[current.context_id];
        decide_role = decide_reserve ? final_role(current.mode) : ROLE_DATA;
      end else if (context_pick_valid) begin
        decide_valid = 1'b1;
        decide_table = 1'b1;
        decide_context = context_index;
        decide_reserve = contexts_dispatch_ends_hash[context_index];
        // The mode of a table pick is known only after the lookup, so the role is fixed there
        decide_role = decide_reserve ? ROLE_LAST : ROLE_DATA;
      end
    end
  end

  assign dispatch_contexts_claim_valid   = decide_table;
  assign dispatch_contexts_claim_context = context_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      credits  <= CREDIT_W'(RESULT_DEPTH);
    end else begin
      d1_valid <= decide_valid;
      credits  <= credits - CREDIT_W'(decide_reserve) + CREDIT_W'(result_dispatch_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      d1_core <= core_index;
      d1_context <= decide_context;
      d1_source <= decide_source;
      d1_role <= decide_role;
    end
  end

  // Grant stage
  hash_load_t load_push;

  assign dispatch_contexts_lookup_context = d1_context;
  assign dispatch_contexts_grant_valid = d1_valid && (d1_source != SOURCE_OUTER);

  always_comb begin
    dispatch_core_grant = '0;
    if (d1_valid) begin
      dispatch_core_grant[d1_core] = 1'b1;
    end
    dispatch_core_job.context_id = d1_context;
    dispatch_core_job.alg = contexts_dispatch_block.alg;
    dispatch_core_job.mode = contexts_dispatch_block.mode;
    dispatch_core_job.source = d1_source;
    dispatch_core_job.role = d1_role;
    if ((d1_source == SOURCE_TABLE) && (d1_role == ROLE_LAST)) begin
      dispatch_core_job.role = final_role(contexts_dispatch_block.mode);
    end

    load_push.core = d1_core;
    load_push.context_id = d1_context;
    load_push.source = d1_source;
    load_push.block = contexts_dispatch_block;
  end

  // Loader queue. Each core has at most one grant outstanding, so it never fills.
  logic load_queue_ready;
  logic load_valid;
  logic load_pop;
  hash_load_t load_head;
  logic [$clog2(NUM_CORES+1)-1:0] load_queue_count;

  arr_fifo #(
      .T    (hash_load_t),
      .DEPTH(NUM_CORES)
  ) load_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d1_valid),
      .in_ready (load_queue_ready),
      .in_data  (load_push),
      .out_valid(load_valid),
      .out_ready(load_pop),
      .out_data (load_head),
      .count    (load_queue_count)
  );

  // Loader issue. A block takes one read per 16-byte word, an outer state one cycle.
  logic issue_active;
  hash_load_t issue;
  logic [2:0] issue_word;
  logic issue_reads_words;
  logic issue_last;
  logic [2:0] issue_word_last;

  assign issue_reads_words = (issue.source != SOURCE_OUTER);
  assign issue_word_last = (issue_reads_words && wide(
      issue.block.alg
  )) ? 3'd7 : issue_reads_words ? 3'd3 : 3'd0;
  assign issue_last = issue_active && (issue_word == issue_word_last);
  assign load_pop = !issue_active || issue_last;

  assign loader_contexts_read_valid = issue_active && issue_reads_words;
  assign loader_contexts_read_addr = {
    issue.context_id,
    wide(
        issue.block.alg
    ) ? issue.block.head_word + {1'b0, issue_word} : {1'b0, issue.block.head_word[2:0] + issue_word}
  };
  assign loader_contexts_free_valid = issue_last && issue_reads_words;
  assign loader_contexts_free_context = issue.context_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_word   <= '0;
    end else begin
      if (load_pop) begin
        issue_active <= load_valid;
        issue_word   <= '0;
      end else begin
        issue_word <= issue_word + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_pop && load_valid) begin
      issue <= load_head;
    end
  end

  // Chaining and outer state tables
  logic chain_write;
  logic [CONTEXT_W-1:0] chain_write_context;
  hash_words_t chain_write_words;
  hash_words_t chain_read_words;
  hash_words_t outer_read_words;
  logic chain_read;
  logic outer_read;

  assign chain_read = issue_active && (issue_word == '0) && (issue.source == SOURCE_TABLE);
  assign outer_read = issue_active && (issue.source == SOURCE_OUTER);

  arr_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CONTEXTS)
  ) chain_table (
      .clk         (clk),
      .write_enable(chain_write),
      .write_addr  (chain_write_context),
      .write_data  (chain_write_words),
      .read_enable (chain_read),
      .read_addr   (issue.context_id),
      .read_data   (chain_read_words)
  );

  arr_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CONTEXTS)
  ) outer_table (
      .clk         (clk),
      .write_enable(open_fire),
      .write_addr  (open_context),
      .write_data  (words_of_state(open_request.alg, open_request.outer_state)),
      .read_enable (outer_read),
      .read_addr   (issue.context_id),
      .read_data   (outer_read_words)
  );

  // Loader fill: padding is applied to the words as they leave the buffer
  logic fill_valid;
  logic fill_chain;
  logic fill_outer;
  logic fill_words;
  logic fill_last;
  logic [2:0] fill_word;
  logic [CORE_W-1:0] fill_core;
  hash_block_info_t fill_block;
  logic [127:0] padded_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= issue_active;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active) begin
      fill_chain <= chain_read;
      fill_outer <= outer_read;
      fill_words <= issue_reads_words;
      fill_last  <= issue_last;
      fill_word  <= issue_word;
      fill_core  <= issue.core;
      fill_block <= issue.block;
    end
  end

  always_comb begin
    logic [ 7:0] block_end;
    logic [63:0] length_field;
    block_end = block_bytes(fill_block.alg);
    length_field = {24'h0, fill_block.bit_length};
    for (int j = 0; j < 16; j++) begin
      logic [7:0] position;
      position = {1'b0, fill_word, 4'(j)};
      if (position < fill_block.data_bytes) begin
        padded_word[127-8*j-:8] = contexts_loader_read_data[127-8*j-:8];
      end else if ((position == fill_block.data_bytes) && fill_block.marker) begin
        padded_word[127-8*j-:8] = 8'h80;
      end else begin
        padded_word[127-8*j-:8] = 8'h00;
      end
      if (fill_block.length && (position >= block_end - 8'd8)) begin
        padded_word[127-8*j-:8] = length_field[8*(block_end-8'd1-position)+:8];
      end
    end
  end

  always_comb begin
    loader_core_word_valid = '0;
    loader_core_chain_valid = '0;
    loader_core_done = '0;
    if (fill_valid) begin
      loader_core_word_valid[fill_core] = fill_words;
      loader_core_chain_valid[fill_core] = fill_chain || fill_outer;
      loader_core_done[fill_core] = fill_last;
    end
    loader_core_word_index = fill_word;
    loader_core_word = padded_word;
    loader_core_chain = fill_outer ? outer_read_words : chain_read_words;
  end

  // Sums leave one per cycle. An open writes the chaining table first, which can delay a
  // write-back but never a result.
  logic [NUM_CORES-1:0] out_pick;
  logic [CORE_W-1:0] out_index;
  logic out_pick_valid;
  logic out_take;
  hash_out_t out_head;

  assign out_head = core_out[out_index];
  assign out_take = out_pick_valid && (out_head.result || !open_fire);

  arr_rr_arb #(
      .N(NUM_CORES)
  ) out_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (core_out_valid),
      .advance    (out_take),
      .grant      (out_pick),
      .grant_index(out_index),
      .grant_valid(out_pick_valid)
  );

  assign core_out_taken = out_take ? out_pick : '0;
  assign dispatch_result_valid = out_take && out_head.result;
  assign dispatch_result = out_head;
  assign dispatch_contexts_release_valid = out_take && !out_head.result;
  assign dispatch_contexts_release_context = out_head.context_id;

  always_comb begin
    chain_write = open_fire || dispatch_contexts_release_valid;
    chain_write_context = open_fire ? open_context : out_head.context_id;
    chain_write_words = out_head.words;
    if (open_fire) begin
      chain_write_words = words_of_state(
        open_request.alg,
        hmac_mode(
          open_request.mode
        ) ? open_request.inner_state : initial_state(
          open_request.alg)
      );
    end
  end

  // Only the indices of the arbiters are used
  logic unused_dispatch;
  assign unused_dispatch = ^{core_pick, context_pick, load_queue_count, current.alg, current.source,
                             fill_block.mode, fill_block.head_word};

endmodule
