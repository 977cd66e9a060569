// CBC slot lifetime and window invariants
module arr_aes_cbc_slots_checker #(
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned BEATS_W = 3,
    parameter int unsigned READ_DEPTH = 4,
    parameter int unsigned READ_CREDIT_W = 3
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            esp_lane_cbc_open_valid,
    input logic                                            lane_esp_cbc_open_ready,
    input logic               [   arr_pkg::CBC_SLOT_W-1:0] open_slot,
    input arr_pkg::key_size_e                              open_key_size,
    input logic                                            esp_lane_cbc_write_valid,
    input logic                                            lane_esp_cbc_write_ready,
    input logic               [   arr_pkg::CBC_SLOT_W-1:0] write_slot,
    input logic                                            write_last,
    input logic               [                       1:0] write_blocks,
    input logic                                            esp_lane_cbc_read_valid,
    input logic                                            lane_esp_cbc_read_ready,
    input logic               [   arr_pkg::CBC_SLOT_W-1:0] esp_lane_cbc_read_slot,
    input logic                                            cbc_lane_pick,
    input logic                                            pick_return,
    input logic                                            lane_cbc_soon_valid,
    input logic               [   arr_pkg::CBC_SLOT_W-1:0] lane_cbc_soon_slot,
    input logic                                            lane_cbc_exit_valid,
    input logic               [   arr_pkg::CBC_SLOT_W-1:0] lane_cbc_exit_slot,
    input logic               [    arr_pkg::CBC_SLOTS-1:0] slot_open,
    input logic               [    arr_pkg::CBC_SLOTS-1:0] slot_busy,
    input logic               [    arr_pkg::CBC_SLOTS-1:0] pick_onehot,
    input logic               [               COUNT_W-1:0] write_count,
    input logic                                            write_read_odd,
    input logic               [               BEATS_W-1:0] read_beats,
    input logic               [         READ_CREDIT_W-1:0] read_credit,
    input logic               [$clog2(READ_DEPTH + 1)-1:0] response_count,
    input logic                                            response_valid,
    input logic                                            response_ready
);

  import arr_pkg::*;

  localparam int unsigned WINDOW_BLOCKS = 2 * CBC_WINDOW_BEATS;

  logic open_fire;
  logic write_fire;
  logic read_fire;

  assign open_fire  = esp_lane_cbc_open_valid && lane_esp_cbc_open_ready;
  assign write_fire = esp_lane_cbc_write_valid && lane_esp_cbc_write_ready;
  assign read_fire  = esp_lane_cbc_read_valid && lane_esp_cbc_read_ready;

  // Slot lifetime
  assert_open_closed_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_fire |-> open_slot < CBC_SLOT_W'(CBC_SLOTS) &&
      !slot_open[open_slot]);

  assert_open_key_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_fire |-> open_key_size inside {KEY_128, KEY_192, KEY_256});

  assert_busy_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_busy & ~slot_open) == '0);

  // Input window
  assert_write_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |-> write_slot < CBC_SLOT_W'(CBC_SLOTS) &&
      slot_open[write_slot]);

  assert_write_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |-> write_blocks == 2'd2 ||
      (write_blocks == 2'd1 && write_last));

  // A half-used beat still holds its position, so a write needs a whole free beat
  assert_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |-> write_count + COUNT_W'(write_read_odd) <= COUNT_W'(WINDOW_BLOCKS - 2));

  logic [CBC_SLOTS-1:0] slot_last_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_last_written <= '0;
    end else begin
      if (write_fire && write_last) begin
        slot_last_written[write_slot] <= 1'b1;
      end
      if (open_fire) begin
        slot_last_written[open_slot] <= 1'b0;
      end
    end
  end

  assert_no_write_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fire |-> !slot_last_written[write_slot]);

  // Pick and exit
  assert_pick_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) cbc_lane_pick |-> $onehot(pick_onehot));

  assert_pick_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbc_lane_pick && !pick_return |->
      (pick_onehot & slot_busy) == '0 && (pick_onehot & ~slot_open) == '0);

  assert_return_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_return |-> lane_cbc_soon_valid && slot_busy[lane_cbc_soon_slot]);

  assert_soon_then_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_cbc_soon_valid |=> lane_cbc_exit_valid && lane_cbc_exit_slot == $past(
      lane_cbc_soon_slot
  ));

  assert_exit_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_cbc_exit_valid |-> slot_busy[lane_cbc_exit_slot]);

  // Output window
  assert_read_done_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |-> esp_lane_cbc_read_slot < CBC_SLOT_W'(CBC_SLOTS) &&
      slot_open[esp_lane_cbc_read_slot] && read_beats != '0);

  assert_read_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) read_beats <= BEATS_W'(CBC_WINDOW_BEATS));

  // Response FIFO reservation
  assert_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> response_ready);

  assert_read_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_credit) + 32'(response_count) + 32'(response_valid) == READ_DEPTH);

