// Lane egress: writes each job's output with one write command, or for inbound transport a
// payload command followed by the fixed-up IP header. Header bytes, lane output and the ICV
// go through the byte packer, so the write stream carries dense beats only. Inbound it also
// checks the padding and takes the next header as the plaintext passes. A job finishes when
// all its write responses are back. The HMAC framer's ICV comes in one or two tag beats.
// A job whose key or HMAC states failed their SECDED check writes nothing: its lane output
// is taken and dropped, and it finishes without waiting for a response.
module arr_esp_egress
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter bit          HMAC       = 1'b0,
    parameter int unsigned JOB_DEPTH  = 8,
    parameter int unsigned RESP_DEPTH = 8
) (
    input  logic                                     clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     ingress_egress_valid,
    output logic                                     egress_ingress_ready,
    input  esp_dispatched_t                          ingress_egress_job,
    input  logic            [     LANE_PACKET_W-1:0] ingress_egress_packet,
    input  logic            [(1<<LANE_PACKET_W)-1:0] ingress_egress_read_error,
    input  logic            [(1<<LANE_PACKET_W)-1:0] ingress_egress_key_error,
    // Set only by the HMAC stage, whose SA states may fail their SECDED check
    input  logic            [(1<<LANE_PACKET_W)-1:0] lane_egress_state_error,
    input  logic                                     lane_esp_valid,
    output logic                                     esp_lane_ready,
    input  lane_out_t                                lane_esp_block,
    output logic                                     esp_dma_wr_cmd_valid,
    input  logic                                     dma_esp_wr_cmd_ready,
    output dma_cmd_t                                 esp_dma_wr_cmd,
    output logic                                     esp_dma_wr_data_valid,
    input  logic                                     dma_esp_wr_data_ready,
    output dma_wr_beat_t                             esp_dma_wr_data,
    input  logic                                     dma_esp_wr_resp_valid,
    output logic                                     esp_dma_wr_resp_ready,
    input  dma_wr_resp_t                             dma_esp_wr_resp,
    output logic                                     egress_done_valid,
    input  logic                                     done_egress_ready,
    output esp_lane_done_t                           egress_done_job
);

  localparam int unsigned WINDOW_BYTES = 32;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  typedef struct packed {
    esp_dispatched_t          job;
    logic [LANE_PACKET_W-1:0] packet;
  } egress_job_t;

  typedef struct packed {
    esp_lane_done_t done;
    logic           two_writes;
    logic           no_write;
  } resp_wait_t;

  typedef enum logic [3:0] {
    EGRESS_IDLE,
    EGRESS_CMD,
    EGRESS_HEAD,
    EGRESS_DATA,
    EGRESS_TAG,
    EGRESS_FIX,
    EGRESS_CMD2,
    EGRESS_HEAD2,
    EGRESS_FINISH
  } egress_state_e;

  // Occupancies are only seen by the FIFO checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_COUNT_W-1:0] job_ram_count;
  logic [$clog2(RESP_DEPTH+1)-1:0] wait_count;
  logic [1:0] done_count;
  logic fixed_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [JOB_COUNT_W-1:0] job_count;

  // Jobs in lane order. Only the head record is read, so the records wait in a RAM FIFO and
  // the job count gives the ingress its ready.
  logic job_valid;
  logic job_pop;
  logic job_push;
  egress_job_t head;
  // Outbound and dispatch fields of the job record are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  esp_dispatched_t job;
  /* verilator lint_on UNUSEDSIGNAL */

  assign egress_ingress_ready = (job_count != JOB_COUNT_W'(JOB_DEPTH));
  assign job_push = ingress_egress_valid && egress_ingress_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count <= '0;
    end else if (job_push != job_pop) begin
      job_count <= job_push ? job_count + 1'b1 : job_count - 1'b1;
    end
  end

  arr_ram_fifo #(
      .T    (egress_job_t),
      .DEPTH(JOB_DEPTH)
  ) job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_data  (egress_job_t'{job: ingress_egress_job, packet: ingress_egress_packet}),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (head),
      .ram_count(job_ram_count)
  );

  assign job = head.job;

  // Lane output slice
  logic out_valid;
  logic out_ready;
  // The packet number, and outside the HMAC framer the last flag, are checked, not used
  /* verilator lint_off UNUSEDSIGNAL */
  lane_out_t out_block;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_reg_slice #(
      .T(lane_out_t)
  ) lane_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_esp_valid),
      .in_ready (esp_lane_ready),
      .in_data  (lane_esp_block),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_block)
  );

  // Write commands. Data waits until the DMA has taken the command, because the slice could
  // otherwise hold the command while its first beats go out.
  logic cmd_valid;
  logic cmd_ready;
  logic cmd_issued;
  logic cmd_taken;
  dma_cmd_t cmd;

  assign cmd_taken = esp_dma_wr_cmd_valid && dma_esp_wr_cmd_ready;

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_valid),
      .in_ready (cmd_ready),
      .in_data  (cmd),
      .out_valid(esp_dma_wr_cmd_valid),
      .out_ready(dma_esp_wr_cmd_ready),
      .out_data (esp_dma_wr_cmd)
  );

  // Packer
  logic pack_valid;
  logic pack_ready;
  logic [AXI_DATA_W-1:0] pack_data;
  logic [BEAT_COUNT_W-1:0] pack_bytes;
  logic pack_last;

  arr_esp_packer packer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_valid),
      .in_ready (pack_ready),
      .in_data  (pack_data),
      .in_bytes (pack_bytes),
      .in_last  (pack_last),
      .out_valid(esp_dma_wr_data_valid),
      .out_ready(dma_esp_wr_data_ready),
      .out_beat (esp_dma_wr_data)
  );

  // Inbound transport header fixup
  logic fix_start;
  logic fix_done;
  logic [FRAME_BYTES*8-1:0] fixed_frame;
  logic [WINDOW_BYTES-1:0][7:0] window;
  logic [WINDOW_BYTES-1:0] window_run;
  logic [LEN_W-1:0] inner_len;
  logic [LEN_W-1:0] plain_len;

  assign plain_len = job.text_len - LEN_W'(window[WINDOW_BYTES-2]) - LEN_W'(2);
  assign inner_len = LEN_W'(job.ip_len) + plain_len;

  arr_esp_ip_fixup #(
      .T(logic)
  ) transport_fixup (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (fix_start),
      .in_frame    (job.frame),
      .in_ipv6     (job.ipv6),
      .in_ip_len   (job.ip_len),
      .in_total_len(inner_len),
      .in_protocol (window[WINDOW_BYTES-1]),
      .in_side     (1'b0),
      .out_valid   (fix_done),
      .out_frame   (fixed_frame),
      .out_side    (fixed_side)
  );

  // Sequencer
  egress_state_e state;
  logic start;
  logic drop_start;
  logic drop;
  logic data_take;
  logic [1:0] chunk;
  logic [LEN_W-1:0] text_left;
  logic icv_match;
  logic [FRAME_LEN_W-1:0] head_len;
  logic [FRAME_LEN_W-1:0] chunk_left;
  logic [FRAME_BYTES*8-1:0] head_frame;
  logic resp_push;
  logic resp_ready;
  resp_wait_t resp_entry;
  logic last_data;
  logic [7:0] pad_len;
  logic pad_ok;

  assign head_len = (state == EGRESS_HEAD2) ? job.ip_len : job.frame_len;
  assign head_frame = (state == EGRESS_HEAD2) ? fixed_frame : job.frame;
  assign chunk_left = head_len - FRAME_LEN_W'({chunk, 5'd0});
  assign last_data = (text_left <= LEN_W'(out_block.bytes));

  // The HMAC stage flags a packet's states before its first output beat, so the HMAC
  // egress waits for that beat before it decides on the write
  assign start = job_valid && (!HMAC || out_valid);
  assign drop_start = ingress_egress_key_error[head.packet] ||
      (HMAC && lane_egress_state_error[head.packet]);
  assign pad_len = window[WINDOW_BYTES-2];
  assign pad_ok = (pad_len == 8'd0) ||
      (window_run[WINDOW_BYTES-3] && window[WINDOW_BYTES-3] == pad_len);

  always_comb begin
    cmd = '0;
    cmd.job = job.hit.job;
    cmd.sg_count = job.dst_sg_count;
    cmd.addr = job.dst_addr;
    cmd_valid = 1'b0;
    if (state == EGRESS_CMD) begin
      cmd_valid  = !cmd_issued;
      cmd.length = job.out_len;
      cmd.offset = (job.hit.inbound && !job.tunnel) ? LEN_W'(job.ip_len) : '0;
    end else if (state == EGRESS_CMD2) begin
      cmd_valid  = !cmd_issued;
      cmd.length = LEN_W'(job.ip_len);
    end

    pack_valid = 1'b0;
    pack_data  = '0;
    pack_bytes = '0;
    pack_last  = 1'b0;
    out_ready  = 1'b0;
    unique case (state)
      EGRESS_HEAD, EGRESS_HEAD2: begin
        pack_valid = 1'b1;
        pack_data = (chunk == 2'd2) ? AXI_DATA_W'(head_frame[FRAME_BYTES*8-1:2*AXI_DATA_W]) :
            head_frame[AXI_DATA_W*chunk+:AXI_DATA_W];
        pack_bytes = (chunk_left >= FRAME_LEN_W'(BEAT_BYTES)) ? BEAT_COUNT_W'(BEAT_BYTES) :
            BEAT_COUNT_W'(chunk_left);
        pack_last = (state == EGRESS_HEAD2) && (chunk_left <= FRAME_LEN_W'(BEAT_BYTES));
      end
      EGRESS_DATA: begin
        pack_valid = out_valid && !drop;
        pack_data  = AXI_DATA_W'(swap_block(out_block.data));
        pack_bytes = BEAT_COUNT_W'(out_block.bytes);
        pack_last  = job.hit.inbound && last_data;
        out_ready  = drop || pack_ready;
      end
      EGRESS_TAG: begin
        pack_valid = out_valid && !job.hit.inbound && !drop;
        pack_data  = AXI_DATA_W'(swap_block(out_block.data));
        pack_bytes = HMAC ? BEAT_COUNT_W'(out_block.bytes) : BEAT_COUNT_W'(ICV_BYTES);
        pack_last  = HMAC ? out_block.last : 1'b1;
        out_ready  = job.hit.inbound || drop || pack_ready;
      end
      default: ;
    endcase
  end

  assign fix_start = (state == EGRESS_TAG) && out_valid && job.hit.inbound && !job.tunnel && !drop;
  assign data_take = (state == EGRESS_DATA) && out_valid && out_ready;
  assign job_pop   = (state == EGRESS_FINISH) && resp_ready;
  assign resp_push = job_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_issued <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_issued <= 1'b1;
    end else if (cmd_taken) begin
      cmd_issued <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= EGRESS_IDLE;
    end else begin
      unique case (state)
        EGRESS_IDLE: begin
          if (start) begin
            state <= drop_start ? EGRESS_DATA : EGRESS_CMD;
          end
        end
        EGRESS_CMD: begin
          if (cmd_issued && cmd_taken) begin
            state <= job.hit.inbound ? EGRESS_DATA : EGRESS_HEAD;
          end
        end
        EGRESS_HEAD: begin
          if (pack_ready && chunk_left <= FRAME_LEN_W'(BEAT_BYTES)) begin
            state <= EGRESS_DATA;
          end
        end
        EGRESS_DATA: begin
          if (data_take && last_data) begin
            state <= EGRESS_TAG;
          end
        end
        EGRESS_TAG: begin
          if (out_valid && out_ready && (!HMAC || out_block.last)) begin
            state <= fix_start ? EGRESS_FIX : EGRESS_FINISH;
          end
        end
        EGRESS_FIX: begin
          if (fix_done) begin
            state <= EGRESS_CMD2;
          end
        end
        EGRESS_CMD2: begin
          if (cmd_issued && cmd_taken) begin
            state <= EGRESS_HEAD2;
          end
        end
        EGRESS_HEAD2: begin
          if (pack_ready && chunk_left <= FRAME_LEN_W'(BEAT_BYTES)) begin
            state <= EGRESS_FINISH;
          end
        end
        EGRESS_FINISH: begin
          if (resp_ready) begin
            state <= EGRESS_IDLE;
          end
        end
        default: state <= EGRESS_IDLE;
      endcase
    end
  end

  // Per-job counters and the padding window
  logic [15:0][7:0] plain;
  logic [15:0] run;
  logic [WINDOW_BYTES+15:0][7:0] joined;
  logic [WINDOW_BYTES+15:0] joined_run;
  logic [4:0] plain_bytes;
  logic run_carry;
  logic [7:0] run_previous;

  always_comb begin
    plain_bytes = out_block.bytes;
    for (int index = 0; index < 16; index++) begin
      plain[index] = out_block.data[127-8*index-:8];
    end
    // A byte closes a valid pad run if it is 1, or one more than a byte that closed one
    run_carry = window_run[WINDOW_BYTES-1];
    run_previous = window[WINDOW_BYTES-1];
    for (int index = 0; index < 16; index++) begin
      run_carry = (plain[index] == 8'd1) || (run_carry && plain[index] == run_previous + 8'd1);
      run[index] = run_carry;
      run_previous = plain[index];
    end
    for (int index = 0; index < WINDOW_BYTES + 16; index++) begin
      joined[index] = '0;
      joined_run[index] = 1'b0;
    end
    for (int index = 0; index < WINDOW_BYTES + 16; index++) begin
      if (index < WINDOW_BYTES) begin
        joined[index] = window[index];
        joined_run[index] = window_run[index];
      end else begin
        joined[index] = plain[index-WINDOW_BYTES];
        joined_run[index] = run[index-WINDOW_BYTES];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop <= 1'b0;
    end else if (state == EGRESS_IDLE) begin
      drop <= drop_start;
    end
  end

  always_ff @(posedge clk) begin
    if (state == EGRESS_IDLE) begin
      chunk <= '0;
      text_left <= job.text_len;
      window <= '0;
      window_run <= '0;
    end
    if ((state == EGRESS_HEAD || state == EGRESS_HEAD2) && pack_ready) begin
      chunk <= (chunk_left <= FRAME_LEN_W'(BEAT_BYTES)) ? 2'd0 : chunk + 2'd1;
    end
    if (data_take) begin
      text_left <= text_left - LEN_W'(plain_bytes);
      for (int index = 0; index < WINDOW_BYTES; index++) begin
        window[index] <= joined[index+32'(plain_bytes)];
        window_run[index] <= joined_run[index+32'(plain_bytes)];
      end
    end
    if (state == EGRESS_TAG && out_valid) begin
      icv_match <= out_block.icv_match;
    end
  end

  // Result and write responses
  always_comb begin
    resp_entry = '0;
    resp_entry.two_writes = job.hit.inbound && !job.tunnel && !drop;
    resp_entry.no_write = drop;
    resp_entry.done.hit = job.hit;
    resp_entry.done.ring = job.ring;
    resp_entry.done.soft_lifetime = job.soft_lifetime;
    resp_entry.done.info = job.seq[31:0];
    resp_entry.done.seq_high = job.seq[63:32];
    resp_entry.done.src_len = job.src_len;
    if (drop) begin
      resp_entry.done.status = (job.status == ST_FAULT_CHECK) ? ST_FAULT_CHECK : ST_UNCORRECTABLE;
    end else if (ingress_egress_read_error[head.packet]) begin
      resp_entry.done.status = ST_BUS_ERROR;
    end else if (job.hit.inbound && !icv_match) begin
      resp_entry.done.status = ST_ICV_MISMATCH;
    end else if (job.hit.inbound && !pad_ok) begin
      resp_entry.done.status = ST_BAD_PADDING;
    end else begin
      resp_entry.done.status = ST_SUCCESS;
    end
    if (!job.hit.inbound) begin
      resp_entry.done.out_len = 32'(job.out_len);
    end else begin
      resp_entry.done.out_len = 32'(job.tunnel ? plain_len : inner_len);
    end
  end

  logic wait_valid;
  logic wait_pop;
  resp_wait_t wait_head;
  logic resp_valid;
  logic resp_taken;
  // Job and slot of a response are for attribution only
  /* verilator lint_off UNUSEDSIGNAL */
  dma_wr_resp_t resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic first_seen;
  logic write_error;
  logic final_resp;
  esp_lane_done_t done_record;

  arr_fifo #(
      .T    (resp_wait_t),
      .DEPTH(RESP_DEPTH)
  ) wait_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_push),
      .in_ready (resp_ready),
      .in_data  (resp_entry),
      .out_valid(wait_valid),
      .out_ready(wait_pop),
      .out_data (wait_head),
      .count    (wait_count)
  );

  arr_reg_slice #(
      .T(dma_wr_resp_t)
  ) resp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_esp_wr_resp_valid),
      .in_ready (esp_dma_wr_resp_ready),
      .in_data  (dma_esp_wr_resp),
      .out_valid(resp_valid),
      .out_ready(resp_taken),
      .out_data (resp)
  );

  logic done_in_ready;

  assign final_resp = !wait_head.two_writes || first_seen;
  // A job that wrote nothing leaves without a response
  assign resp_taken = resp_valid && wait_valid && !wait_head.no_write &&
      (!final_resp || done_in_ready);
  assign wait_pop = wait_valid && (wait_head.no_write ? done_in_ready : (resp_taken && final_resp));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen  <= 1'b0;
      write_error <= 1'b0;
    end else if (resp_taken) begin
      first_seen  <= !final_resp;
      write_error <= final_resp ? 1'b0 : (write_error || resp.error);
    end
  end

  always_comb begin
    done_record = wait_head.done;
    if (!wait_head.no_write && (write_error || resp.error)) begin
      done_record.status = ST_BUS_ERROR;
    end
    if (done_record.status != ST_SUCCESS) begin
      done_record.out_len = '0;
    end
  end

  arr_fifo #(
      .T    (esp_lane_done_t),
      .DEPTH(2)
  ) done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wait_pop),
      .in_ready (done_in_ready),
      .in_data  (done_record),
      .out_valid(egress_done_valid),
      .out_ready(done_egress_ready),
      .out_data (egress_done_job),
      .count    (done_count)
  );

endmodule
