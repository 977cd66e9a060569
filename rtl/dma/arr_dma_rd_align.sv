// Read realigner of one stream. Raw beats of each burst are rotated so that their useful
// bytes follow the bytes already held, and a full dense beat leaves whenever 32 bytes are
// collected. The merge register is flushed at the end of every command, so nothing held
// for one command or slot is ever merged into the next.
module arr_dma_rd_align
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       meta_valid,
    output logic       meta_ready,
    input  dma_burst_t meta,

    input  logic      beat_valid,
    output logic      beat_ready,
    input  dma_rbuf_t beat,

    output logic         out_valid,
    input  logic         out_ready,
    output dma_rd_beat_t out
);

  localparam int unsigned BYTE_COUNT_W = 6;

  logic burst_started;
  logic [BURST_BYTES_W-1:0] burst_remaining;
  logic [AXI_DATA_W-1:0] hold;
  logic [BYTE_COUNT_W-1:0] hold_bytes;
  logic command_error;
  logic flush_pending;
  logic [JOB_W-1:0] flush_job;
  logic [DMA_CONTEXT_W-1:0] flush_slot;

  // Bytes of this raw beat
  logic [BEAT_LANE_W-1:0] lane;
  logic [BURST_BYTES_W-1:0] burst_bytes_left;
  logic [BYTE_COUNT_W-1:0] lane_room;
  logic [BYTE_COUNT_W-1:0] take;
  logic [BYTE_COUNT_W-1:0] total;
  logic burst_end;
  logic command_end;
  logic beat_error;
  logic [AXI_DATA_W-1:0] raw;
  logic [AXI_DATA_W-1:0] rotated;
  logic [AXI_DATA_W-1:0] merged;
  logic [BEAT_LANE_W-1:0] rotate_by;
  logic output_free;
  logic step;

  assign lane = burst_started ? '0 : meta.addr[BEAT_LANE_W-1:0];
  assign burst_bytes_left = burst_started ? burst_remaining : meta.bytes;
  assign lane_room = BYTE_COUNT_W'(BEAT_BYTES) - BYTE_COUNT_W'(lane);
  assign take = (BURST_BYTES_W'(lane_room) < burst_bytes_left) ? lane_room
                                                                : BYTE_COUNT_W'(burst_bytes_left);
  assign total = hold_bytes + take;
  assign burst_end = (BURST_BYTES_W'(take) == burst_bytes_left);
  assign command_end = burst_end && meta.cmd_last;
  assign beat_error = meta.phantom || beat.error;
  assign raw = meta.phantom ? '0 : beat.data;

  logic unused_meta_fields;

  assign unused_meta_fields = ^{meta.beats_m1, meta.error, meta.seq};

  // Byte j of the result comes from raw byte j + lane - hold_bytes
  assign rotate_by = lane - BEAT_LANE_W'(hold_bytes);
  assign rotated = rotate_bytes_down(raw, rotate_by);

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      merged[i*8+:8] = (BYTE_COUNT_W'(i) < hold_bytes) ? hold[i*8+:8] : rotated[i*8+:8];
    end
  end

  assign output_free = !out_valid || out_ready;
  assign step = meta_valid && (meta.phantom || beat_valid) && !flush_pending && output_free;
  assign meta_ready = step && burst_end;
  assign beat_ready = step && !meta.phantom;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_started <= 1'b0;
      burst_remaining <= '0;
      hold_bytes <= '0;
      command_error <= 1'b0;
      flush_pending <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      // Final partial beat of a command that ended with more than 32 bytes
      if (flush_pending && output_free) begin
        out_valid <= 1'b1;
        flush_pending <= 1'b0;
        hold_bytes <= '0;
        command_error <= 1'b0;
      end

      if (step) begin
        burst_started   <= !burst_end;
        burst_remaining <= burst_bytes_left - BURST_BYTES_W'(take);
        if (total >= BYTE_COUNT_W'(BEAT_BYTES)) begin
          out_valid <= 1'b1;
          hold_bytes <= total - BYTE_COUNT_W'(BEAT_BYTES);
          flush_pending <= command_end && (total != BYTE_COUNT_W'(BEAT_BYTES));
          command_error <= (command_error || beat_error) && !(command_end && total == 6'd32);
        end else if (command_end) begin
          out_valid <= 1'b1;
          hold_bytes <= '0;
          command_error <= 1'b0;
        end else begin
          hold_bytes <= total;
          command_error <= command_error || beat_error;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_pending && output_free) begin
      out.data  <= hold;
      out.bytes <= hold_bytes;
      out.last  <= 1'b1;
      out.error <= command_error;
      out.job   <= flush_job;
      out.slot  <= flush_slot;
    end
    if (step) begin
      hold <= (total >= BYTE_COUNT_W'(BEAT_BYTES)) ? rotated : merged;
      flush_job <= meta.job;
      flush_slot <= meta.slot;
      if (total >= BYTE_COUNT_W'(BEAT_BYTES) || command_end) begin
        out.data  <= merged;
        out.bytes <= (total >= BYTE_COUNT_W'(BEAT_BYTES)) ? BYTE_COUNT_W'(BEAT_BYTES) : total;
        out.last  <= command_end && (total <= BYTE_COUNT_W'(BEAT_BYTES));
        out.error <= command_error || beat_error;
        out.job   <= meta.job;
        out.slot  <= meta.slot;
      end
    end
  end

endmodule
