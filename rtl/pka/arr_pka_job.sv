// PKA job front end: takes a job from the scheduler and runs it through the core.
// It clears the operand memory, loads the curve constants of an ECC job, reads the key record
// (through the key store's unwrap port when it is private) and the input on the PKA stream,
// takes the job's random words, starts the routine and, on success, writes the result. The
// memory is cleared again before the job completes, so no key material outlives the job.
// An RSA job sends its key read while the first clear runs and holds the key words back
// until the clear has finished, so the clear hides behind the read latency and the unwrap.
module arr_pka_job
  import arr_pkg::*;
  import arr_pka_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           job_valid,
    output logic                           job_ready,
    // The ring travels with the job but is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  pka_job_t                       job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           done_valid,
    input  logic                           done_ready,
    output job_done_t                      done,
    output logic                           rd_cmd_valid,
    input  logic                           rd_cmd_ready,
    output dma_cmd_t                       rd_cmd,
    input  logic                           rd_data_valid,
    output logic                           rd_data_ready,
    // One job is in flight at a time, so the job and slot tags of beats and responses are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_beat_t                   rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           wr_cmd_valid,
    input  logic                           wr_cmd_ready,
    output dma_cmd_t                       wr_cmd,
    output logic                           wr_data_valid,
    input  logic                           wr_data_ready,
    output dma_wr_beat_t                   wr_data,
    input  logic                           wr_resp_valid,
    output logic                           wr_resp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_resp_t                   wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           unwrap_req_valid,
    input  logic                           unwrap_req_ready,
    output unwrap_req_t                    unwrap_req,
    input  logic                           unwrap_rsp_valid,
    output logic                           unwrap_rsp_ready,
    input  unwrap_rsp_t                    unwrap_rsp,
    output logic                           start_valid,
    input  logic                           start_ready,
    output seq_start_t                     start,
    input  logic                           core_done_valid,
    input  halt_status_e                   core_done_status,
    input  logic                           core_done_error,
    output mem_read_t                      host_read,
    input  logic         [     WORD_W-1:0] host_read_data,
    output mem_write_t                     host_write,
    output mem_write_t                     host_mirror_write,
    output logic                           clear_valid,
    output logic         [BANK_ADDR_W-1:0] clear_offset,
    output logic                           curve_start,
    output logic                           curve_p384,
    input  logic                           curve_done,
    output logic                           random_start,
    output logic         [            2:0] random_count,
    input  logic                           random_done,
    input  logic                           random_fault
);

  localparam int unsigned BEAT_WORDS = AXI_DATA_W / WORD_W;
  localparam int unsigned COUNT_W = KEY_COUNT_W;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_CLEAR_FRONT,
    STATE_CURVE,
    STATE_KEY_CMD,
    STATE_KEY_DATA,
    STATE_INPUT_CMD,
    STATE_INPUT_DATA,
    STATE_RANDOM,
    STATE_RUN_START,
    STATE_RUN_WAIT,
    STATE_OUT_CMD,
    STATE_OUT_DATA,
    STATE_OUT_RESP,
    STATE_CLEAR_BACK,
    STATE_DONE
  } state_e;

  localparam bank_t MODULUS_SIDE0 = '{side: 1'b0, kind: KIND_MODULUS};
  localparam bank_t MODULUS_SIDE1 = '{side: 1'b1, kind: KIND_MODULUS};
  localparam bank_t WORK_SIDE0 = '{side: 1'b0, kind: KIND_WORK};
  localparam logic [SLOT_W-1:0] RESULT_SLOT = 4'd5;
  localparam logic [SLOT_W-1:0] RESULT_HIGH_SLOT = 4'd11;
  localparam logic [SLOT_W-1:0] INPUT_SLOT = 4'd2;

  state_e state;
  logic [JOB_W-1:0] job_id;
  logic [ADDR_W-1:0] key_addr;
  logic [ADDR_W-1:0] src_addr;
  logic [ADDR_W-1:0] dst_addr;
  job_kind_e kind;
  key_layout_e key_layout;
  logic private_key;
  logic ecc;
  logic p384;
  logic [WORD_COUNT_W-1:0] half_words;
  logic [WORD_COUNT_W-1:0] full_words;
  logic [WORD_COUNT_W-1:0] input_words;
  logic [WORD_COUNT_W-1:0] output_words;
  logic [2:0] slot_shift;
  logic [2:0] table_shift;
  status_e status;
  logic cleared;
  logic front_clearing;
  logic [COUNT_W-1:0] key_words;
  logic [COUNT_W-1:0] sent_words;
  logic [3:0] segment_index;
  logic [WORD_COUNT_W-1:0] segment_word;
  logic [COUNT_W-1:0] clear_count;

  // Job decode and key layouts
  job_plan_t plan;
  key_segment_t segment;
  logic [3:0] segment_count;

  arr_pka_job_decode decode (
      .job          (job),
      .plan         (plan),
      .layout       (key_layout),
      .segment_index(segment_index),
      .segment      (segment),
      .segment_count(segment_count)
  );

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      job_id <= job.job;
      key_addr <= job.key_addr;
      src_addr <= job.src_addr;
      dst_addr <= job.dst_addr;
      kind <= plan.kind;
      key_layout <= plan.key_layout;
      ecc <= plan.ecc;
      p384 <= plan.p384;
      half_words <= plan.half_words;
      full_words <= plan.full_words;
      slot_shift <= plan.slot_shift;
      table_shift <= plan.table_shift;
      key_words <= plan.key_words;
      input_words <= plan.input_words;
      output_words <= plan.output_words;
      random_count <= plan.random_count;
    end
  end

  assign private_key = (key_layout != LAYOUT_RSA_PUBLIC) && (key_layout != LAYOUT_ECC_PUBLIC);

  // Job state
  logic job_supported;
  logic rd_last_word;
  logic word_taken;
  logic key_done;
  logic random_waiting;

  assign job_supported = plan.supported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      status <= ST_SUCCESS;
      clear_count <= '0;
      cleared <= 1'b1;
      front_clearing <= 1'b0;
      random_waiting <= 1'b0;
    end else begin
      if (front_clearing) begin
        clear_count <= clear_count + 1'b1;
        if (clear_count == COUNT_W'(BANK_DEPTH - 1)) begin
          front_clearing <= 1'b0;
        end
      end

      case (state)
        STATE_IDLE: begin
          if (job_valid) begin
            status <= job_supported ? ST_SUCCESS : ST_MALFORMED;
            if (!job_supported) begin
              state <= STATE_DONE;
            end else if (plan.ecc) begin
              state <= STATE_CLEAR_FRONT;
            end else begin
              state <= STATE_KEY_CMD;
              front_clearing <= 1'b1;
            end
            clear_count <= '0;
            cleared <= !job_supported;
          end
        end
        STATE_CLEAR_FRONT: begin
          clear_count <= clear_count + 1'b1;
          if (clear_count == COUNT_W'(BANK_DEPTH - 1)) begin
            state <= ecc ? STATE_CURVE : STATE_KEY_CMD;
          end
        end
        STATE_CURVE: begin
          if (curve_done) begin
            state <= STATE_KEY_CMD;
          end
        end
        STATE_KEY_CMD: begin
          if (rd_cmd_ready) begin
            state <= STATE_KEY_DATA;
          end
        end
        STATE_KEY_DATA: begin
          if (key_done) begin
            state <= (input_words == '0) ? STATE_RANDOM : STATE_INPUT_CMD;
          end
        end
        STATE_INPUT_CMD: begin
          if (rd_cmd_ready) begin
            state <= STATE_INPUT_DATA;
          end
        end
        STATE_INPUT_DATA: begin
          if (word_taken && rd_last_word) begin
            state <= STATE_RANDOM;
          end
        end

        // The status is settled a cycle after the last key or input word
        STATE_RANDOM: begin
          clear_count <= '0;
          if (!random_waiting) begin
            if (status != ST_SUCCESS) begin
              state <= STATE_CLEAR_BACK;
            end else if (random_count == '0) begin
              state <= STATE_RUN_START;
            end else begin
              random_waiting <= 1'b1;
            end
          end else if (random_done) begin
            random_waiting <= 1'b0;
            if (random_fault) begin
              status <= ST_FAULT_CHECK;
              state  <= STATE_CLEAR_BACK;
            end else begin
              state <= STATE_RUN_START;
            end
          end
        end
        STATE_RUN_START: begin
          if (start_ready) begin
            state <= STATE_RUN_WAIT;
          end
        end
        STATE_RUN_WAIT: begin
          if (core_done_valid) begin
            case (core_done_status)
              HALT_OK: state <= (output_words == '0) ? STATE_CLEAR_BACK : STATE_OUT_CMD;
              HALT_MALFORMED: begin
                status <= ST_MALFORMED;
                state  <= STATE_CLEAR_BACK;
              end
              HALT_INVALID: begin
                status <= ST_ICV_MISMATCH;
                state  <= STATE_CLEAR_BACK;
              end
              default: begin
                status <= ST_FAULT_CHECK;
                state  <= STATE_CLEAR_BACK;
              end
            endcase
            if (core_done_error) begin
              status <= ST_FAULT_CHECK;
              state  <= STATE_CLEAR_BACK;
            end
            clear_count <= '0;
          end
        end
        STATE_OUT_CMD: begin
          if (wr_cmd_ready) begin
            state <= STATE_OUT_DATA;
          end
        end
        STATE_OUT_DATA: begin
          if (wr_data_valid && wr_data_ready && wr_data.last) begin
            state <= STATE_OUT_RESP;
          end
        end
        STATE_OUT_RESP: begin
          if (wr_resp_valid) begin
            if (wr_resp.error) begin
              status <= ST_BUS_ERROR;
            end
            state <= STATE_CLEAR_BACK;
            clear_count <= '0;
          end
        end
        STATE_CLEAR_BACK: begin
          clear_count <= clear_count + 1'b1;
          if (clear_count == COUNT_W'(BANK_DEPTH - 1)) begin
            state   <= STATE_DONE;
            cleared <= 1'b1;
          end
        end
        STATE_DONE: begin
          if (done_ready) begin
            state <= STATE_IDLE;
          end
        end
        default: begin
          state <= STATE_IDLE;
        end
      endcase

      // A bus error outranks a failed unwrap, which outranks the routine's status
      if (rd_data_valid && rd_data_ready && rd_data.error
          && (status == ST_SUCCESS || status == ST_KEY_UNWRAP_FAIL)) begin
        status <= ST_BUS_ERROR;
      end
      if (unwrap_rsp_valid && unwrap_rsp_ready && unwrap_rsp.last && unwrap_rsp.fail
          && status == ST_SUCCESS) begin
        status <= ST_KEY_UNWRAP_FAIL;
      end
    end
  end

  assign job_ready = (state == STATE_IDLE);
  assign curve_start = (state == STATE_CLEAR_FRONT) && (clear_count == COUNT_W'(BANK_DEPTH - 1))
      && ecc;
  assign curve_p384 = p384;
  assign random_start = (state == STATE_RANDOM) && !random_waiting && (status == ST_SUCCESS)
      && (random_count != '0);
  assign clear_valid = (state == STATE_CLEAR_FRONT) || (state == STATE_CLEAR_BACK) || front_clearing;
  assign clear_offset = BANK_ADDR_W'(clear_count);

  // Read commands: the key record, then the input
  always_comb begin
    rd_cmd = '0;
    rd_cmd.job = job_id;
    rd_cmd.sg_count = '0;
    rd_cmd_valid = (state == STATE_KEY_CMD) || (state == STATE_INPUT_CMD);
    if (state == STATE_KEY_CMD) begin
      rd_cmd.addr   = key_addr;
      rd_cmd.length = LEN_W'({key_words, 3'b000});
    end else begin
      rd_cmd.addr   = src_addr;
      rd_cmd.length = LEN_W'({input_words, 3'b000});
    end
  end

  // Read beats are taken apart one word a cycle
  logic [AXI_DATA_W-1:0] beat_data;
  logic [2:0] beat_words;
  logic [1:0] beat_index;
  logic beat_last;
  logic word_valid;
  logic [WORD_W-1:0] word;
  logic word_ready;

  assign rd_data_ready = (beat_words == '0) && (state == STATE_KEY_DATA || state == STATE_INPUT_DATA);
  assign word_valid = (beat_words != '0);
  assign word = beat_data[beat_index*WORD_W+:WORD_W];
  assign word_taken = word_valid && word_ready;
  assign rd_last_word = beat_last && (beat_words == 3'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_words <= '0;
      beat_index <= '0;
    end else if (rd_data_valid && rd_data_ready) begin
      beat_words <= 3'(rd_data.bytes[BEAT_COUNT_W-1:3]);
      beat_index <= '0;
    end else if (word_taken) begin
      beat_words <= beat_words - 1'b1;
      beat_index <= beat_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_data_valid && rd_data_ready) begin
      beat_data <= rd_data.data;
      beat_last <= rd_data.last;
    end
  end

  // A private key record goes to the unwrap port, a public one straight to memory
  assign unwrap_req_valid = (state == STATE_KEY_DATA) && private_key && word_valid;
  assign unwrap_req.data  = word;
  assign unwrap_req.last  = rd_last_word;
  assign unwrap_rsp_ready = (state == STATE_KEY_DATA) && private_key && !front_clearing;

  always_comb begin
    case (state)
      STATE_KEY_DATA: word_ready = private_key ? unwrap_req_ready : !front_clearing;
      STATE_INPUT_DATA: word_ready = !front_clearing;
      default: word_ready = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_words <= '0;
    end else if (state == STATE_KEY_CMD || state == STATE_INPUT_CMD) begin
      sent_words <= '0;
    end else if (word_taken) begin
      sent_words <= sent_words + 1'b1;
    end
  end

  // Key words into their segments
  logic key_word_valid;
  logic [WORD_W-1:0] key_word;
  logic [WORD_COUNT_W-1:0] segment_words;
  logic segment_end;

  assign key_word_valid = private_key ? (unwrap_rsp_valid && unwrap_rsp_ready)
      : (state == STATE_KEY_DATA && word_taken);
  assign key_word = private_key ? unwrap_rsp.data : word;
  always_comb begin
    case (segment.size)
      SIZE_HALF: segment_words = half_words;
      SIZE_FULL: segment_words = full_words;
      default:   segment_words = WORD_COUNT_W'(1);
    endcase
  end

  assign segment_end = (segment_word == segment_words - 1'b1);
  assign key_done = (state == STATE_KEY_DATA) && (private_key ?
      (unwrap_rsp_valid && unwrap_rsp_ready && unwrap_rsp.last) : (word_taken && rd_last_word));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_index <= '0;
      segment_word  <= '0;
    end else if (state == STATE_KEY_CMD) begin
      segment_index <= '0;
      segment_word  <= '0;
    end else if (key_word_valid) begin
      segment_word <= segment_word + 1'b1;
      if (segment_end) begin
        segment_word  <= '0;
        segment_index <= segment_index + 1'b1;
      end
    end
  end

  // Memory writes: key words, and the input as a big-endian byte string. An RSA input goes to
  // both sides, and each ECC input value to its own slot.
  logic [WORD_COUNT_W-1:0] input_index;
  logic [WORD_W-1:0] input_word;
  logic [SLOT_W-1:0] input_value;
  logic [WORD_COUNT_W-1:0] input_value_word;

  assign input_index = full_words - 1'b1 - WORD_COUNT_W'(sent_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_value <= '0;
      input_value_word <= '0;
    end else if (state == STATE_INPUT_CMD) begin
      input_value <= '0;
      input_value_word <= half_words - 1'b1;
    end else if (state == STATE_INPUT_DATA && word_taken) begin
      input_value_word <= input_value_word - 1'b1;
      if (input_value_word == '0) begin
        input_value <= input_value + 1'b1;
        input_value_word <= half_words - 1'b1;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < WORD_W / 8; k++) begin
      input_word[k*8+:8] = word[(WORD_W/8-1-k)*8+:8];
    end
  end

  always_comb begin
    host_write = '0;
    host_mirror_write = '0;
    if (key_word_valid && segment_index < segment_count) begin
      host_write.valid = 1'b1;
      host_write.addr.bank = {segment.bank.side, segment.bank.kind};
      host_write.addr.offset = (BANK_ADDR_W'(segment.slot) << slot_shift)
          + (segment.last_word ? ((BANK_ADDR_W'(1) << slot_shift) - 1'b1)
          : BANK_ADDR_W'(segment_word));
      host_write.data = key_word;
    end
    if (state == STATE_INPUT_DATA && word_taken && ecc) begin
      host_write.valid = 1'b1;
      host_write.addr.bank = {MODULUS_SIDE1.side, MODULUS_SIDE1.kind};
      host_write.addr.offset = (BANK_ADDR_W'(input_value) << slot_shift)
          + BANK_ADDR_W'(input_value_word);
      host_write.data = input_word;
    end
    if (state == STATE_INPUT_DATA && word_taken && !ecc) begin
      host_write.valid = 1'b1;
      host_write.addr.bank = {MODULUS_SIDE0.side, MODULUS_SIDE0.kind};
      host_write.addr.offset = (BANK_ADDR_W'(INPUT_SLOT) << slot_shift) + BANK_ADDR_W'(input_index);
      host_write.data = input_word;
      host_mirror_write = host_write;
      host_mirror_write.addr.bank = {MODULUS_SIDE1.side, MODULUS_SIDE1.kind};
    end
  end

  // Routine start
  assign start_valid = (state == STATE_RUN_START);
  always_comb begin
    case (kind)
      JOB_RSA_PRIVATE: start.entry = arr_pka_ucode_pkg::RSA_CRT;
      JOB_ECDSA_SIGN: start.entry = arr_pka_ucode_pkg::EC_SIGN;
      JOB_ECDSA_VERIFY: start.entry = arr_pka_ucode_pkg::EC_VERIFY;
      JOB_ECDH_KEYGEN: start.entry = arr_pka_ucode_pkg::EC_KEYGEN;
      JOB_ECDH_SHARED: start.entry = arr_pka_ucode_pkg::EC_SHARED;
      default: start.entry = arr_pka_ucode_pkg::RSA_PUBLIC;
    endcase
  end

  assign start.half_words  = half_words;
  assign start.slot_shift  = slot_shift;
  assign start.table_shift = table_shift;

  // Result: read from the top word down, each word byte-swapped, four to a beat. An ECC result
  // of two values has its first value in a slot of its own.
  logic [WORD_COUNT_W-1:0] out_index;
  logic [WORD_COUNT_W-1:0] out_word;
  logic out_high;
  logic out_read_pending;
  logic [AXI_DATA_W-1:0] out_beat;
  logic [2:0] out_beat_words;
  logic out_beat_full;
  logic out_beat_last;

  assign out_beat_full = (out_beat_words == 3'(BEAT_WORDS)) || out_beat_last;

  assign out_word = output_words - 1'b1 - out_index;
  assign out_high = ecc && (out_word >= half_words);

  always_comb begin
    host_read = '0;
    host_read.valid = (state == STATE_OUT_DATA) && !out_read_pending && !out_beat_full
        && (out_index != output_words);
    host_read.addr.bank = {WORK_SIDE0.side, WORK_SIDE0.kind};
    if (out_high) begin
      host_read.addr.offset = (BANK_ADDR_W'(RESULT_HIGH_SLOT) << slot_shift)
          + BANK_ADDR_W'(out_word - half_words);
    end else begin
      host_read.addr.offset = (BANK_ADDR_W'(RESULT_SLOT) << slot_shift) + BANK_ADDR_W'(out_word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_pending <= 1'b0;
      out_beat_words <= '0;
      out_beat_last <= 1'b0;
      out_index <= '0;
    end else begin
      out_read_pending <= host_read.valid;
      if (state == STATE_OUT_CMD) begin
        out_index <= '0;
        out_beat_words <= '0;
        out_beat_last <= 1'b0;
      end
      if (host_read.valid) begin
        out_index <= out_index + 1'b1;
      end
      if (out_read_pending) begin
        out_beat_words <= out_beat_words + 1'b1;
        out_beat_last  <= (out_index == output_words);
      end
      if (wr_data_valid && wr_data_ready) begin
        out_beat_words <= '0;
        out_beat_last  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_read_pending) begin
      for (int k = 0; k < WORD_W / 8; k++) begin
        out_beat[out_beat_words[1:0]*WORD_W+k*8+:8] <= host_read_data[(WORD_W/8-1-k)*8+:8];
      end
    end
  end

  assign wr_cmd_valid = (state == STATE_OUT_CMD);

  always_comb begin
    wr_cmd = '0;
    wr_cmd.job = job_id;
    wr_cmd.sg_count = '0;
    wr_cmd.addr = dst_addr;
    wr_cmd.length = LEN_W'({output_words, 3'b000});
  end

  assign wr_data_valid = (state == STATE_OUT_DATA) && out_beat_full && !out_read_pending;
  assign wr_data.data = out_beat;
  assign wr_data.bytes = BEAT_COUNT_W'({out_beat_words, 3'b000});
  assign wr_data.last = out_beat_last;
  assign wr_resp_ready = (state == STATE_OUT_RESP);

  // Completion
  assign done_valid = (state == STATE_DONE);

  always_comb begin
    done = '0;
    done.job = job_id;
    done.status = status;
    if (status == ST_SUCCESS) begin
      done.out_len = 32'({output_words, 3'b000});
    end
  end

endmodule
