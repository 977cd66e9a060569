// Repetition-count and adaptive-proportion tests on every accepted entropy sample. A
// failure is held until software restarts the tests with an instantiate, so no seed that
// saw a bad sample is ever used.
module arr_drbg_health
  import arr_drbg_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic [RCT_CUTOFF_W-1:0] rct_cutoff,
    input  logic [APT_CUTOFF_W-1:0] apt_cutoff,
    input  logic                    sample_valid,
    input  logic [             7:0] sample_data,
    output logic                    failed
);

  localparam int unsigned APT_INDEX_W = $clog2(APT_WINDOW);

  logic                    have_last;
  logic [             7:0] last_sample;
  logic [RCT_CUTOFF_W-1:0] rct_count;
  logic [RCT_CUTOFF_W-1:0] rct_count_next;
  logic                    rct_fail;

  logic [ APT_INDEX_W-1:0] apt_index;
  logic [             7:0] apt_reference;
  logic [APT_CUTOFF_W-1:0] apt_count;
  logic [APT_CUTOFF_W-1:0] apt_count_next;
  logic                    apt_fail;

  // Repetition count
  always_comb begin
    rct_count_next = RCT_CUTOFF_W'(1);
    if (have_last && (sample_data == last_sample)) begin
      rct_count_next = (rct_count == '1) ? rct_count : rct_count + 1'b1;
    end
  end

  assign rct_fail = sample_valid && (rct_count_next >= rct_cutoff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_last   <= 1'b0;
      last_sample <= '0;
      rct_count   <= '0;
    end else if (clear) begin
      have_last <= 1'b0;
      rct_count <= '0;
    end else if (sample_valid) begin
      have_last   <= 1'b1;
      last_sample <= sample_data;
      rct_count   <= rct_count_next;
    end
  end

  // Adaptive proportion over windows of APT_WINDOW samples, the first one the reference
  always_comb begin
    apt_count_next = APT_CUTOFF_W'(1);
    if (apt_index != '0) begin
      apt_count_next = apt_count + APT_CUTOFF_W'(sample_data == apt_reference);
    end
  end

  assign apt_fail = sample_valid && (apt_count_next >= apt_cutoff);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apt_index <= '0;
      apt_reference <= '0;
      apt_count <= '0;
    end else if (clear) begin
      apt_index <= '0;
      apt_count <= '0;
    end else if (sample_valid) begin
      apt_index <= apt_index + 1'b1;
      apt_count <= apt_count_next;
      if (apt_index == '0) begin
        apt_reference <= sample_data;
      end
    end
  end

  // Sticky failure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= 1'b0;
    end else if (clear) begin
      failed <= 1'b0;
    end else if (rct_fail || apt_fail) begin
      failed <= 1'b1;
    end
  end

endmodule
