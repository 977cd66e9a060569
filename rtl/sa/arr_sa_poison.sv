// Poison bitmap, one bit per table SA, 64 SAs per SECDED word
//
// The lookup reads one word per request. Updates from the engine queue here and each takes
// the read port for one cycle, merges its bit a cycle later and writes the word in the
// third, and the next update reads only after that write. A word that cannot be decoded has lost its bits, so we read it as all poisoned and
// write it back that way, both when an update merges into it and when the scrubber finds it.
module arr_sa_poison
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 read_enable,
    input  logic        [POISON_WORD_ADDR_W-1:0] read_addr,
    input  logic        [POISON_WORD_ADDR_W-1:0] view_addr,
    output logic        [     POISON_WORD_W-1:0] view_word,
    output logic                                 view_double,
    input  logic                                 update_valid,
    output logic                                 update_ready,
    input  logic        [          SA_IDX_W-1:0] update_index,
    input  logic                                 update_value,
    output logic                                 steal,
    output logic                                 init,
    output logic                                 busy,
    output logic                                 scrub_ready,
    input  logic                                 scrub_valid,
    input  logic        [POISON_WORD_ADDR_W-1:0] scrub_addr,
    output logic                                 scrub_result_valid,
    output logic                                 scrub_result_single,
    output logic                                 scrub_result_double,
    input  logic                                 inject_valid,
    input  ecc_inject_t                          inject,
    output logic                                 inject_applied
);

  // FIFO occupancy is not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  typedef struct packed {
    logic [SA_IDX_W-1:0] index;
    logic                value;
  } poison_update_t;

  logic queued_valid;
  poison_update_t queued;
  logic queued_pop;

  logic steal_q;
  logic merge_q;
  logic write_q;
  logic written_q;
  logic init_q;
  logic [POISON_WORD_ADDR_W-1:0] init_word_q;
  logic [POISON_WORD_ADDR_W-1:0] queued_word;

  logic ram_read_enable;
  logic [POISON_WORD_ADDR_W-1:0] ram_read_addr;
  logic ram_write_enable;
  logic [POISON_WORD_ADDR_W-1:0] ram_write_addr;
  logic [POISON_WORD_W-1:0] ram_write_data;
  logic [POISON_WORD_W-1:0] read_word;
  logic read_double;

  logic [POISON_WORD_W-1:0] merge_word;
  logic [POISON_WORD_ADDR_W-1:0] write_addr_q;
  logic [POISON_WORD_W-1:0] write_word_q;

  logic scrub_read_q;
  logic [POISON_WORD_ADDR_W-1:0] scrub_addr_q;
  logic ram_scrub_double;
  logic lost_valid_q;
  logic [POISON_WORD_ADDR_W-1:0] lost_addr_q;
  logic lost_write;

  arr_fifo #(
      .T    (poison_update_t),
      .DEPTH(4)
  ) update_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (update_valid),
      .in_ready (update_ready),
      .in_data  ('{index: update_index, value: update_value}),
      .out_valid(queued_valid),
      .out_ready(queued_pop),
      .out_data (queued),
      .count    ()
  );

  assign queued_word = queued.index[SA_IDX_W-1:SA_IDX_W-POISON_WORD_ADDR_W];
  assign queued_pop  = merge_q;

  // Read in one cycle, merge and write in the next two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steal_q   <= 1'b0;
      merge_q   <= 1'b0;
      write_q   <= 1'b0;
      written_q <= 1'b0;
    end else begin
      steal_q   <= queued_valid && !steal_q && !merge_q && !init_q;
      merge_q   <= steal_q;
      write_q   <= merge_q;
      written_q <= write_q;
    end
  end

  // The bitmap comes up with random contents and is cleared word by word after reset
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

  always_comb begin
    merge_word = read_double ? '1 : read_word;
    merge_word[queued.index[SA_IDX_W-POISON_WORD_ADDR_W-1:0]] = queued.value;
  end

  always_ff @(posedge clk) begin
    if (merge_q) begin
      write_addr_q <= queued_word;
      write_word_q <= merge_word;
    end
  end

  // A lost word is rewritten all poisoned in a cycle with no update write. An update that
  // writes the word first has merged into all ones already, so the rewrite is dropped.
  assign lost_write = lost_valid_q && !write_q && !init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_valid_q <= 1'b0;
    end else if (scrub_read_q && ram_scrub_double) begin
      lost_valid_q <= 1'b1;
    end else if (lost_write || (write_q && write_addr_q == lost_addr_q)) begin
      lost_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid) begin
      scrub_addr_q <= scrub_addr;
    end
    if (scrub_read_q && ram_scrub_double) begin
      lost_addr_q <= scrub_addr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_q <= 1'b0;
    end else begin
      scrub_read_q <= scrub_valid;
    end
  end

  // RAM ports
  assign ram_read_enable = read_enable || steal_q;
  assign ram_read_addr = steal_q ? queued_word : read_addr;
  assign ram_write_enable = write_q || init_q || lost_write;
  assign ram_write_addr = init_q ? init_word_q : (write_q ? write_addr_q : lost_addr_q);
  assign ram_write_data = init_q ? '0 : (write_q ? write_word_q : '1);

  arr_ecc_ram_1r1w #(
      .DATA_W (POISON_WORD_W),
      .DEPTH  (POISON_WORDS),
      .CHUNK_W(POISON_WORD_W)
  ) poison_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (ram_write_enable),
      .write_addr         (ram_write_addr),
      .write_data         (ram_write_data),
      .read_enable        (ram_read_enable),
      .read_addr          (ram_read_addr),
      .read_data          (read_word),
      .single_error       (),
      .double_error       (read_double),
      .scrub_ready        (scrub_ready),
      .scrub_valid        (scrub_valid),
      .scrub_addr         (scrub_addr),
      .scrub_result_valid (),
      .scrub_result_single(scrub_result_single),
      .scrub_result_double(ram_scrub_double),
      .scrub_result_count (),
      .inject_valid       (inject_valid),
      .inject             (inject),
      .inject_applied     (inject_applied)
  );

  assign scrub_result_valid  = scrub_read_q;
  assign scrub_result_double = ram_scrub_double;

  // The lookup's view folds in the update written in its read cycle, which the read missed
  always_comb begin
    view_word   = read_word;
    view_double = read_double;
    if (written_q && write_addr_q == view_addr) begin
      view_word   = write_word_q;
      view_double = 1'b0;
    end
  end

  assign steal = steal_q;
  assign init  = init_q;
  assign busy  = queued_valid || steal_q || merge_q || write_q;

endmodule
