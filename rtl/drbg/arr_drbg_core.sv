// CTR_DRBG engine with AES-256 and the derivation function, on one iterative AES core.
// Seed material is streamed once through the three BCC chains of Block_Cipher_df, which
// run side by side (three AES operations per 16-byte block), so the input string is
// never stored. Generate runs the counter blocks, then the update with no additional
// input, and a generate past the reseed interval reseeds from the entropy port first.
module arr_drbg_core
  import arr_pkg::*;
  import arr_drbg_pkg::*;
(
    input  logic                              clk,
    // The bound checker samples rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              abort,
    input  logic      [RESEED_INTERVAL_W-1:0] reseed_interval,
    input  logic                              req_valid,
    output logic                              req_ready,
    input  core_req_t                         req,
    input  logic      [    EXTRA_BYTES*8-1:0] req_extra,
    input  logic                              sample_valid,
    output logic                              sample_ready,
    input  logic      [                  7:0] sample_data,
    output logic                              out_valid,
    input  logic                              out_ready,
    output logic      [                127:0] out_block,
    output logic                              done,
    output logic                              instantiated
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_DF_INIT,
    S_DF_FEED,
    S_DF_CHAIN,
    S_DF_OUT,
    S_UPDATE,
    S_GENERATE,
    S_OUTPUT
  } state_e;

  // Seed source of a derivation
  typedef enum logic [1:0] {
    PART_LENGTHS,
    PART_ENTROPY,
    PART_EXTRA,
    PART_PAD
  } part_e;

  state_e state_q;
  core_op_e op_q;
  logic seeding_q;
  logic [1:0] step_q;
  logic [BLOCK_COUNT_W-1:0] blocks_q;
  logic [RESEED_INTERVAL_W:0] reseed_counter_q;
  logic reseed_due;

  // Working state
  logic [255:0] key_q;
  logic [127:0] v_q;
  logic [127:0] chain_q[3];
  logic [127:0] temp_q[3];
  logic [127:0] x_q;

  // AES core
  logic aes_start;
  logic aes_busy;
  logic aes_done;
  logic [255:0] aes_key;
  logic [127:0] aes_block_in;
  logic [127:0] aes_block_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [255:0] aes_key_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aes_wait_q;
  logic aes_free;
  logic op_done;
  logic last_step;

  // Seed string assembly
  part_e part_q;
  logic [SAMPLE_COUNT_W-1:0] part_left_q;
  logic [EXTRA_BYTES*8-1:0] extra_q;
  logic extra_present_q;
  logic [63:0] lengths_q;
  logic [119:0] assembly_q;
  logic [3:0] assembly_pos_q;
  logic padded_q;
  logic block_full_q;
  logic block_last_q;
  logic [127:0] block_q;
  logic byte_valid;
  logic [7:0] byte_data;
  logic byte_take;
  logic assembly_stall;
  logic [127:0] provided;

  assign reseed_due = (reseed_counter_q > {1'b0, reseed_interval});
  assign req_ready = (state_q == S_IDLE) && !abort;
  assign aes_free = !aes_busy && !aes_wait_q;
  assign op_done = aes_wait_q && aes_done;
  assign last_step = (step_q == 2'd2);

  // AES operation per step
  always_comb begin
    aes_start = 1'b0;
    aes_key = key_q;
    aes_block_in = v_q + 128'd1;
    unique case (state_q)
      S_DF_INIT: begin
        aes_start = aes_free;
        aes_key = DF_KEY;
        aes_block_in = {30'd0, step_q, 96'd0};
      end
      S_DF_CHAIN: begin
        aes_start = aes_free;
        aes_key = DF_KEY;
        aes_block_in = chain_q[step_q] ^ block_q;
      end
      S_DF_OUT: begin
        aes_start = aes_free;
        aes_key = {chain_q[0], chain_q[1]};
        aes_block_in = x_q;
      end
      S_UPDATE: begin
        aes_start = aes_free;
      end
      S_GENERATE: begin
        aes_start = aes_free && (blocks_q != '0);
      end
      default: begin
      end
    endcase
    if (abort) begin
      aes_start = 1'b0;
    end
  end

  arr_aes_iter aes (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (aes_start),
      .decrypt  (1'b0),
      .key_size (KEY_256),
      .key      (aes_key),
      .block_in (aes_block_in),
      .busy     (aes_busy),
      .done     (aes_done),
      .block_out(aes_block_out),
      .key_last (aes_key_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_wait_q <= 1'b0;
    end else if (aes_start) begin
      aes_wait_q <= 1'b1;
    end else if (aes_done || abort) begin
      aes_wait_q <= 1'b0;
    end
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      op_q <= CORE_GENERATE;
      seeding_q <= 1'b0;
      step_q <= '0;
      blocks_q <= '0;
    end else if (abort) begin
      state_q <= S_IDLE;
      seeding_q <= 1'b0;
      step_q <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (req_valid) begin
            op_q <= req.op;
            blocks_q <= req.blocks;
            step_q <= '0;
            // A generate that is due a reseed derives a new seed first
            seeding_q <= (req.op != CORE_GENERATE) || reseed_due;
            state_q <= ((req.op != CORE_GENERATE) || reseed_due) ? S_DF_INIT : S_GENERATE;
          end
        end
        S_DF_INIT: begin
          if (op_done) begin
            step_q <= step_q + 1'b1;
            if (last_step) begin
              step_q  <= '0;
              state_q <= S_DF_FEED;
            end
          end
        end
        S_DF_FEED: begin
          if (block_full_q) begin
            state_q <= S_DF_CHAIN;
          end
        end
        S_DF_CHAIN: begin
          if (op_done) begin
            step_q <= step_q + 1'b1;
            if (last_step) begin
              step_q  <= '0;
              state_q <= block_last_q ? S_DF_OUT : S_DF_FEED;
            end
          end
        end
        S_DF_OUT: begin
          if (op_done) begin
            step_q <= step_q + 1'b1;
            if (last_step) begin
              step_q  <= '0;
              state_q <= S_UPDATE;
            end
          end
        end
        S_UPDATE: begin
          if (op_done) begin
            step_q <= step_q + 1'b1;
            if (last_step) begin
              step_q <= '0;
              seeding_q <= 1'b0;
              // After a seeding update a generate still has its blocks to run
              state_q <= (seeding_q && (op_q == CORE_GENERATE)) ? S_GENERATE : S_IDLE;
            end
          end
        end
        S_GENERATE: begin
          if (blocks_q == '0) begin
            state_q <= S_UPDATE;
          end else if (op_done) begin
            state_q <= S_OUTPUT;
          end
        end
        S_OUTPUT: begin
          if (out_ready) begin
            blocks_q <= blocks_q - 1'b1;
            state_q  <= S_GENERATE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign out_valid = (state_q == S_OUTPUT) && !abort;
  assign out_block = x_q;

  // Operation results
  always_ff @(posedge clk) begin
    if (op_done) begin
      unique case (state_q)
        S_DF_INIT, S_DF_CHAIN: chain_q[step_q] <= aes_block_out;
        S_DF_OUT: begin
          x_q <= aes_block_out;
          temp_q[step_q] <= aes_block_out;
        end
        S_UPDATE: temp_q[step_q] <= aes_block_out ^ provided;
        S_GENERATE: x_q <= aes_block_out;
        default: begin
        end
      endcase
    end
    // The third chain's last value is X, the first input of the output stage
    if ((state_q == S_DF_CHAIN) && op_done && last_step && block_last_q) begin
      x_q <= aes_block_out;
    end
  end

  // Key and V. The seed from the derivation sits in temp_q until the update overwrites it,
  // so the update xors each new block with the seed block it replaces.

  always_comb begin
    provided = '0;
    if (seeding_q) begin
      provided = temp_q[step_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q <= '0;
      v_q <= '0;
      instantiated <= 1'b0;
      reseed_counter_q <= '0;
    end else if (abort) begin
      key_q <= '0;
      v_q <= '0;
      instantiated <= 1'b0;
      reseed_counter_q <= '0;
    end else begin
      if ((state_q == S_IDLE) && req_valid && (req.op == CORE_INSTANTIATE)) begin
        key_q <= '0;
        v_q <= '0;
        instantiated <= 1'b0;
      end
      if ((state_q == S_GENERATE) && aes_start) begin
        v_q <= v_q + 128'd1;
      end
      if (state_q == S_UPDATE) begin
        if (aes_start) begin
          v_q <= v_q + 128'd1;
        end
        if (op_done && last_step) begin
          key_q <= {temp_q[0], temp_q[1]};
          v_q <= aes_block_out ^ provided;
          instantiated <= 1'b1;
          reseed_counter_q <= seeding_q ? (RESEED_INTERVAL_W + 1)'(1) : reseed_counter_q + 1'b1;
        end
      end
    end
  end

  assign done = (state_q == S_UPDATE) && op_done && last_step && !(seeding_q && (op_q == CORE_GENERATE));

  // Seed string: lengths, entropy samples, the extra bytes, then 0x80 and zeros to a block
  always_comb begin
    byte_valid = 1'b0;
    byte_data  = '0;
    unique case (part_q)
      PART_LENGTHS: begin
        byte_valid = 1'b1;
        byte_data  = lengths_q[63:56];
      end
      PART_ENTROPY: begin
        byte_valid = sample_valid;
        byte_data  = sample_data;
      end
      PART_EXTRA: begin
        byte_valid = 1'b1;
        byte_data  = extra_q[EXTRA_BYTES*8-1-:8];
      end
      default: begin
        byte_valid = 1'b1;
        byte_data  = padded_q ? 8'h00 : 8'h80;
      end
    endcase
  end

  // The next block fills behind the one in the chains, up to its last byte
  assign assembly_stall = !seeding_q || (state_q == S_IDLE) || abort
      || (block_full_q && (assembly_pos_q == 4'd15))
      || ((part_q == PART_PAD) && padded_q && (assembly_pos_q == '0));
  assign byte_take = !assembly_stall && byte_valid;
  assign sample_ready = !assembly_stall && (part_q == PART_ENTROPY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= PART_LENGTHS;
      part_left_q <= '0;
      extra_present_q <= 1'b0;
      assembly_pos_q <= '0;
      padded_q <= 1'b0;
      block_full_q <= 1'b0;
      block_last_q <= 1'b0;
    end else if (abort || (state_q == S_IDLE)) begin
      part_q <= PART_LENGTHS;
      part_left_q <= SAMPLE_COUNT_W'(8);
      extra_present_q <= req.extra && (req.op != CORE_GENERATE);
      assembly_pos_q <= '0;
      padded_q <= 1'b0;
      block_full_q <= 1'b0;
      block_last_q <= 1'b0;
    end else begin
      if ((state_q == S_DF_CHAIN) && op_done && last_step) begin
        block_full_q <= 1'b0;
      end
      if (byte_take) begin
        assembly_pos_q <= assembly_pos_q + 1'b1;
        if (assembly_pos_q == 4'd15) begin
          block_full_q <= 1'b1;
          block_last_q <= (part_q == PART_PAD);
        end
        part_left_q <= part_left_q - 1'b1;
        unique case (part_q)
          PART_LENGTHS: begin
            if (part_left_q == SAMPLE_COUNT_W'(1)) begin
              part_q <= PART_ENTROPY;
              part_left_q <= (op_q == CORE_INSTANTIATE) ? SAMPLE_COUNT_W'(INSTANTIATE_SAMPLES) :
                  SAMPLE_COUNT_W'(RESEED_SAMPLES);
            end
          end
          PART_ENTROPY: begin
            if (part_left_q == SAMPLE_COUNT_W'(1)) begin
              part_q <= extra_present_q ? PART_EXTRA : PART_PAD;
              part_left_q <= SAMPLE_COUNT_W'(EXTRA_BYTES);
            end
          end
          PART_EXTRA: begin
            if (part_left_q == SAMPLE_COUNT_W'(1)) begin
              part_q <= PART_PAD;
            end
          end
          default: begin
            padded_q <= 1'b1;
          end
        endcase
      end
    end
  end

  // The lengths word and the extra bytes shift out a byte at a time
  always_ff @(posedge clk) begin
    if (state_q == S_IDLE) begin
      lengths_q <= {
        32'(((req.op == CORE_INSTANTIATE) ? INSTANTIATE_SAMPLES : RESEED_SAMPLES)
            + ((req.extra && (req.op != CORE_GENERATE)) ? EXTRA_BYTES : 0)),
        SEED_BYTES
      };
      extra_q <= req_extra;
    end else begin
      if (byte_take && (part_q == PART_LENGTHS)) begin
        lengths_q <= {lengths_q[55:0], 8'h00};
      end
      if (byte_take && (part_q == PART_EXTRA)) begin
        extra_q <= {extra_q[EXTRA_BYTES*8-9:0], 8'h00};
      end
    end
    if (byte_take) begin
      assembly_q <= {assembly_q[111:0], byte_data};
    end
    if (byte_take && (assembly_pos_q == 4'd15)) begin
      block_q <= {assembly_q[119:0], byte_data};
    end
  end

endmodule
