// Command walker of one stream direction. A fetch stage reads the SG lists of the next
// commands into four tables while the walk stage turns the current command into AXI
// bursts split at 4 KB and 16 beats, skipping `offset` bytes of the logical buffer.
// After an error (bus error, SG underrun or a bad SG list) the rest of the command
// leaves as phantom bursts that only carry a byte count.
module arr_dma_burst_gen
  import arr_pkg::*;
  import arr_dma_pkg::*;
#(
    parameter bit SG_EN = 1'b1,
    parameter bit WRITE = 1'b0
) (
    input logic clk,
    // Bound checkers read rst_n in their disable and reset checks, a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  dma_cmd_t cmd,

    // SG list fetch and its R beats
    output logic                        sg_fetch_valid,
    input  logic                        sg_fetch_ready,
    output dma_burst_t                  sg_fetch,
    input  logic                        sg_beat_valid,
    input  logic       [AXI_DATA_W-1:0] sg_beat_data,
    input  logic                        sg_beat_error,

    input logic             abort_valid,
    input logic [SEQ_W-1:0] abort_seq,

    output logic       out_valid,
    input  logic       out_ready,
    output dma_burst_t out,

    // SG list that is malformed or too short for its command
    output logic     list_error_valid,
    output dma_err_t list_error
);

  localparam int unsigned TABLES = 4;
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned HALF_ENTRIES = SG_MAX / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(TABLES * HALF_ENTRIES);
  localparam int unsigned SG_INDEX_W = 6;
  localparam int unsigned SG_BEAT_W = 4;

  typedef enum logic [1:0] {
    KIND_FLAT,
    KIND_SG,
    KIND_BAD
  } cmd_kind_e;

  typedef struct packed {
    dma_cmd_t  cmd;
    cmd_kind_e kind;
  } handoff_t;

  // Largest burst from addr within the beat, 16-beat and 4 KB limits
  function automatic logic [LEN_W-1:0] burst_size(logic [11:0] addr, logic [LEN_W-1:0] left);
    logic [12:0] room;
    if (addr[11:5] >= 7'd113) begin
      room = 13'(PAGE_BYTES) - {1'b0, addr};
    end else begin
      room = 13'(BURST_MAX_BYTES) - {8'd0, addr[BEAT_LANE_W-1:0]};
    end
    return (left < LEN_W'(room)) ? left : LEN_W'(room);
  endfunction

  function automatic logic [BURST_BEAT_W-1:0] beats_m1(logic [BEAT_LANE_W-1:0] lane,
                                                       logic [LEN_W-1:0] bytes);
    logic [LEN_W-1:0] lane_end;
    lane_end = LEN_W'(lane) + bytes - 1'b1;
    return BURST_BEAT_W'(lane_end >> BEAT_LANE_W);
  endfunction

  // Fetch stage
  logic fetching;
  logic [ADDR_W-1:0] fetch_addr;
  logic [LEN_W-1:0] fetch_left;
  logic [LEN_W-1:0] fetch_bytes;
  logic fetch_last;
  logic [TABLE_W-1:0] alloc_index;
  logic [TABLE_W:0] tables_busy;
  logic [TABLE_W-1:0] fetch_index;
  logic handoff_push;
  logic handoff_push_ready;
  handoff_t handoff_in;
  logic sg_command;
  logic bad_command;

  // An SG list must be 16-byte aligned and hold at most 16 entries. Any other list fails
  // its command with error, the same way as an underrun.
  assign sg_command = (cmd.sg_count != '0) && (cmd.length != '0);
  assign bad_command = sg_command && (!SG_EN || cmd.sg_count > SG_COUNT_W'(SG_MAX)
      || cmd.addr[3:0] != 4'd0);

  assign fetch_index = alloc_index - 1'b1;
  assign fetch_bytes = burst_size(fetch_addr[11:0], fetch_left);
  assign fetch_last = (fetch_bytes == fetch_left);
  assign sg_fetch_valid = fetching;

  always_comb begin
    sg_fetch = '0;
    sg_fetch.addr = fetch_addr;
    sg_fetch.bytes = BURST_BYTES_W'(fetch_bytes);
    sg_fetch.beats_m1 = beats_m1(fetch_addr[BEAT_LANE_W-1:0], fetch_bytes);
  end

  // A command with an SG list waits for a free table
  assign cmd_ready = !fetching && handoff_push_ready
      && (!sg_command || bad_command || tables_busy != (TABLE_W + 1)'(TABLES));
  assign handoff_push = cmd_valid && cmd_ready;
  assign handoff_in.cmd = cmd;
  assign handoff_in.kind = bad_command ? KIND_BAD : (sg_command ? KIND_SG : KIND_FLAT);

  // Per-table fill state
  logic [TABLE_W-1:0] fill_index;
  logic [SG_BEAT_W-1:0] fill_received;
  logic [SG_INDEX_W-1:0] fill_write_index;
  logic [TABLES-1:0][SG_BEAT_W-1:0] table_expected;
  logic [TABLES-1:0] table_requested;
  logic [TABLES-1:0] table_upper_half;
  logic [TABLES-1:0] table_filled;
  logic [TABLES-1:0] table_error;
  logic fill_done;
  logic table_release;
  logic [TABLE_W-1:0] walk_index;

  assign fill_write_index = SG_INDEX_W'({fill_received, 1'b0})
      - SG_INDEX_W'(table_upper_half[fill_index]);
  assign fill_done = sg_beat_valid && table_requested[fill_index]
      && (fill_received + 1'b1 == table_expected[fill_index]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetching <= 1'b0;
      fetch_addr <= '0;
      fetch_left <= '0;
      alloc_index <= '0;
      tables_busy <= '0;
      table_expected <= '0;
      table_requested <= '0;
      table_upper_half <= '0;
      table_filled <= '0;
      table_error <= '0;
      fill_index <= '0;
      fill_received <= '0;
    end else begin
      // Start a list fetch
      if (handoff_push && sg_command && !bad_command) begin
        fetching <= 1'b1;
        fetch_addr <= cmd.addr;
        fetch_left <= LEN_W'({cmd.sg_count, 4'd0});
        alloc_index <= alloc_index + 1'b1;
        table_expected[alloc_index] <= '0;
        table_requested[alloc_index] <= 1'b0;
        table_filled[alloc_index] <= 1'b0;
        table_error[alloc_index] <= 1'b0;
        table_upper_half[alloc_index] <= cmd.addr[4];
      end

      if (fetching && sg_fetch_ready) begin
        fetch_addr <= fetch_addr + ADDR_W'(fetch_bytes);
        fetch_left <= fetch_left - fetch_bytes;
        table_expected[fetch_index] <= table_expected[fetch_index] + SG_BEAT_W'(beats_m1(
            fetch_addr[BEAT_LANE_W-1:0], fetch_bytes
        )) + 1'b1;
        if (fetch_last) begin
          fetching <= 1'b0;
          table_requested[fetch_index] <= 1'b1;
        end
      end

      // Fill the oldest requested table
      if (sg_beat_valid) begin
        table_error[fill_index] <= table_error[fill_index] || sg_beat_error;
        if (fill_done) begin
          table_filled[fill_index] <= 1'b1;
          fill_index <= fill_index + 1'b1;
          fill_received <= '0;
        end else begin
          fill_received <= fill_received + 1'b1;
        end
      end

      if ((handoff_push && sg_command && !bad_command) != table_release) begin
        tables_busy <= table_release ? tables_busy - 1'b1 : tables_busy + 1'b1;
      end
      if (table_release) begin
        table_filled[walk_index] <= 1'b0;
      end
    end
  end

  // SG tables in two banks, even and odd entries, so both entries of a beat are written
  // in one cycle. A list in the upper half of a beat leaves the first beat with one entry.
  typedef struct packed {
    logic [31:0]       length;
    logic [ADDR_W-1:0] addr;
  } table_entry_t;

  logic [1:0] bank_write;
  logic [1:0][BANK_ADDR_W-1:0] bank_write_addr;
  table_entry_t [1:0] bank_write_data;
  logic bank_read;
  logic [BANK_ADDR_W-1:0] bank_read_addr;
  table_entry_t [1:0] bank_read_data;
  logic [SG_INDEX_W-1:0] half_index[2];
  sg_entry_t [1:0] beat_entries;
  logic [31:0] unused_entry_reserved;

  assign beat_entries = sg_beat_data;
  assign unused_entry_reserved = beat_entries[0].reserved_12 ^ beat_entries[1].reserved_12;

  always_comb begin
    bank_write = '0;
    bank_write_addr = '0;
    bank_write_data = '0;
    for (int half = 0; half < 2; half++) begin
      half_index[half] = fill_write_index + SG_INDEX_W'(half);
      if (sg_beat_valid && half_index[half] < SG_INDEX_W'(SG_MAX)) begin
        bank_write[half_index[half][0]] = 1'b1;
        bank_write_addr[half_index[half][0]] = {fill_index, half_index[half][3:1]};
        bank_write_data[half_index[half][0]].addr = beat_entries[half].addr;
        bank_write_data[half_index[half][0]].length = beat_entries[half].length;
      end
    end
  end

  // A stream without SG lists refuses every SG command, so it gets no tables
  if (SG_EN) begin : gen_tables
    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      arr_ram_1r1w #(
          .WIDTH($bits(table_entry_t)),
          .DEPTH(TABLES * HALF_ENTRIES)
      ) table_bank (
          .clk         (clk),
          .write_enable(bank_write[bank]),
          .write_addr  (bank_write_addr[bank]),
          .write_data  (bank_write_data[bank]),
          .read_enable (bank_read),
          .read_addr   (bank_read_addr),
          .read_data   (bank_read_data[bank])
      );
    end
  end else begin : gen_no_tables
    logic unused_table_ports;

    assign unused_table_ports = ^{bank_write, bank_write_addr, bank_write_data, bank_read,
                                  bank_read_addr};
    assign bank_read_data = '0;
  end

  // Commands between the stages
  logic handoff_valid;
  logic handoff_pop;
  handoff_t handoff;

  // Tables are walked in the order they were filled, so no table index travels along
  /* verilator lint_off PINCONNECTEMPTY */
  arr_fifo #(
      .T    (handoff_t),
      .DEPTH(2)
  ) handoff_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (handoff_push),
      .in_ready (handoff_push_ready),
      .in_data  (handoff_in),
      .out_valid(handoff_valid),
      .out_ready(handoff_pop),
      .out_data (handoff),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Walk stage
  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SG_WAIT,
    WALK_SG_READ,
    WALK_SG_NEXT,
    WALK_DATA,
    WALK_PHANTOM,
    WALK_EMPTY
  } walk_state_e;

  walk_state_e state;
  logic [ADDR_W-1:0] addr;
  logic [LEN_W-1:0] remaining;
  logic [LEN_W-1:0] segment_remaining;
  logic [LEN_W-1:0] skip;
  logic [SG_COUNT_W-1:0] sg_count;
  logic [SG_COUNT_W-1:0] entry_index;
  logic [SEQ_W-1:0] seq;
  logic [JOB_W-1:0] job;
  logic [DMA_CONTEXT_W-1:0] slot;
  logic uses_table;
  logic aborted;
  logic [ADDR_W-1:0] list_addr;
  logic [LEN_W-1:0] burst_bytes;
  logic [LEN_W-1:0] phantom_bytes;
  logic burst_ends_segment;
  logic burst_ends_command;
  logic command_done;

  assign burst_bytes = burst_size(addr[11:0], segment_remaining);
  assign phantom_bytes = (remaining < LEN_W'(BURST_MAX_BYTES)) ? remaining
                                                               : LEN_W'(BURST_MAX_BYTES);
  assign burst_ends_segment = (burst_bytes == segment_remaining);
  assign burst_ends_command = (burst_bytes == remaining);
  assign handoff_pop = handoff_valid && state == WALK_IDLE;

  always_comb begin
    out = '0;
    out.seq = seq;
    out.job = job;
    out.slot = slot;
    out_valid = 1'b0;
    unique case (state)
      WALK_DATA: begin
        out_valid = !aborted;
        out.addr = addr;
        out.bytes = BURST_BYTES_W'(burst_bytes);
        out.beats_m1 = beats_m1(addr[BEAT_LANE_W-1:0], burst_bytes);
        out.cmd_last = burst_ends_command;
      end
      WALK_PHANTOM: begin
        out_valid = 1'b1;
        out.phantom = 1'b1;
        out.error = 1'b1;
        out.bytes = BURST_BYTES_W'(phantom_bytes);
        out.beats_m1 = BURST_BEAT_W'((phantom_bytes - 1'b1) >> BEAT_LANE_W);
        out.cmd_last = (phantom_bytes == remaining);
      end
      WALK_EMPTY: begin
        out_valid = 1'b1;
        out.phantom = 1'b1;
        out.cmd_last = 1'b1;
      end
      default: ;
    endcase
  end

  // Current SG entry, read one cycle ahead
  table_entry_t entry;
  logic entry_skipped;
  logic [31:0] entry_left;

  assign bank_read = (state == WALK_SG_READ);
  assign bank_read_addr = {walk_index, entry_index[3:1]};
  assign entry = bank_read_data[entry_index[0]];
  assign entry_skipped = (32'(skip) >= entry.length);
  assign entry_left = entry.length - 32'(skip);

  assign command_done = out_valid && out_ready && out.cmd_last;
  assign table_release = command_done && uses_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
      addr <= '0;
      remaining <= '0;
      segment_remaining <= '0;
      skip <= '0;
      sg_count <= '0;
      entry_index <= '0;
      seq <= '0;
      job <= '0;
      slot <= '0;
      uses_table <= 1'b0;
      aborted <= 1'b0;
      walk_index <= '0;
      list_addr <= '0;
      list_error_valid <= 1'b0;
      list_error <= '0;
    end else begin
      if (table_release) begin
        walk_index <= walk_index + 1'b1;
      end
      list_error_valid <= 1'b0;

      unique case (state)
        WALK_IDLE: begin
          aborted <= 1'b0;
          if (handoff_valid) begin
            job <= handoff.cmd.job;
            slot <= handoff.cmd.slot;
            remaining <= handoff.cmd.length;
            segment_remaining <= handoff.cmd.length;
            skip <= handoff.cmd.offset;
            sg_count <= handoff.cmd.sg_count;
            entry_index <= '0;
            addr <= handoff.cmd.addr + ADDR_W'(handoff.cmd.offset);
            uses_table <= (handoff.kind == KIND_SG);
            list_addr <= handoff.cmd.addr;
            if (handoff.cmd.length == '0) begin
              state <= WRITE ? WALK_EMPTY : WALK_IDLE;
            end else begin
              seq <= seq + 1'b1;
              unique case (handoff.kind)
                KIND_FLAT: state <= WALK_DATA;
                KIND_SG:   state <= WALK_SG_WAIT;
                default: begin
                  state <= WALK_PHANTOM;
                  list_error_valid <= 1'b1;
                  list_error.job <= handoff.cmd.job;
                  list_error.addr <= handoff.cmd.addr;
                end
              endcase
            end
          end
        end

        WALK_SG_WAIT: begin
          if (table_filled[walk_index]) begin
            state <= table_error[walk_index] ? WALK_PHANTOM : WALK_SG_READ;
          end
        end

        WALK_SG_READ: begin
          state <= (aborted || entry_index == sg_count) ? WALK_PHANTOM : WALK_SG_NEXT;
          if (!aborted && entry_index == sg_count) begin
            list_error_valid <= 1'b1;
            list_error.job   <= job;
            list_error.addr  <= list_addr;
          end
        end

        WALK_SG_NEXT: begin
          if (aborted) begin
            state <= WALK_PHANTOM;
          end else begin
            entry_index <= entry_index + 1'b1;
            if (entry_skipped) begin
              skip  <= skip - LEN_W'(entry.length);
              state <= WALK_SG_READ;
            end else begin
              skip <= '0;
              addr <= entry.addr + ADDR_W'(skip);
              segment_remaining <= (entry_left < 32'(remaining)) ? LEN_W'(entry_left) : remaining;
              state <= WALK_DATA;
            end
          end
        end

        WALK_DATA: begin
          if (aborted) begin
            state <= WALK_PHANTOM;
          end else if (out_ready) begin
            addr <= addr + ADDR_W'(burst_bytes);
            segment_remaining <= segment_remaining - burst_bytes;
            remaining <= remaining - burst_bytes;
            if (burst_ends_command) begin
              state <= WALK_IDLE;
            end else if (burst_ends_segment) begin
              state <= WALK_SG_READ;
            end
          end
        end

        WALK_PHANTOM: begin
          if (out_ready) begin
            remaining <= remaining - phantom_bytes;
            if (phantom_bytes == remaining) begin
              state <= WALK_IDLE;
            end
          end
        end

        WALK_EMPTY: begin
          if (out_ready) begin
            state <= WALK_IDLE;
          end
        end

        default: state <= WALK_IDLE;
      endcase

      // A bus error on an earlier burst of this command stops the walk
      if (abort_valid && abort_seq == seq && state inside {WALK_SG_READ, WALK_SG_NEXT, WALK_DATA}) begin
        aborted <= 1'b1;
      end
    end
  end

endmodule
