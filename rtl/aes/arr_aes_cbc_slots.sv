// CBC encrypt slots beside the AES lane. Each of the 28 slots holds one packet with its own
// input and output windows of four beats, and sends its next block into the lane only after
// the previous ciphertext has left the last round. A slot whose block is about to leave is
// picked a cycle ahead and takes the ciphertext straight from the last round, so a packet
// runs at one block per pipeline pass. Other ready slots are picked round-robin.
module arr_aes_cbc_slots (
    input  logic                                              clk,
    // The bound checker samples rst_n in its disable clauses, which Verilator reports as a
    // synchronous use of an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                              esp_lane_cbc_open_valid,
    output logic                                              lane_esp_cbc_open_ready,
    input  arr_pkg::cbc_open_t                                esp_lane_cbc_open,
    input  logic                                              esp_lane_cbc_write_valid,
    output logic                                              lane_esp_cbc_write_ready,
    input  arr_pkg::cbc_beat_t                                esp_lane_cbc_write,
    output logic                                              lane_esp_cbc_credit_valid,
    output logic               [     arr_pkg::CBC_SLOT_W-1:0] lane_esp_cbc_credit_slot,
    output logic                                              lane_esp_cbc_done_valid,
    output logic               [     arr_pkg::CBC_SLOT_W-1:0] lane_esp_cbc_done_slot,
    output logic                                              lane_esp_cbc_done_last,
    input  logic                                              esp_lane_cbc_read_valid,
    output logic                                              lane_esp_cbc_read_ready,
    input  logic               [     arr_pkg::CBC_SLOT_W-1:0] esp_lane_cbc_read_slot,
    output logic                                              lane_esp_cbc_data_valid,
    input  logic                                              esp_lane_cbc_data_ready,
    output arr_pkg::cbc_beat_t                                lane_esp_cbc_data,
    input  logic                                              lane_cbc_allow,
    output logic                                              cbc_lane_pick,
    output logic                                              cbc_lane_issue_valid,
    output arr_pkg::lane_in_t                                 cbc_lane_block,
    output logic               [     arr_pkg::CBC_SLOT_W-1:0] cbc_lane_slot,
    output logic               [arr_aes_pkg::CBC_INDEX_W-1:0] cbc_lane_index,
    input  logic                                              lane_cbc_soon_valid,
    input  logic               [     arr_pkg::CBC_SLOT_W-1:0] lane_cbc_soon_slot,
    input  logic                                              lane_cbc_exit_valid,
    input  logic               [     arr_pkg::CBC_SLOT_W-1:0] lane_cbc_exit_slot,
    input  logic               [arr_aes_pkg::CBC_INDEX_W-1:0] lane_cbc_exit_index,
    input  logic                                              lane_cbc_exit_last,
    input  logic               [                       127:0] lane_cbc_exit_data
);

  import arr_pkg::*;
  import arr_aes_pkg::*;

  localparam int unsigned WINDOW_BLOCKS = 2 * CBC_WINDOW_BEATS;
  localparam int unsigned BEAT_W = $clog2(CBC_WINDOW_BEATS);
  localparam int unsigned COUNT_W = $clog2(WINDOW_BLOCKS + 2);
  localparam int unsigned BEATS_W = $clog2(CBC_WINDOW_BEATS + 1);
  localparam int unsigned WINDOW_DEPTH = CBC_SLOTS * CBC_WINDOW_BEATS;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned READ_CREDIT_W = $clog2(READ_DEPTH + 1);

  typedef struct packed {
    logic [255:0] key;
    key_size_e    key_size;
    logic [127:0] iv;
  } slot_key_t;

  typedef struct packed {
    logic         last;
    logic [127:0] data;
  } window_in_t;

  typedef struct packed {
    logic         last;
    logic         present;
    logic [127:0] data;
  } window_odd_t;

  // Per-slot state
  logic [CBC_SLOTS-1:0] slot_open;
  logic [CBC_SLOTS-1:0] slot_first;
  logic [CBC_SLOTS-1:0] slot_busy;
  logic [CBC_SLOTS-1:0] slot_final_done;
  logic [COUNT_W-1:0] slot_in_count[CBC_SLOTS];
  logic [CBC_INDEX_W-1:0] slot_in_read[CBC_SLOTS];
  logic [BEAT_W-1:0] slot_in_write[CBC_SLOTS];
  logic [COUNT_W-1:0] slot_out_room[CBC_SLOTS];
  logic [BEATS_W-1:0] slot_out_beats[CBC_SLOTS];
  logic [BEAT_W-1:0] slot_out_read[CBC_SLOTS];

  logic open_fire;
  logic write_fire;
  logic read_fire;
  logic [CBC_SLOT_W-1:0] open_slot;
  logic [CBC_SLOT_W-1:0] write_slot;
  logic [CBC_SLOT_W-1:0] read_slot;
  logic [COUNT_W-1:0] write_blocks;
  logic exit_beat_done;
  logic issue_return;

  assign open_fire = esp_lane_cbc_open_valid && lane_esp_cbc_open_ready;
  assign write_fire = esp_lane_cbc_write_valid && lane_esp_cbc_write_ready;
  assign read_fire = esp_lane_cbc_read_valid && lane_esp_cbc_read_ready;
  assign open_slot = esp_lane_cbc_open.slot;
  assign write_slot = esp_lane_cbc_write.slot;
  assign read_slot = esp_lane_cbc_read_slot;
  assign write_blocks = COUNT_W'(esp_lane_cbc_write.blocks);
  assign exit_beat_done = lane_cbc_exit_valid && (lane_cbc_exit_index[0] || lane_cbc_exit_last);

  // Slot pick
  logic [CBC_SLOTS-1:0] slot_ready;
  logic [CBC_SLOTS-1:0] pick_grant;
  logic [CBC_SLOT_W-1:0] pick_rotate_slot;
  logic pick_any;
  logic pick_return;
  logic [CBC_SLOTS-1:0] pick_onehot;
  logic [CBC_SLOT_W-1:0] pick_slot;

  for (genvar slot = 0; slot < CBC_SLOTS; slot++) begin : gen_ready
    assign slot_ready[slot] = slot_open[slot] && !slot_busy[slot] &&
        (slot_in_count[slot] != '0) && (slot_out_room[slot] != '0);
  end

  arr_rr_arb #(
      .N(CBC_SLOTS)
  ) pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_ready),
      .advance    (lane_cbc_allow && !pick_return),
      .grant      (pick_grant),
      .grant_index(pick_rotate_slot),
      .grant_valid(pick_any)
  );

  // The slot leaving the last round next cycle goes first when its windows allow
  assign pick_return = lane_cbc_soon_valid && lane_cbc_allow &&
      (slot_in_count[lane_cbc_soon_slot] != '0) && (slot_out_room[lane_cbc_soon_slot] != '0);
  assign pick_slot = pick_return ? lane_cbc_soon_slot : pick_rotate_slot;
  assign pick_onehot = pick_return ? (CBC_SLOTS'(1) << lane_cbc_soon_slot) : pick_grant;
  assign cbc_lane_pick = pick_return || (pick_any && lane_cbc_allow);

  // Slot state updates
  for (genvar slot = 0; slot < CBC_SLOTS; slot++) begin : gen_slot
    logic opened;
    logic written;
    logic picked;
    logic exited;
    logic beat_done;
    logic beat_read;

    assign opened = open_fire && (open_slot == CBC_SLOT_W'(slot));
    assign written = write_fire && (write_slot == CBC_SLOT_W'(slot));
    assign picked = cbc_lane_pick && pick_onehot[slot];
    assign exited = lane_cbc_exit_valid && (lane_cbc_exit_slot == CBC_SLOT_W'(slot));
    assign beat_done = exit_beat_done && (lane_cbc_exit_slot == CBC_SLOT_W'(slot));
    assign beat_read = read_fire && (read_slot == CBC_SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_open[slot] <= 1'b0;
        slot_first[slot] <= 1'b0;
        slot_busy[slot] <= 1'b0;
        slot_final_done[slot] <= 1'b0;
        slot_in_count[slot] <= '0;
        slot_in_read[slot] <= '0;
        slot_in_write[slot] <= '0;
        slot_out_room[slot] <= '0;
        slot_out_beats[slot] <= '0;
        slot_out_read[slot] <= '0;
      end else if (opened) begin
        slot_open[slot] <= 1'b1;
        slot_first[slot] <= 1'b1;
        slot_busy[slot] <= 1'b0;
        slot_final_done[slot] <= 1'b0;
        slot_in_count[slot] <= '0;
        slot_in_read[slot] <= '0;
        slot_in_write[slot] <= '0;
        slot_out_room[slot] <= COUNT_W'(WINDOW_BLOCKS);
        slot_out_beats[slot] <= '0;
        slot_out_read[slot] <= '0;
      end else begin
        if (written) begin
          slot_in_write[slot] <= slot_in_write[slot] + 1'b1;
        end
        if (written || picked) begin
          slot_in_count[slot] <= slot_in_count[slot] + (written ? write_blocks : '0) -
              COUNT_W'(picked);
        end
        if (picked) begin
          slot_first[slot]   <= 1'b0;
          slot_in_read[slot] <= slot_in_read[slot] + 1'b1;
        end
        if (picked || beat_read) begin
          slot_out_room[slot] <= slot_out_room[slot] + (beat_read ? COUNT_W'(2) : '0) -
              COUNT_W'(picked);
        end
        if (picked) begin
          slot_busy[slot] <= 1'b1;
        end else if (exited && !(cbc_lane_issue_valid && issue_return)) begin
          slot_busy[slot] <= 1'b0;
        end
        if (exited && lane_cbc_exit_last) begin
          slot_final_done[slot] <= 1'b1;
        end
        if (beat_done || beat_read) begin
          slot_out_beats[slot] <= slot_out_beats[slot] + BEATS_W'(beat_done) - BEATS_W'(beat_read);
        end
        if (beat_read) begin
          slot_out_read[slot] <= slot_out_read[slot] + 1'b1;
        end

        // The slot closes as its final beat is read
        if (beat_read && slot_final_done[slot] && (slot_out_beats[slot] == BEATS_W'(1))) begin
          slot_open[slot] <= 1'b0;
        end
      end
    end
  end

  // Key, IV and chaining value
  slot_key_t key_read;
  logic [127:0] chain_read;

  arr_ram_1r1w #(
      .WIDTH($bits(slot_key_t)),
      .DEPTH(CBC_SLOTS)
  ) key_ram (
      .clk         (clk),
      .write_enable(open_fire),
      .write_addr  (open_slot),
      .write_data  ({esp_lane_cbc_open.key, esp_lane_cbc_open.key_size, esp_lane_cbc_open.iv}),
      .read_enable (cbc_lane_pick),
      .read_addr   (pick_slot),
      .read_data   (key_read)
  );

  arr_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(CBC_SLOTS)
  ) chain_ram (
      .clk         (clk),
      .write_enable(lane_cbc_exit_valid),
      .write_addr  (lane_cbc_exit_slot),
      .write_data  (lane_cbc_exit_data),
      .read_enable (cbc_lane_pick),
      .read_addr   (pick_slot),
      .read_data   (chain_read)
  );

  // Input window, even and odd blocks in separate banks
  logic [BEAT_W-1:0] write_beat;
  logic [CBC_INDEX_W-1:0] pick_index;
  window_in_t in_even_read;
  window_in_t in_odd_read;

  assign write_beat = slot_in_write[write_slot];
  assign pick_index = slot_in_read[pick_slot];

  arr_ram_1r1w #(
      .WIDTH($bits(window_in_t)),
      .DEPTH(WINDOW_DEPTH)
  ) in_even_ram (
      .clk(clk),
      .write_enable(write_fire),
      .write_addr({write_slot, write_beat}),
      .write_data({
        esp_lane_cbc_write.last && (esp_lane_cbc_write.blocks == 2'd1),
        esp_lane_cbc_write.data[255:128]
      }),
      .read_enable(cbc_lane_pick),
      .read_addr({pick_slot, pick_index[CBC_INDEX_W-1:1]}),
      .read_data(in_even_read)
  );

  arr_ram_1r1w #(
      .WIDTH($bits(window_in_t)),
      .DEPTH(WINDOW_DEPTH)
  ) in_odd_ram (
      .clk         (clk),
      .write_enable(write_fire && (esp_lane_cbc_write.blocks == 2'd2)),
      .write_addr  ({write_slot, write_beat}),
      .write_data  ({esp_lane_cbc_write.last, esp_lane_cbc_write.data[127:0]}),
      .read_enable (cbc_lane_pick),
      .read_addr   ({pick_slot, pick_index[CBC_INDEX_W-1:1]}),
      .read_data   (in_odd_read)
  );

  // Issue, one cycle after the pick
  logic issue_first;
  window_in_t issue_plain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbc_lane_issue_valid <= 1'b0;
    end else begin
      cbc_lane_issue_valid <= cbc_lane_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (cbc_lane_pick) begin
      cbc_lane_slot  <= pick_slot;
      cbc_lane_index <= pick_index;
      issue_first    <= slot_first[pick_slot];
      issue_return   <= pick_return;
    end
  end

  assign issue_plain = cbc_lane_index[0] ? in_odd_read : in_even_read;

  always_comb begin
    cbc_lane_block = '0;
    cbc_lane_block.op = LANE_OP_CBC_ENC;
    cbc_lane_block.first = issue_first;
    cbc_lane_block.last = issue_plain.last;
    cbc_lane_block.bytes = 5'd16;
    cbc_lane_block.data = issue_plain.data;
    if (issue_return) begin
      cbc_lane_block.counter = lane_cbc_exit_data;
    end else if (issue_first) begin
      cbc_lane_block.counter = key_read.iv;
    end else begin
      cbc_lane_block.counter = chain_read;
    end
    cbc_lane_block.key = key_read.key;
    cbc_lane_block.key_size = key_read.key_size;
  end

  // Input credits, one per window beat whose blocks have all entered the lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_esp_cbc_credit_valid <= 1'b0;
    end else begin
      lane_esp_cbc_credit_valid <= cbc_lane_issue_valid && (cbc_lane_index[0] || issue_plain.last);
    end
  end

  always_ff @(posedge clk) begin
    if (cbc_lane_issue_valid) begin
      lane_esp_cbc_credit_slot <= cbc_lane_slot;
    end
  end

  // Output window. The odd bank also records whether the beat is complete, so a final
  // single-block beat writes an empty odd half that carries the last flag.
  logic [BEAT_W-1:0] exit_beat;
  logic [BEAT_W-1:0] read_beat;
  logic [127:0] out_even_read;
  window_odd_t out_odd_write;
  window_odd_t out_odd_read;

  assign exit_beat = lane_cbc_exit_index[CBC_INDEX_W-1:1];
  assign read_beat = slot_out_read[read_slot];
  assign out_odd_write = '{
          last: lane_cbc_exit_last,
          present: lane_cbc_exit_index[0],
          data: lane_cbc_exit_index[0] ? lane_cbc_exit_data : 128'h0
      };

  arr_ram_1r1w #(
      .WIDTH(128),
      .DEPTH(WINDOW_DEPTH)
  ) out_even_ram (
      .clk         (clk),
      .write_enable(lane_cbc_exit_valid && !lane_cbc_exit_index[0]),
      .write_addr  ({lane_cbc_exit_slot, exit_beat}),
      .write_data  (lane_cbc_exit_data),
      .read_enable (read_fire),
      .read_addr   ({read_slot, read_beat}),
      .read_data   (out_even_read)
  );

  arr_ram_1r1w #(
      .WIDTH($bits(window_odd_t)),
      .DEPTH(WINDOW_DEPTH)
  ) out_odd_ram (
      .clk         (clk),
      .write_enable(exit_beat_done),
      .write_addr  ({lane_cbc_exit_slot, exit_beat}),
      .write_data  (out_odd_write),
      .read_enable (read_fire),
      .read_addr   ({read_slot, read_beat}),
      .read_data   (out_odd_read)
  );

  // Output beat notices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_esp_cbc_done_valid <= 1'b0;
    end else begin
      lane_esp_cbc_done_valid <= exit_beat_done;
    end
  end

  always_ff @(posedge clk) begin
    if (exit_beat_done) begin
      lane_esp_cbc_done_slot <= lane_cbc_exit_slot;
      lane_esp_cbc_done_last <= lane_cbc_exit_last;
    end
  end

  // Read responses. A request is taken only with a FIFO entry reserved for its beat.
  logic response_valid;
  logic [CBC_SLOT_W-1:0] response_slot;
  cbc_beat_t response_beat;
  logic [READ_CREDIT_W-1:0] read_credit;
  logic [$clog2(READ_DEPTH + 1)-1:0] response_count;
  logic response_ready;
  logic data_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      response_slot <= read_slot;
    end
  end

  assign response_beat = '{
          slot: response_slot,
          last: out_odd_read.last,
          blocks: out_odd_read.present ? 2'd2 : 2'd1,
          data: {out_even_read, out_odd_read.data}
      };

  arr_fifo #(
      .T    (cbc_beat_t),
      .DEPTH(READ_DEPTH)
  ) response_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (response_valid),
      .in_ready (response_ready),
      .in_data  (response_beat),
      .out_valid(lane_esp_cbc_data_valid),
      .out_ready(esp_lane_cbc_data_ready),
      .out_data (lane_esp_cbc_data),
      .count    (response_count)
  );

  assign data_fire = lane_esp_cbc_data_valid && esp_lane_cbc_data_ready;

  logic [READ_CREDIT_W-1:0] read_credit_next;

  always_comb begin
    read_credit_next = read_credit;
    if (read_fire != data_fire) begin
      read_credit_next = read_fire ? read_credit - 1'b1 : read_credit + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_credit <= READ_CREDIT_W'(READ_DEPTH);
      lane_esp_cbc_read_ready <= 1'b0;
    end else begin
      read_credit <= read_credit_next;
      lane_esp_cbc_read_ready <= (read_credit_next != '0);
    end
  end

  // Open and write ports take a beat every cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_esp_cbc_open_ready  <= 1'b0;
      lane_esp_cbc_write_ready <= 1'b0;
    end else begin
      lane_esp_cbc_open_ready  <= 1'b1;
      lane_esp_cbc_write_ready <= 1'b1;
    end
  end

endmodule
