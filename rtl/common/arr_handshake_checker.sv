// Valid/ready rules of one or more channels of equal payload width
//
// A channel whose bit is set in RESET_VALID_LOW or RESET_READY_LOW also keeps that signal low
// in reset from the second sampled cycle on, because power-up values can still show in the
// first. A channel without a ready is bound with its ready tied high.
module arr_handshake_checker #(
    parameter int unsigned                WIDTH           = 1,
    parameter int unsigned                CHANNELS        = 1,
    parameter bit          [CHANNELS-1:0] RESET_VALID_LOW = '0,
    parameter bit          [CHANNELS-1:0] RESET_READY_LOW = '0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [CHANNELS-1:0]            valid,
    input logic [CHANNELS-1:0]            ready,
    input logic [CHANNELS-1:0][WIDTH-1:0] payload
);

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    assert_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[channel] && !ready[channel] |=> valid[channel]);

    assert_payload_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid[channel] && !ready[channel] |=> $stable(
        payload[channel]
    ));

    if (RESET_VALID_LOW[channel]) begin : gen_valid_reset
      assert_valid_low_in_reset :
      assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !valid[channel]);
    end

    if (RESET_READY_LOW[channel]) begin : gen_ready_reset
      assert_ready_low_in_reset :
      assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ready[channel]);
    end
  end

endmodule

// Register slices carry the shared rules on their output only
bind arr_reg_slice arr_handshake_checker #(
    .WIDTH($bits(T))
) handshake_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (out_valid),
    .ready  (out_ready),
    .payload(out_data)
);
