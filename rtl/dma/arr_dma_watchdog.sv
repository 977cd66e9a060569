// Response watchdog of the DMA, between the AXI front end and the streams. Every stream
// has its own AXI ID, so its responses come back in issue order, and a stream that has
// bursts outstanding but sees no response of its ID for the programmed limit is stuck
// on its oldest burst. We then answer that one burst from here with error beats or an
// error B marked as timed out, count off its real response when it comes, and start the
// limit again for the bursts behind it.
module arr_dma_watchdog
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    tick,
    input logic [WDOG_LIMIT_W-1:0] limit,

    // Bursts leaving for the manager port
    input logic                    ar_issue,
    input logic [    STREAM_W-1:0] ar_issue_stream,
    input logic [BURST_BEAT_W-1:0] ar_issue_beats_m1,
    input logic                    aw_issue,
    input logic [    STREAM_W-1:0] aw_issue_stream,

    // Issue holds per stream
    output logic [NUM_STREAMS-1:0] ar_block,
    output logic [NUM_STREAMS-1:0] aw_block,

    // Responses from the front end, and its ready holds
    input  logic   r_in_valid,
    input  axi_r_t r_in,
    input  logic   b_in_valid,
    input  axi_b_t b_in,
    output logic   r_stall,
    output logic   b_stall,

    // Responses to the streams
    output logic   r_out_valid,
    output axi_r_t r_out,
    output logic   b_out_valid,
    output axi_b_t b_out,
    output logic   b_out_timeout,

    // Job at the head of each stream's R route
    input logic [NUM_STREAMS-1:0][JOB_W-1:0] route_job,

    // Timed-out read jobs, each reported before its first stand-in beat
    output logic                timeout_valid,
    input  logic                timeout_ready,
    output logic [   JOB_W-1:0] timeout_job,
    output logic [STREAM_W-1:0] timeout_stream
);

  localparam int unsigned BEATS_W = 10;
  localparam int unsigned WAIT_W = 4;

  // Stand-in beats start this many cycles after their job was reported, which is longer
  // than the report takes to mark the job in the scheduler
  localparam logic [WAIT_W-1:0] REPORT_WAIT = 4'd8;

  typedef enum logic [1:0] {
    SYNTH_IDLE,
    SYNTH_REPORT,
    SYNTH_WAIT,
    SYNTH_BEATS
  } synth_state_e;

  // Per-stream read and write bookkeeping
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_live;
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_real;
  logic [NUM_STREAMS-1:0][BEATS_W-1:0] rd_discard;
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] rd_synth;
  logic [NUM_STREAMS-1:0][BURST_BEAT_W-1:0] rd_head_beat;
  logic [NUM_STREAMS-1:0][WDOG_LIMIT_W-1:0] rd_timer;
  logic [NUM_STREAMS-1:0] rd_fire;
  logic [NUM_STREAMS-1:0] rd_seen;
  logic [NUM_STREAMS-1:0] rd_pass;
  logic [NUM_STREAMS-1:0] rd_pass_last;
  logic [NUM_STREAMS-1:0] rd_synth_last;
  logic [NUM_STREAMS-1:0] rd_issue;
  logic [NUM_STREAMS-1:0] len_valid;
  logic [NUM_STREAMS-1:0][BURST_BEAT_W-1:0] len_head;
  logic [NUM_STREAMS-1:0][BEATS_W-1:0] rd_head_left;

  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_live;
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_real;
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_discard;
  logic [NUM_STREAMS-1:0][OUTSTANDING_W-1:0] wr_synth;
  logic [NUM_STREAMS-1:0][WDOG_LIMIT_W-1:0] wr_timer;
  logic [NUM_STREAMS-1:0] wr_fire;
  logic [NUM_STREAMS-1:0] wr_seen;
  logic [NUM_STREAMS-1:0] wr_pass;
  logic [NUM_STREAMS-1:0] wr_issue;
  logic [NUM_STREAMS-1:0] wr_synth_take;

  logic r_discard;
  logic b_discard;
  logic stall_q;
  logic [WDOG_LIMIT_W-1:0] limit_q;

  // Read stand-in sequencer
  synth_state_e synth_state;
  logic [STREAM_W-1:0] synth_stream;
  logic [WAIT_W-1:0] synth_wait;
  logic synth_beat;
  logic synth_last;
  logic [NUM_STREAMS-1:0] synth_pending;
  logic [STREAM_W-1:0] synth_next;

  // Write stand-in pick
  logic [NUM_STREAMS-1:0] wr_synth_pending;
  logic [STREAM_W-1:0] wr_synth_next;
  logic b_synth;

  function automatic logic [STREAM_W-1:0] lowest(input logic [NUM_STREAMS-1:0] request);
    for (int index = 0; index < NUM_STREAMS; index++) begin
      if (request[index]) begin
        return STREAM_W'(index);
      end
    end
    return '0;
  endfunction

  // Responses seen and passed
  assign r_discard = r_in_valid && rd_discard[r_in.id[STREAM_W-1:0]] != '0;
  assign b_discard = b_in_valid && wr_discard[b_in.id[STREAM_W-1:0]] != '0;

  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      rd_seen[stream] = r_in_valid && r_in.id == AXI_ID_W'(stream);
      rd_pass[stream] = rd_seen[stream] && !r_discard;
      rd_pass_last[stream] = rd_pass[stream] && r_in.last;
      rd_issue[stream] = ar_issue && ar_issue_stream == STREAM_W'(stream);
      rd_synth_last[stream] = synth_beat && synth_last && synth_stream == STREAM_W'(stream);
      wr_seen[stream] = b_in_valid && b_in.id == AXI_ID_W'(stream);
      wr_pass[stream] = wr_seen[stream] && !b_discard;
      wr_issue[stream] = aw_issue && aw_issue_stream == STREAM_W'(stream);
      wr_synth_take[stream] = b_synth && wr_synth_next == STREAM_W'(stream);
    end
  end

  // Burst lengths of every stream's outstanding reads, oldest first. The stream's cap
  // bounds the pushes, so the FIFO's ready and count are left open.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar stream = 0; stream < NUM_STREAMS; stream++) begin : gen_len
    if (stream_reads(stream_e'(stream))) begin : gen_reads
      arr_fifo #(
          .T    (logic [BURST_BEAT_W-1:0]),
          .DEPTH(stream_cap(stream_e'(stream)))
      ) len_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rd_issue[stream]),
          .in_ready (),
          .in_data  (ar_issue_beats_m1),
          .out_valid(len_valid[stream]),
          .out_ready(rd_pass_last[stream] || rd_synth_last[stream]),
          .out_data (len_head[stream]),
          .count    ()
      );
    end else begin : gen_no_reads
      assign len_valid[stream] = 1'b0;
      assign len_head[stream]  = '0;
    end
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // The limit comes from a register port and is compared with every stream's timer, so
  // we register it here to keep the port off the timer compares
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit;
    end
  end

  // Timers count ticks while a stream waits with no response of its ID at all. They
  // stand still while stand-ins are sent, because the front end is held then.
  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      rd_fire[stream] = rd_live[stream] != '0 && rd_synth[stream] == '0 && limit_q != '0 &&
          rd_timer[stream] == limit_q && !rd_seen[stream];
      wr_fire[stream] = wr_live[stream] != '0 && wr_synth[stream] == '0 && limit_q != '0 &&
          wr_timer[stream] == limit_q && !wr_seen[stream];
      rd_head_left[stream] = BEATS_W'(len_head[stream]) - BEATS_W'(rd_head_beat[stream]) + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_live <= '0;
      rd_real <= '0;
      rd_discard <= '0;
      rd_synth <= '0;
      rd_head_beat <= '0;
      rd_timer <= '0;
      wr_live <= '0;
      wr_real <= '0;
      wr_discard <= '0;
      wr_synth <= '0;
      wr_timer <= '0;
      stall_q <= 1'b0;
    end else begin
      stall_q <= r_stall || b_stall;

      for (int stream = 0; stream < NUM_STREAMS; stream++) begin
        // Reads
        if (rd_live[stream] == '0 || rd_seen[stream] || rd_fire[stream]) begin
          rd_timer[stream] <= '0;
        end else if (tick && !stall_q && rd_timer[stream] != limit_q) begin
          rd_timer[stream] <= rd_timer[stream] + 1'b1;
        end

        if (rd_seen[stream] && r_in.last) begin
          rd_real[stream] <= rd_real[stream] - 1'b1 + OUTSTANDING_W'(rd_issue[stream]);
        end else if (rd_issue[stream]) begin
          rd_real[stream] <= rd_real[stream] + 1'b1;
        end

        // Issue and passed beats are both off in a firing cycle
        if (rd_fire[stream]) begin
          rd_synth[stream] <= rd_synth[stream] + 1'b1;
          rd_discard[stream] <= rd_discard[stream] + rd_head_left[stream];
          rd_live[stream] <= rd_live[stream] - 1'b1;
        end else begin
          if (rd_synth_last[stream]) begin
            rd_synth[stream] <= rd_synth[stream] - 1'b1;
          end
          if (rd_seen[stream] && r_discard) begin
            rd_discard[stream] <= rd_discard[stream] - 1'b1;
          end
          rd_live[stream] <= rd_live[stream] + OUTSTANDING_W'(rd_issue[stream]) -
              OUTSTANDING_W'(rd_pass_last[stream]);
        end

        if (rd_pass_last[stream] || rd_synth_last[stream]) begin
          rd_head_beat[stream] <= '0;
        end else if (rd_pass[stream] || (synth_beat && synth_stream == STREAM_W'(stream))) begin
          rd_head_beat[stream] <= rd_head_beat[stream] + 1'b1;
        end

        // Writes
        if (wr_live[stream] == '0 || wr_seen[stream] || wr_fire[stream]) begin
          wr_timer[stream] <= '0;
        end else if (tick && !stall_q && wr_timer[stream] != limit_q) begin
          wr_timer[stream] <= wr_timer[stream] + 1'b1;
        end

        if (wr_seen[stream]) begin
          wr_real[stream] <= wr_real[stream] - 1'b1 + OUTSTANDING_W'(wr_issue[stream]);
        end else if (wr_issue[stream]) begin
          wr_real[stream] <= wr_real[stream] + 1'b1;
        end

        if (wr_fire[stream]) begin
          wr_synth[stream] <= wr_synth[stream] + 1'b1;
          wr_discard[stream] <= wr_discard[stream] + 1'b1;
          wr_live[stream] <= wr_live[stream] - 1'b1;
        end else begin
          if (wr_synth_take[stream]) begin
            wr_synth[stream] <= wr_synth[stream] - 1'b1;
          end
          if (wr_seen[stream] && b_discard) begin
            wr_discard[stream] <= wr_discard[stream] - 1'b1;
          end
          wr_live[stream] <= wr_live[stream] + OUTSTANDING_W'(wr_issue[stream]) -
              OUTSTANDING_W'(wr_pass[stream]);
        end
      end
    end
  end

  // A stream issues nothing while it has stand-ins to send, so they come before any
  // response of a newer burst, and it never has more real bursts out than its cap.
  // It also waits in the last timer step, so no burst is issued in the cycle it fires.
  always_comb begin
    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      ar_block[stream] = rd_synth[stream] != '0 ||
          (limit_q != '0 && rd_timer[stream] == limit_q) ||
          32'(rd_real[stream]) >= stream_cap(stream_e'(stream));
      aw_block[stream] = wr_synth[stream] != '0 ||
          (limit_q != '0 && wr_timer[stream] == limit_q) ||
          32'(wr_real[stream]) >= stream_cap(stream_e'(stream));
      synth_pending[stream] = rd_synth[stream] != '0;
      wr_synth_pending[stream] = wr_synth[stream] != '0;
    end
  end

  // Read stand-ins, one burst at a time
  assign synth_next = lowest(synth_pending);
  assign synth_last = rd_head_beat[synth_stream] == len_head[synth_stream];
  assign synth_beat = synth_state == SYNTH_BEATS && !(r_in_valid && !r_discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synth_state  <= SYNTH_IDLE;
      synth_stream <= '0;
      synth_wait   <= '0;
    end else begin
      unique case (synth_state)
        SYNTH_IDLE: begin
          if (synth_pending != '0) begin
            synth_stream <= synth_next;
            synth_state  <= SYNTH_REPORT;
          end
        end
        SYNTH_REPORT: begin
          if (timeout_ready) begin
            synth_wait  <= REPORT_WAIT;
            synth_state <= SYNTH_WAIT;
          end
        end
        SYNTH_WAIT: begin
          synth_wait <= synth_wait - 1'b1;
          if (synth_wait == WAIT_W'(1)) begin
            synth_state <= SYNTH_BEATS;
          end
        end
        default: begin
          if (synth_beat && synth_last) begin
            synth_state <= SYNTH_IDLE;
          end
        end
      endcase
    end
  end

  assign timeout_valid = synth_state == SYNTH_REPORT;
  assign timeout_job = route_job[synth_stream];
  assign timeout_stream = synth_stream;

  // Stand-ins go out in cycles with no passed response, so the front end is held from
  // the firing cycle on. A response it takes in that cycle is the stuck burst's own and
  // is dropped, so no newer response of the stream can get ahead of a stand-in.
  assign r_stall = synth_pending != '0 || rd_fire != '0;
  assign b_stall = wr_synth_pending != '0 || wr_fire != '0;

  always_comb begin
    r_out_valid = (r_in_valid && !r_discard) || synth_beat;
    r_out = r_in;
    if (synth_beat) begin
      r_out.id   = AXI_ID_W'(synth_stream);
      r_out.data = '0;
      r_out.resp = AXI_RESP_SLVERR;
      r_out.last = synth_last;
    end
  end

  // Write stand-ins, one per free cycle
  assign wr_synth_next = lowest(wr_synth_pending);
  assign b_synth = wr_synth_pending != '0 && !(b_in_valid && !b_discard);

  always_comb begin
    b_out_valid = (b_in_valid && !b_discard) || b_synth;
    b_out = b_in;
    b_out_timeout = b_synth;
    if (b_synth) begin
      b_out.id   = AXI_ID_W'(wr_synth_next);
      b_out.resp = AXI_RESP_SLVERR;
    end
  end

  logic unused_len_valid;

  assign unused_len_valid = ^len_valid;

endmodule
