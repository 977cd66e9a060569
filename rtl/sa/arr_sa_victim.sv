// Victim buffer, state write-back and the SA cache's write ports
//
// Evicted and flushed state (record bytes 64-223) is pushed here as five beats and held
// until the DMA acknowledges its write-back. A later miss on the SA restores its state
// from the newest copy here instead of the stale host record. The engine's table writes
// share the SA stream's write port, and responses are routed back in command order. Open
// marks go out on the MARK stream, so their responses never wait behind write-backs. A
// write-back or open mark that fails poisons its SA, and so does a write-back that reads
// a beat with an uncorrectable error, which the scrubber may have reported first.
module arr_sa_victim
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [    ADDR_W-1:0] table_base,
    input  logic                          push_valid,
    output logic                          push_ready,
    input  logic         [  SA_IDX_W-1:0] push_sa,
    input  logic         [AXI_DATA_W-1:0] push_data,
    input  logic                          push_last,
    input  logic                          push_drop,
    input  logic         [  SA_IDX_W-1:0] match_sa,
    output logic                          match_pending,
    input  logic         [  SA_IDX_W-1:0] ahead_sa,
    output logic                          ahead_pending,
    output logic                          match_current,
    output logic         [  VICTIM_W-1:0] match_slot,
    input  logic                          restore_hold,
    input  logic                          restore_read,
    output logic                          restore_ready,
    input  logic         [  VICTIM_W-1:0] restore_slot,
    input  logic         [           2:0] restore_beat,
    output logic         [AXI_DATA_W-1:0] restore_data,
    output logic                          restore_error,
    output logic                          empty,
    output logic                          wb_done_valid,
    output logic         [  SA_IDX_W-1:0] wb_done_sa,
    output logic                          wb_done_error,
    output logic                          wb_ecc_error,
    input  logic                          eng_cmd_valid,
    output logic                          eng_cmd_ready,
    input  dma_cmd_t                      eng_cmd,
    input  logic                          eng_cmd_mark,
    input  logic         [  SA_IDX_W-1:0] eng_cmd_sa,
    input  logic                          eng_beat_valid,
    output logic                          eng_beat_ready,
    input  dma_wr_beat_t                  eng_beat,
    output logic                          eng_resp_valid,
    output logic                          eng_resp_error,
    output logic                          mark_done_valid,
    output logic                          wr_cmd_valid,
    input  logic                          wr_cmd_ready,
    output dma_cmd_t                      wr_cmd,
    output logic                          wr_data_valid,
    input  logic                          wr_data_ready,
    output dma_wr_beat_t                  wr_data,
    input  logic                          wr_resp_valid,
    output logic                          wr_resp_ready,
    // Responses are matched by order, so job and slot are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_resp_t                  wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          mark_cmd_valid,
    input  logic                          mark_cmd_ready,
    output dma_cmd_t                      mark_cmd,
    output logic                          mark_data_valid,
    input  logic                          mark_data_ready,
    output dma_wr_beat_t                  mark_data,
    input  logic                          mark_resp_valid,
    output logic                          mark_resp_ready,
    // Mark responses are matched by order too
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_resp_t                  mark_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          scrub_valid,
    input  logic         [  VICTIM_W+2:0] scrub_word,
    output logic                          scrub_done,
    output logic         [  VICTIM_W+2:0] scrub_done_word,
    output scrub_count_t                  scrub_count,
    output logic                          scrub_double,
    input  logic                          inject_valid,
    input  ecc_inject_t                   inject,
    output logic                          inject_applied
);

  // FIFO occupancy and single-bit correction flags are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned SLOT_BEATS_W = 3;
  localparam int unsigned BUFFER_W = VICTIM_W + SLOT_BEATS_W;
  localparam int unsigned BUFFER_WORDS = VICTIM_ENTRIES << SLOT_BEATS_W;

  typedef struct packed {
    logic                engine;
    logic [VICTIM_W-1:0] slot;
  } owner_t;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_ENGINE,
    WRITE_VICTIM
  } write_e;

  logic [VICTIM_ENTRIES-1:0] slot_used_q;
  logic [VICTIM_ENTRIES-1:0] slot_error_q;
  logic [VICTIM_ENTRIES-1:0] slot_current_q;
  logic restore_take;
  logic mark_behind;
  logic engine_go;
  logic mark_owner_ready;
  logic mark_owner_valid;
  logic [SA_IDX_W-1:0] mark_owner_sa;
  logic mark_taken;
  logic [VICTIM_ENTRIES-1:0][SA_IDX_W-1:0] slot_sa_q;
  logic push_open_q;
  logic [VICTIM_W-1:0] push_slot_q;
  logic [SLOT_BEATS_W-1:0] push_beat_q;
  logic free_found;
  logic [VICTIM_W-1:0] free_slot;
  logic [VICTIM_W-1:0] push_slot;

  write_e write_q;
  logic [VICTIM_W-1:0] write_slot_q;
  logic [SLOT_BEATS_W-1:0] read_beat_q;
  logic read_pending_q;
  logic beat_valid_q;
  logic beat_last_q;
  logic [AXI_DATA_W-1:0] ram_read_data;
  logic ram_double;
  logic ram_read;

  logic queue_valid;
  logic [VICTIM_W-1:0] queue_slot;
  logic queue_pop;
  logic owner_push_ready;
  logic owner_valid;
  owner_t owner;
  owner_t owner_next;
  logic owner_push;

  // Scrub
  logic scrub_held_q;
  logic [BUFFER_W-1:0] scrub_word_q;
  logic scrub_issue;
  logic scrub_ram_ready;
  logic scrub_read_valid;
  logic scrub_read_double;
  scrub_count_t scrub_read_count;
  logic [BUFFER_W-1:0] ram_read_addr;
  logic ram_write_enable;
  logic [BUFFER_W-1:0] ram_write_addr;
  logic [AXI_DATA_W-1:0] ram_write_data;
  logic init_q;
  logic [BUFFER_W-1:0] init_word_q;
  // Read corrections on the write-back and restore paths are left to the scrubber
  /* verilator lint_off UNUSEDSIGNAL */
  logic ram_single;
  logic scrub_read_single;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot allocation on the first beat of a push
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int slot = VICTIM_ENTRIES - 1; slot >= 0; slot--) begin
      if (!slot_used_q[slot]) begin
        free_found = 1'b1;
        free_slot  = VICTIM_W'(slot);
      end
    end
  end

  assign push_ready = !init_q && (push_open_q || free_found);
  assign push_slot  = push_open_q ? push_slot_q : free_slot;

  // Several copies of one SA can be held when it is restored and evicted again, and only
  // the newest one (current) may be restored
  always_comb begin
    match_pending = 1'b0;
    match_current = 1'b0;
    match_slot = '0;
    for (int slot = 0; slot < VICTIM_ENTRIES; slot++) begin
      if (slot_used_q[slot] && slot_sa_q[slot] == match_sa) begin
        match_pending = 1'b1;
        if (slot_current_q[slot]) begin
          match_current = 1'b1;
          match_slot = VICTIM_W'(slot);
        end
      end
    end
  end

  always_comb begin
    ahead_pending = 1'b0;
    for (int slot = 0; slot < VICTIM_ENTRIES; slot++) begin
      if (slot_used_q[slot] && slot_sa_q[slot] == ahead_sa) begin
        ahead_pending = 1'b1;
      end
    end
  end

  // Restore reads share the RAM read port with write-backs and never interrupt one
  assign restore_ready = (write_q != WRITE_VICTIM);
  assign restore_take = restore_read && restore_ready;
  assign restore_data = ram_read_data;
  assign restore_error = ram_double;

  assign empty = (slot_used_q == '0);

  assign ram_read_addr = restore_take ? {restore_slot, restore_beat} : {write_slot_q, read_beat_q};

  // Every word is written with zeros after reset, so the scrubber only reads coded words
  assign ram_write_enable = init_q || (push_valid && push_ready);
  assign ram_write_addr = init_q ? init_word_q : {push_slot, push_beat_q};
  assign ram_write_data = init_q ? '0 : push_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_word_q <= '0;
    end else if (init_q) begin
      init_word_q <= init_word_q + 1'b1;
      if (init_word_q == '1) begin
        init_q <= 1'b0;
      end
    end
  end

  arr_ecc_ram_1r1w #(
      .DATA_W(AXI_DATA_W),
      .DEPTH (BUFFER_WORDS)
  ) buffer_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (ram_write_enable),
      .write_addr         (ram_write_addr),
      .write_data         (ram_write_data),
      .read_enable        (ram_read || restore_take),
      .read_addr          (ram_read_addr),
      .read_data          (ram_read_data),
      .single_error       (ram_single),
      .double_error       (ram_double),
      .scrub_ready        (scrub_ram_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_word_q),
      .scrub_result_valid (scrub_read_valid),
      .scrub_result_single(scrub_read_single),
      .scrub_result_double(scrub_read_double),
      .scrub_result_count (scrub_read_count),
      .inject_valid       (inject_valid),
      .inject             (inject),
      .inject_applied     (inject_applied)
  );

  // Scrub reads take a cycle with the read port idle and no beat waiting on the RAM output.
  // A write-back beat and a restore beat are both held there, so neither may be running.
  assign scrub_issue = scrub_held_q && !init_q && scrub_ram_ready && (write_q != WRITE_VICTIM) &&
                       !restore_hold && !restore_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_held_q <= 1'b0;
      scrub_done   <= 1'b0;
    end else begin
      if (scrub_valid) begin
        scrub_held_q <= 1'b1;
      end else if (scrub_issue) begin
        scrub_held_q <= 1'b0;
      end
      scrub_done <= scrub_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid) begin
      scrub_word_q <= scrub_word;
    end
    if (scrub_issue) begin
      scrub_done_word <= scrub_word_q;
    end
    if (scrub_read_valid) begin
      scrub_count  <= scrub_read_count;
      scrub_double <= scrub_read_double;
    end
  end

  arr_fifo #(
      .T    (logic [VICTIM_W-1:0]),
      .DEPTH(VICTIM_ENTRIES)
  ) writeback_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid && push_ready && push_last && !push_drop),
      .in_ready (),
      .in_data  (push_slot),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_slot),
      .count    ()
  );

  // An open mark waits until every write-back of its own SA is acknowledged. A
  // write-back clears open and the two go out on different AXI IDs, so the mark must not
  // land first.
  always_comb begin
    mark_behind = 1'b0;
    for (int slot = 0; slot < VICTIM_ENTRIES; slot++) begin
      if (slot_used_q[slot] && slot_sa_q[slot] == eng_cmd_sa) begin
        mark_behind = 1'b1;
      end
    end
  end

  // Mark port
  assign mark_cmd_valid = eng_cmd_valid && eng_cmd_mark && !mark_behind && mark_owner_ready;
  assign mark_cmd = eng_cmd;
  assign mark_data_valid = eng_cmd_mark && eng_beat_valid;
  assign mark_data = eng_beat;
  assign mark_taken = mark_resp_valid && mark_resp_ready;
  assign mark_resp_ready = mark_owner_valid && !(wr_resp_valid && wr_resp_ready);

  arr_fifo #(
      .T    (logic [SA_IDX_W-1:0]),
      .DEPTH(MISS_ENTRIES)
  ) mark_owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mark_cmd_valid && mark_cmd_ready),
      .in_ready (mark_owner_ready),
      .in_data  (eng_cmd_sa),
      .out_valid(mark_owner_valid),
      .out_ready(mark_taken),
      .out_data (mark_owner_sa),
      .count    ()
  );

  // SA write port: engine writes go ahead of queued write-backs, one command and its
  // beats at a time
  assign engine_go = eng_cmd_valid && !eng_cmd_mark;
  assign eng_cmd_ready = eng_cmd_mark ? (mark_cmd_valid && mark_cmd_ready) :
                         ((write_q == WRITE_IDLE) && wr_cmd_ready && owner_push_ready);
  assign queue_pop = (write_q == WRITE_IDLE) && !engine_go && queue_valid && wr_cmd_ready &&
                     owner_push_ready && !restore_hold;
  assign owner_push = (engine_go && eng_cmd_ready) || queue_pop;
  assign owner_next = '{engine: engine_go, slot: queue_slot};

  always_comb begin
    wr_cmd_valid = 1'b0;
    wr_cmd = eng_cmd;
    if (write_q == WRITE_IDLE && owner_push_ready) begin
      if (engine_go) begin
        wr_cmd_valid = 1'b1;
      end else if (queue_valid && !restore_hold) begin
        wr_cmd_valid = 1'b1;
        wr_cmd = '{
            job: '0,
            slot: '0,
            sg_count: '0,
            addr: table_base + ADDR_W'({slot_sa_q[queue_slot], 9'h0}),
            offset: LEN_W'(SA_STATE_OFFSET),
            length: LEN_W'(SA_STATE_BYTES)
        };
      end
    end
  end

  assign ram_read = (write_q == WRITE_VICTIM) && !read_pending_q && (!beat_valid_q || wr_data_ready) &&
                    (read_beat_q != 3'(WRITEBACK_BEATS));
  assign eng_beat_ready = eng_cmd_mark ? mark_data_ready : ((write_q == WRITE_ENGINE) && wr_data_ready);

  always_comb begin
    if (write_q == WRITE_ENGINE) begin
      wr_data_valid = eng_beat_valid;
      wr_data = eng_beat;
    end else begin
      wr_data_valid = beat_valid_q;
      wr_data = '{data: ram_read_data, bytes: BEAT_COUNT_W'(32), last: beat_last_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= WRITE_IDLE;
      read_pending_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_last_q <= 1'b0;
      read_beat_q <= '0;
      write_slot_q <= '0;
    end else begin
      unique case (write_q)
        WRITE_IDLE: begin
          if (engine_go && eng_cmd_ready) begin
            write_q <= WRITE_ENGINE;
          end else if (queue_pop) begin
            write_q <= WRITE_VICTIM;
            write_slot_q <= queue_slot;
            read_beat_q <= '0;
          end
        end
        WRITE_ENGINE: begin
          if (eng_beat_valid && wr_data_ready && eng_beat.last) begin
            write_q <= WRITE_IDLE;
          end
        end
        default: begin
          // The RAM output holds until the next read, so a beat waits there for ready
          read_pending_q <= ram_read;
          if (ram_read) begin
            read_beat_q <= read_beat_q + 1'b1;
          end
          if (read_pending_q) begin
            beat_valid_q <= 1'b1;
            beat_last_q  <= (read_beat_q == 3'(WRITEBACK_BEATS));
          end else if (wr_data_ready) begin
            beat_valid_q <= 1'b0;
            if (beat_valid_q && beat_last_q) begin
              write_q <= WRITE_IDLE;
              beat_last_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  // Responses come back in command order
  arr_fifo #(
      .T    (owner_t),
      .DEPTH(16)
  ) owner_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (owner_push),
      .in_ready (owner_push_ready),
      .in_data  (owner_next),
      .out_valid(owner_valid),
      .out_ready(wr_resp_valid && wr_resp_ready),
      .out_data (owner),
      .count    ()
  );

  assign wr_resp_ready = owner_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
      slot_error_q <= '0;
      slot_current_q <= '0;
      push_open_q <= 1'b0;
      push_beat_q <= '0;
      eng_resp_valid <= 1'b0;
      mark_done_valid <= 1'b0;
      wb_done_valid <= 1'b0;
    end else begin
      eng_resp_valid  <= wr_resp_valid && wr_resp_ready && owner.engine;
      mark_done_valid <= mark_taken;
      wb_done_valid   <= (wr_resp_valid && wr_resp_ready && !owner.engine) || mark_taken;
      if (push_valid && push_ready) begin
        push_open_q <= !push_last;
        push_beat_q <= push_last ? '0 : push_beat_q + 1'b1;
        if (!push_open_q) begin
          for (int slot = 0; slot < VICTIM_ENTRIES; slot++) begin
            if (slot_sa_q[slot] == push_sa) begin
              slot_current_q[slot] <= 1'b0;
            end
          end
          slot_used_q[free_slot]    <= 1'b1;
          slot_error_q[free_slot]   <= 1'b0;
          slot_current_q[free_slot] <= 1'b1;
        end
        if (push_last && push_drop) begin
          slot_used_q[push_slot] <= 1'b0;
          slot_current_q[push_slot] <= 1'b0;
        end
      end
      if (restore_take) begin
        slot_current_q[restore_slot] <= 1'b0;
      end
      if (read_pending_q && ram_double) begin
        slot_error_q[write_slot_q] <= 1'b1;
      end
      if (wr_resp_valid && wr_resp_ready && !owner.engine) begin
        slot_used_q[owner.slot] <= 1'b0;
        slot_current_q[owner.slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_ready && !push_open_q) begin
      slot_sa_q[free_slot] <= push_sa;
      push_slot_q <= free_slot;
    end
    if (wr_resp_valid && wr_resp_ready) begin
      eng_resp_error <= wr_resp.error;
      wb_done_sa <= slot_sa_q[owner.slot];
      wb_done_error <= wr_resp.error || slot_error_q[owner.slot];
      wb_ecc_error <= !wr_resp.error && slot_error_q[owner.slot];
    end else if (mark_taken) begin
      wb_done_sa <= mark_owner_sa;
      wb_done_error <= mark_resp.error;
      wb_ecc_error <= 1'b0;
    end
  end

endmodule
