// Completion writer. For each batch we read the job table words of its jobs, build the
// 16-byte records and send them as one CQ write, or retire the batch without a write
// when its ring is halted. Write responses come back in command order, and each one
// frees the batch's slots, reports the retirement and hands the ring back to the walker.
module arr_sched_cq_writer
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      batch_valid,
    output logic                      batch_ready,
    input  batch_t                    batch,
    output logic                      table_read_valid,
    output logic         [ JOB_W-1:0] table_read_job,
    input  job_info_t                 table_info,
    input  logic                      table_info_error,
    input  job_result_t               table_result,
    input  logic                      table_result_error,
    input  logic                      ring_clear_valid,
    // A reduced build uses only the low bits of the ring number
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [RING_W-1:0] ring_clear_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      wr_cmd_valid,
    input  logic                      wr_cmd_ready,
    output dma_cmd_t                  wr_cmd,
    output logic                      wr_data_valid,
    input  logic                      wr_data_ready,
    output dma_wr_beat_t              wr_data,
    input  logic                      wr_resp_valid,
    output logic                      wr_resp_ready,
    input  dma_wr_resp_t              wr_resp,
    output logic                      retire_valid,
    output retire_t                   retire,
    output logic                      free_valid,
    output logic         [ JOB_W-1:0] free_job,
    output logic         [RING_W-1:0] free_ring,
    output logic                      resume_valid,
    output logic         [RING_W-1:0] resume_ring,
    output logic                      halt_valid,
    output logic         [RING_W-1:0] halt_ring,
    output logic                      halt_lost_info,
    output logic                      err_valid,
    output err_event_t                err
);

  localparam int unsigned RING_INDEX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;
  localparam int unsigned WRITE_DEPTH = 4;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned INFLIGHT_DEPTH = 8;
  localparam int unsigned INFLIGHT_COUNT_W = $clog2(INFLIGHT_DEPTH + 1);
  localparam int unsigned RECORD_W = $bits(cq_record_t);

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_CMD,
    OUT_DATA
  } out_state_e;

  logic [NUM_RINGS-1:0] ring_halted;

  // Table read stage
  logic read_active;
  batch_t read_batch;
  logic [1:0] read_index;
  logic read_last;
  logic [WRITE_COUNT_W-1:0] batches_pending;
  logic [WRITE_COUNT_W-1:0] write_count;

  logic t1_valid;
  logic [1:0] t1_index;
  logic t1_last;
  logic t1_lost;
  batch_t t1_batch;
  cq_record_t t1_record;

  logic t2_valid;
  logic [1:0] t2_index;
  logic t2_last;
  batch_t t2_batch;
  cq_record_t t2_record;
  logic [ADDR_W-1:0] t2_addr;
  logic t2_bad;

  logic [BATCH_MAX-1:0][RECORD_W-1:0] stage_records;
  logic [ADDR_W-1:0] stage_addr;
  logic stage_bad;

  cq_write_t write_entry;
  logic write_push;
  logic write_in_ready;
  logic write_out_valid;
  logic write_out_ready;
  cq_write_t write_head;
  logic batch_fire;

  // Output stage
  out_state_e out_state;
  logic [BATCH_MAX-1:0][RECORD_W-1:0] out_records;
  logic [BATCH_COUNT_W-1:0] out_count;
  logic out_beat;
  logic cmd_fire;
  logic data_fire;
  logic data_last;
  logic load_ok;
  logic load_write;
  logic pop_drop;
  dma_wr_beat_t next_beat;

  logic inflight_in_ready;
  logic inflight_out_valid;
  batch_t inflight_head;
  logic [INFLIGHT_COUNT_W-1:0] inflight_count;

  // Retire stage
  logic drop_valid;
  retire_item_t drop_item;
  logic drop_taken;
  logic resp_out_valid;
  logic resp_out_ready;
  dma_wr_resp_t resp_out;
  logic resp_first;
  logic take_resp;
  logic retire_accept;
  logic retire_active;
  retire_item_t retire_item;
  logic [1:0] retire_index;
  logic retire_finish;

  // Table reads, one job per cycle
  assign read_last = read_active && (read_index == 2'(read_batch.count - 1'b1));
  assign batch_ready = (!read_active || read_last)
      && ((32'(batches_pending) + 32'(write_count)) < WRITE_DEPTH);
  assign batch_fire = batch_valid && batch_ready;
  assign table_read_valid = read_active;
  assign table_read_job = read_batch.jobs[read_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_index <= '0;
      batches_pending <= '0;
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
    end else begin
      if (batch_fire) begin
        read_active <= 1'b1;
        read_index  <= '0;
      end else if (read_last) begin
        read_active <= 1'b0;
      end else if (read_active) begin
        read_index <= read_index + 1'b1;
      end
      if (batch_fire != write_push) begin
        batches_pending <= batch_fire ? batches_pending + 1'b1 : batches_pending - 1'b1;
      end
      t1_valid <= read_active;
      t2_valid <= t1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (batch_fire) begin
      read_batch <= batch;
    end
    if (read_active) begin
      t1_index <= read_index;
      t1_last  <= read_last;
      t1_batch <= read_batch;
    end
  end

  // Record from the corrected table words
  always_comb begin
    t1_record = '0;
    t1_record.cookie = table_info.cookie;
    t1_record.desc_index = table_info.desc_index;
    t1_record.flags[CQ_FLAG_PHASE] = table_info.cq_phase;
    if (table_result_error) begin
      t1_record.status = ST_UNCORRECTABLE;
    end else begin
      t1_record.status = table_result.status;
      t1_record.flags[CQ_FLAG_SOFT_LIFETIME] = table_result.soft_lifetime;
      t1_record.out_len = table_result.out_len;
      t1_record.info = table_result.info;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      t2_index  <= t1_index;
      t2_last   <= t1_last;
      t2_batch  <= t1_batch;
      t2_record <= t1_record;
      t2_addr   <= table_info.cq_addr;
      t2_bad    <= table_info_error;
    end
  end

  // Uncorrectable table words, and the last job of a batch whose ring lost its link
  assign t1_lost = t1_last && t1_batch.lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= t1_valid && (table_info_error || table_result_error || t1_lost);
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      err.unit <= UNIT_SCHED;
      err.code <= ST_UNCORRECTABLE;
      err.ring <= t1_batch.ring;
      err.job  <= t1_batch.jobs[t1_index];
      err.addr <= (table_info_error || t1_lost) ? '0 : table_info.cq_addr;
    end
  end

  // Collect the batch
  always_ff @(posedge clk) begin
    if (t2_valid) begin
      stage_records[t2_index] <= t2_record;
      if (t2_index == '0) begin
        stage_addr <= t2_addr;
        stage_bad  <= t2_bad;
      end else begin
        stage_bad <= stage_bad || t2_bad;
      end
    end
  end

  // A batch whose descriptor word is lost has no trustworthy address, and one whose ring
  // lost its order has no successor, so we retire it as a failed CQ write, which halts the
  // ring like a bus error would.
  always_comb begin
    logic bad;
    logic halted;
    write_entry = '0;
    bad = t2_bad || ((t2_index != '0) && stage_bad) || t2_batch.lost;
    halted = ring_halted[t2_batch.ring[RING_INDEX_W-1:0]];
    write_entry.batch = t2_batch;
    write_entry.records = stage_records;
    write_entry.records[t2_index] = t2_record;
    write_entry.addr = (t2_index == '0) ? t2_addr : stage_addr;
    write_entry.no_write = bad || halted;
    write_entry.cq_error = bad && !halted;
  end

  assign write_push = t2_valid && t2_last;

  arr_fifo #(
      .T    (cq_write_t),
      .DEPTH(WRITE_DEPTH)
  ) write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_in_ready),
      .in_data  (write_entry),
      .out_valid(write_out_valid),
      .out_ready(write_out_ready),
      .out_data (write_head),
      .count    (write_count)
  );

  // Command, then the record beats
  assign cmd_fire = wr_cmd_valid && wr_cmd_ready;
  assign data_fire = wr_data_valid && wr_data_ready;
  assign data_last = wr_data.last;
  assign load_ok = (out_state == OUT_IDLE) || ((out_state == OUT_DATA) && data_fire && data_last);
  assign load_write = load_ok && write_out_valid && !write_head.no_write && inflight_in_ready;
  assign pop_drop = write_out_valid && write_head.no_write && (!drop_valid || drop_taken);
  assign write_out_ready = load_write || pop_drop;

  always_comb begin
    logic [BATCH_COUNT_W-1:0] first;
    first = out_beat ? BATCH_COUNT_W'(2) : BATCH_COUNT_W'(0);
    next_beat = '0;
    next_beat.data = {out_records[{out_beat, 1'b1}], out_records[{out_beat, 1'b0}]};
    next_beat.bytes = (out_count > first + 1'b1) ? BEAT_COUNT_W'(BEAT_BYTES) : BEAT_COUNT_W'(CQ_RECORD_BYTES);
    next_beat.last = (out_count <= first + BATCH_COUNT_W'(2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= OUT_IDLE;
      wr_cmd_valid <= 1'b0;
      wr_data_valid <= 1'b0;
      out_beat <= 1'b0;
    end else begin
      unique case (out_state)
        OUT_IDLE: begin
        end
        OUT_CMD: begin
          if (cmd_fire) begin
            wr_cmd_valid <= 1'b0;
            wr_data_valid <= 1'b1;
            out_beat <= 1'b1;
            out_state <= OUT_DATA;
          end
        end
        OUT_DATA: begin
          if (data_fire) begin
            if (data_last) begin
              wr_data_valid <= 1'b0;
              out_state <= OUT_IDLE;
            end else begin
              out_beat <= 1'b0;
            end
          end
        end
        default: begin
          out_state <= OUT_IDLE;
        end
      endcase
      if (load_write) begin
        wr_cmd_valid <= 1'b1;
        out_beat <= 1'b0;
        out_state <= OUT_CMD;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_write) begin
      wr_cmd <= '0;
      wr_cmd.job <= write_head.batch.jobs[0];
      wr_cmd.addr <= write_head.addr;
      wr_cmd.length <= LEN_W'({write_head.batch.count, 4'b0000});
      out_records <= write_head.records;
      out_count <= write_head.batch.count;
    end
    if ((out_state == OUT_CMD && cmd_fire) || (out_state == OUT_DATA && data_fire && !data_last)) begin
      wr_data <= next_beat;
    end
  end

  // Writes awaiting their response
  arr_fifo #(
      .T    (batch_t),
      .DEPTH(INFLIGHT_DEPTH)
  ) inflight_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_write),
      .in_ready (inflight_in_ready),
      .in_data  (write_head.batch),
      .out_valid(inflight_out_valid),
      .out_ready(resp_out_ready),
      .out_data (inflight_head),
      .count    (inflight_count)
  );

  arr_reg_slice #(
      .T(dma_wr_resp_t)
  ) resp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_resp_valid),
      .in_ready (wr_resp_ready),
      .in_data  (wr_resp),
      .out_valid(resp_out_valid),
      .out_ready(resp_out_ready),
      .out_data (resp_out)
  );

  // Batches retired without a write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else if (pop_drop) begin
      drop_valid <= 1'b1;
    end else if (drop_taken) begin
      drop_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_drop) begin
      drop_item.batch <= write_head.batch;
      drop_item.cq_error <= write_head.cq_error;
      drop_item.dropped <= !write_head.cq_error;
      drop_item.lost_info <= write_head.cq_error;
    end
  end

  // Retire one slot per cycle, report on the last
  assign retire_finish = retire_active && (retire_index == 2'(retire_item.batch.count - 1'b1));
  assign retire_accept = !retire_active || retire_finish;
  assign take_resp = resp_out_valid && (resp_first || !drop_valid);
  assign resp_out_ready = retire_accept && take_resp;
  assign drop_taken = retire_accept && !take_resp && drop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_active <= 1'b0;
      retire_index <= '0;
      resp_first <= 1'b1;
    end else begin
      if (resp_out_ready || drop_taken) begin
        retire_active <= 1'b1;
        retire_index <= '0;
        resp_first <= drop_taken;
      end else if (retire_finish) begin
        retire_active <= 1'b0;
      end else if (retire_active) begin
        retire_index <= retire_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_out_ready) begin
      retire_item.batch <= inflight_head;
      retire_item.cq_error <= resp_out.error;
      retire_item.dropped <= 1'b0;
      retire_item.lost_info <= 1'b0;
    end else if (drop_taken) begin
      retire_item <= drop_item;
    end
  end

  assign free_valid = retire_active;
  assign free_job = retire_item.batch.jobs[retire_index];
  assign free_ring = retire_item.batch.ring;
  assign resume_valid = retire_finish;
  assign resume_ring = retire_item.batch.ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= retire_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_finish) begin
      retire.ring <= retire_item.batch.ring;
      retire.count <= retire_item.batch.count;
      retire.cq_error <= retire_item.cq_error;
      retire.dropped <= retire_item.dropped;
    end
  end

  // Halted rings. The halt must act on the next batch of the ring, so it is kept here and
  // the error manager only mirrors it for software.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_valid <= 1'b0;
    end else begin
      halt_valid <= retire_finish && retire_item.cq_error;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_finish) begin
      halt_ring <= retire_item.batch.ring;
      halt_lost_info <= retire_item.lost_info;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_halted <= '0;
    end else begin
      if (ring_clear_valid) begin
        ring_halted[ring_clear_ring[RING_INDEX_W-1:0]] <= 1'b0;
      end
      if (retire_finish && retire_item.cq_error) begin
        ring_halted[retire_item.batch.ring[RING_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

endmodule
