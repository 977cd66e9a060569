// Byte packer: joins chunks of 1 to 32 dense bytes into dense 32-byte write beats with a
// merge register and a rotator. A chunk marked last closes the write command, and when its
// bytes spill past one beat the remainder leaves in the next cycle while input is held.
module arr_esp_packer
  import arr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic         [  AXI_DATA_W-1:0] in_data,
    input  logic         [BEAT_COUNT_W-1:0] in_bytes,
    input  logic                            in_last,
    output logic                            out_valid,
    input  logic                            out_ready,
    output dma_wr_beat_t                    out_beat
);

  logic [AXI_DATA_W-1:0] merge_data;
  logic [BEAT_COUNT_W-1:0] merge_bytes;
  logic flush;
  logic out_free;
  logic accept;
  logic [2*AXI_DATA_W-1:0] joined;
  logic [BEAT_COUNT_W:0] total;
  logic [AXI_DATA_W-1:0] low_mask;

  assign out_free = !out_valid || out_ready;
  assign in_ready = out_free && !flush;
  assign accept   = in_valid && in_ready;

  always_comb begin
    low_mask = '0;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (BEAT_COUNT_W'(index) < merge_bytes) begin
        low_mask[8*index+:8] = 8'hff;
      end
    end
    joined = {{AXI_DATA_W{1'b0}}, merge_data & low_mask} |
        ({{AXI_DATA_W{1'b0}}, in_data} << (8 * merge_bytes));
    total = (BEAT_COUNT_W + 1)'(merge_bytes) + (BEAT_COUNT_W + 1)'(in_bytes);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_bytes <= '0;
      flush <= 1'b0;
      out_valid <= 1'b0;
    end else if (out_free) begin
      if (flush) begin
        out_valid <= 1'b1;
        merge_bytes <= '0;
        flush <= 1'b0;
      end else if (accept) begin
        if (total >= (BEAT_COUNT_W + 1)'(BEAT_BYTES)) begin
          out_valid <= 1'b1;
          merge_bytes <= BEAT_COUNT_W'(total - (BEAT_COUNT_W + 1)'(BEAT_BYTES));
          flush <= in_last && (total != (BEAT_COUNT_W + 1)'(BEAT_BYTES));
        end else begin
          out_valid   <= in_last;
          merge_bytes <= in_last ? '0 : BEAT_COUNT_W'(total);
        end
      end else begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      if (flush) begin
        out_beat.data  <= merge_data;
        out_beat.bytes <= merge_bytes;
        out_beat.last  <= 1'b1;
      end else if (accept) begin
        out_beat.data <= joined[AXI_DATA_W-1:0];
        if (total >= (BEAT_COUNT_W + 1)'(BEAT_BYTES)) begin
          out_beat.bytes <= BEAT_COUNT_W'(BEAT_BYTES);
          out_beat.last  <= in_last && (total == (BEAT_COUNT_W + 1)'(BEAT_BYTES));
        end else begin
          out_beat.bytes <= BEAT_COUNT_W'(total);
          out_beat.last  <= in_last;
        end
      end
    end
    if (accept) begin
      merge_data <= (total >= (BEAT_COUNT_W + 1)'(BEAT_BYTES)) ? joined[2*AXI_DATA_W-1:AXI_DATA_W] :
          joined[AXI_DATA_W-1:0];
    end
  end

endmodule
