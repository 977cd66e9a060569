// Weighted round-robin arbiter
//
// The winner keeps the grant until it has taken its weight in units or stops
// requesting, then the pointer moves past it. The consumer looks up the weight of
// a new winner itself, so a grant only says whether the holder goes on and with
// how much credit left. The consumer may settle a grant some cycles after it was
// given, so advance names the granted index, the credit that came with the grant
// and the units taken (1 to that credit). Between a grant and its advance the
// consumer must not take another grant.
module arr_wrr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [       N-1:0] request,
    output logic [       N-1:0] grant,
    output logic [ INDEX_W-1:0] grant_index,
    output logic                grant_valid,
    output logic                grant_held,
    output logic [WEIGHT_W-1:0] grant_held_credit,
    input  logic                advance,
    input  logic [ INDEX_W-1:0] advance_index,
    input  logic [WEIGHT_W-1:0] advance_credit,
    input  logic [WEIGHT_W-1:0] advance_count
);

  logic [N-1:0] mask;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N-1:0] rotate_grant;
  logic [N-1:0] advance_onehot;
  logic holder_valid;
  logic [INDEX_W-1:0] holder_index;
  logic [WEIGHT_W-1:0] holder_credit;
  logic holder_requesting;

  // Round-robin pick
  assign masked_request = request & mask;
  assign masked_grant = masked_request & ~(masked_request - 1'b1);
  assign plain_grant = request & ~(request - 1'b1);
  assign rotate_grant = (masked_request != '0) ? masked_grant : plain_grant;

  // Current holder keeps priority
  assign holder_requesting = holder_valid && request[holder_index];

  always_comb begin
    grant = rotate_grant;
    if (holder_requesting) begin
      grant = '0;
      grant[holder_index] = 1'b1;
    end
  end

  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = grant_index | INDEX_W'(i);
      end
    end
  end

  assign grant_held = holder_requesting;
  assign grant_held_credit = holder_credit;

  // Holder and pointer update
  assign advance_onehot = N'(1) << advance_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
      holder_valid <= 1'b0;
      holder_index <= '0;
      holder_credit <= '0;
    end else if (advance) begin
      mask <= ~((advance_onehot << 1) - 1'b1);
      holder_index <= advance_index;
      holder_credit <= advance_credit - advance_count;
      holder_valid <= (advance_count < advance_credit);
    end
  end

endmodule