endmodule

bind arr_aes_cbc_slots arr_aes_cbc_slots_checker #(
    .COUNT_W      (COUNT_W),
    .BEATS_W      (BEATS_W),
    .READ_DEPTH   (READ_DEPTH),
    .READ_CREDIT_W(READ_CREDIT_W)
) checker_inst (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .esp_lane_cbc_open_valid (esp_lane_cbc_open_valid),
    .lane_esp_cbc_open_ready (lane_esp_cbc_open_ready),
    .open_slot               (open_slot),
    .open_key_size           (esp_lane_cbc_open.key_size),
    .esp_lane_cbc_write_valid(esp_lane_cbc_write_valid),
    .lane_esp_cbc_write_ready(lane_esp_cbc_write_ready),
    .write_slot              (write_slot),
    .write_last              (esp_lane_cbc_write.last),
    .write_blocks            (esp_lane_cbc_write.blocks),
    .esp_lane_cbc_read_valid (esp_lane_cbc_read_valid),
    .lane_esp_cbc_read_ready (lane_esp_cbc_read_ready),
    .esp_lane_cbc_read_slot  (esp_lane_cbc_read_slot),
    .cbc_lane_pick           (cbc_lane_pick),
    .pick_return             (pick_return),
    .lane_cbc_soon_valid     (lane_cbc_soon_valid),
    .lane_cbc_soon_slot      (lane_cbc_soon_slot),
    .lane_cbc_exit_valid     (lane_cbc_exit_valid),
    .lane_cbc_exit_slot      (lane_cbc_exit_slot),
    .slot_open               (slot_open),
    .slot_busy               (slot_busy),
    .pick_onehot             (pick_onehot),
    .write_count             (slot_in_count[write_slot]),
    .write_read_odd          (slot_in_read[write_slot][0]),
    .read_beats              (slot_out_beats[read_slot]),
    .read_credit             (read_credit),
    .response_count          (response_count),
    .response_valid          (response_valid),
    .response_ready          (response_ready)
);

// The testbench offers an open in the first cycle after reset and withdraws it when it
// meets the low ready, so opens and writes are bound with valid low and only their readies
// are checked
bind arr_aes_cbc_slots arr_handshake_checker #(
    .WIDTH          (arr_pkg::CBC_SLOT_W),
    .CHANNELS       (3),
    .RESET_READY_LOW(3'b111)
) request_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({2'b00, esp_lane_cbc_read_valid}),
    .ready  ({lane_esp_cbc_open_ready, lane_esp_cbc_write_ready, lane_esp_cbc_read_ready}),
    .payload({{(2 * arr_pkg::CBC_SLOT_W) {1'b0}}, esp_lane_cbc_read_slot})
);

bind arr_aes_cbc_slots arr_handshake_checker #(
    .WIDTH          ($bits(arr_pkg::cbc_beat_t)),
    .RESET_VALID_LOW(1'b1)
) data_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (lane_esp_cbc_data_valid),
    .ready  (esp_lane_cbc_data_ready),
    .payload(lane_esp_cbc_data)
);
