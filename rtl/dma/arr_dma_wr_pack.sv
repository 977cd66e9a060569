// Write packer of one stream. Dense engine beats are cut into the byte lanes of each
// burst beat, with strobes for partial first and last beats and SG segment edges, and
// written into the stream's write buffer. A burst is handed to the AW stage once its
// last beat is buffered. Phantom bursts consume engine bytes without buffering them.
module arr_dma_wr_pack
  import arr_pkg::*;
  import arr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       meta_valid,
    output logic       meta_ready,
    input  dma_burst_t meta,

    input  logic         in_valid,
    output logic         in_ready,
    input  dma_wr_beat_t in,

    input  logic      buffer_space,
    output logic      buffer_write,
    output dma_wbuf_t buffer_data,

    output logic       done_valid,
    input  logic       done_ready,
    output dma_burst_t done
);

  localparam int unsigned BYTE_COUNT_W = 6;

  logic burst_started;
  logic [BURST_BYTES_W-1:0] burst_remaining;
  logic [AXI_DATA_W-1:0] hold;
  logic [BYTE_COUNT_W-1:0] hold_bytes;

  logic [BEAT_LANE_W-1:0] lane;
  logic [BURST_BYTES_W-1:0] burst_bytes_left;
  logic [BYTE_COUNT_W-1:0] lane_room;
  logic [BYTE_COUNT_W-1:0] take;
  logic burst_end;
  logic empty_burst;
  logic need_input;
  logic [BYTE_COUNT_W-1:0] total;
  logic [AXI_DATA_W-1:0] in_rotated;
  logic [AXI_DATA_W-1:0] low;
  logic [2*AXI_DATA_W-1:0] combined;
  logic [AXI_DATA_W-1:0] placed;
  logic [AXI_STRB_W-1:0] take_mask;
  logic room;
  logic step;

  assign lane = (burst_started || meta.phantom) ? '0 : meta.addr[BEAT_LANE_W-1:0];
  assign burst_bytes_left = burst_started ? burst_remaining : meta.bytes;
  assign lane_room = BYTE_COUNT_W'(BEAT_BYTES) - BYTE_COUNT_W'(lane);
  assign take = (BURST_BYTES_W'(lane_room) < burst_bytes_left) ? lane_room
                                                                : BYTE_COUNT_W'(burst_bytes_left);
  assign burst_end = (BURST_BYTES_W'(take) == burst_bytes_left);
  assign empty_burst = !burst_started && (meta.bytes == '0);
  assign need_input = (hold_bytes < take);
  assign total = hold_bytes + (need_input ? in.bytes : '0);

  // The byte counts already mark the end of the command
  logic unused_in_last;

  assign unused_in_last = in.last;

  // Held bytes first, then the new beat
  assign in_rotated = rotate_bytes_up(in.data, hold_bytes[BEAT_LANE_W-1:0]);

  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      low[i*8+:8] = (!need_input || BYTE_COUNT_W'(i) < hold_bytes) ? hold[i*8+:8]
                                                                   : in_rotated[i*8+:8];
    end
  end

  assign combined = {in_rotated, low};
  assign placed   = rotate_bytes_up(low, lane);

  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      take_mask[i] = (BYTE_COUNT_W'(i) < take);
    end
  end

  // The input ready does not look at the input valid, so no port reaches another port
  assign room = meta_valid && !empty_burst && (meta.phantom || buffer_space)
      && (!burst_end || done_ready);
  assign step = empty_burst ? (meta_valid && done_ready) : (room && (!need_input || in_valid));
  assign in_ready = room && need_input;
  assign meta_ready = step && (empty_burst || burst_end);
  assign buffer_write = step && !empty_burst && !meta.phantom;
  assign buffer_data.data = placed;
  assign buffer_data.strb = (take_mask << lane) | (take_mask >> (~lane + 1'b1));
  assign done_valid = meta_valid && (empty_burst || (step && burst_end));
  assign done = meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_started <= 1'b0;
      burst_remaining <= '0;
      hold_bytes <= '0;
    end else if (step && !empty_burst) begin
      burst_started <= !burst_end;
      burst_remaining <= burst_bytes_left - BURST_BYTES_W'(take);
      hold_bytes <= total - take;
    end
  end

  always_ff @(posedge clk) begin
    if (step && !empty_burst) begin
      hold <= AXI_DATA_W'(combined >> {take, 3'b000});
    end
  end

endmodule
