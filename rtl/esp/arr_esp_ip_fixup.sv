// Fills in the length and protocol fields of an IPv4 or IPv6 header held at the front of a
// frame, and the IPv4 header checksum. Fixed latency of three cycles with no stall, so the
// caller reserves room for the result before it enters.
module arr_esp_ip_fixup
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter type T = logic
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [FRAME_BYTES*8-1:0] in_frame,
    input  logic                     in_ipv6,
    input  logic [  FRAME_LEN_W-1:0] in_ip_len,
    // Packet lengths of 64 KB and more are rejected before they get here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [        LEN_W-1:0] in_total_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [              7:0] in_protocol,
    input  T                         in_side,
    output logic                     out_valid,
    output logic [FRAME_BYTES*8-1:0] out_frame,
    output T                         out_side
);

  localparam int unsigned IPV4_WORDS = IP_MAX_BYTES / 2;
  localparam int unsigned GROUPS = 5;
  localparam int unsigned GROUP_WORDS = IPV4_WORDS / GROUPS;
  localparam int unsigned GROUP_SUM_W = 19;

  // Stage 1: new fields in place, checksum cleared
  logic [FRAME_BYTES*8-1:0] patched;
  logic [15:0] ipv6_payload_len;

  always_comb begin
    patched = in_frame;
    ipv6_payload_len = in_total_len[15:0] - 16'd40;
    if (in_ipv6) begin
      patched[4*8+:8] = ipv6_payload_len[15:8];
      patched[5*8+:8] = ipv6_payload_len[7:0];
      patched[6*8+:8] = in_protocol;
    end else begin
      patched[2*8+:8]   = in_total_len[15:8];
      patched[3*8+:8]   = in_total_len[7:0];
      patched[9*8+:8]   = in_protocol;
      patched[10*8+:16] = '0;
    end
  end

  logic valid_s1;
  logic [FRAME_BYTES*8-1:0] frame_s1;
  logic ipv6_s1;
  logic [FRAME_LEN_W-1:0] ip_len_s1;
  T side_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      frame_s1  <= patched;
      ipv6_s1   <= in_ipv6;
      ip_len_s1 <= in_ip_len;
      side_s1   <= in_side;
    end
  end

  // Stage 2: one-complement group sums over the header words only
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_sum[group] = '0;
      for (int word = 0; word < GROUP_WORDS; word++) begin
        if (FRAME_LEN_W'(2 * (group * GROUP_WORDS + word)) < ip_len_s1) begin
          group_sum[group] = group_sum[group] + GROUP_SUM_W'({
            frame_s1[16*(group*GROUP_WORDS+word)+:8], frame_s1[16*(group*GROUP_WORDS+word)+8+:8]
          });
        end
      end
    end
  end

  logic valid_s2;
  logic [FRAME_BYTES*8-1:0] frame_s2;
  logic ipv6_s2;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] group_sum_s2;
  T side_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      frame_s2 <= frame_s1;
      ipv6_s2 <= ipv6_s1;
      group_sum_s2 <= group_sum;
      side_s2 <= side_s1;
    end
  end

  // Stage 3: fold and insert
  logic [GROUP_SUM_W+2:0] total_sum;
  logic [16:0] folded;
  logic [15:0] checksum;
  logic [FRAME_BYTES*8-1:0] finished;

  always_comb begin
    total_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total_sum = total_sum + (GROUP_SUM_W + 3)'(group_sum_s2[group]);
    end
    folded   = 17'(total_sum[15:0]) + 17'(total_sum[GROUP_SUM_W+2:16]);
    checksum = ~(folded[15:0] + 16'(folded[16]));
    finished = frame_s2;
    if (!ipv6_s2) begin
      finished[10*8+:8] = checksum[15:8];
      finished[11*8+:8] = checksum[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_frame <= finished;
      out_side  <= side_s2;
    end
  end

endmodule
