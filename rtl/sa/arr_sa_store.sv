// SA entry storage: parameters, state, keys, HMAC states and replay windows behind the ESP ports
//
// Every ESP port runs the same three-stage pipe (input register, RAM read, SECDED decode
// into the output register), so reads never stall and a state read issued after a
// state write sees the new value. The engine uses the state read port in cycles the ESP
// leaves free and the write ports when the ESP is not writing.
module arr_sa_store
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               esp_sa_state_rd_valid,
    input  logic           [   SA_ENTRY_W-1:0]                 esp_sa_state_rd_entry,
    output logic                                               sa_esp_state_rd_valid,
    output sa_params_t                                         sa_esp_params,
    output sa_state_t                                          sa_esp_state,
    input  logic                                               esp_sa_state_wr_valid,
    input  logic           [   SA_ENTRY_W-1:0]                 esp_sa_state_wr_entry,
    input  sa_state_t                                          esp_sa_state_wr,
    output sa_window_t                                         sa_esp_window,
    input  logic                                               esp_sa_window_wr_valid,
    input  sa_window_t                                         esp_sa_window_wr,
    input  logic           [    NUM_LANES-1:0]                 esp_sa_key_rd_valid,
    input  logic           [    NUM_LANES-1:0][SA_ENTRY_W-1:0] esp_sa_key_rd_entry,
    output logic           [    NUM_LANES-1:0]                 sa_esp_key_valid,
    output sa_keys_t       [    NUM_LANES-1:0]                 sa_esp_keys,
    input  logic                                               esp_sa_auth_rd_valid,
    input  logic           [   SA_ENTRY_W-1:0]                 esp_sa_auth_rd_entry,
    output logic                                               sa_esp_auth_valid,
    output sa_auth_t                                           sa_esp_auth,
    output logic                                               sa_esp_auth_error,
    output logic           [    NUM_LANES-1:0]                 sa_esp_key_error,
    input  logic                                               install_valid,
    output logic                                               install_ready,
    input  logic           [   SA_ENTRY_W-1:0]                 install_entry,
    input  sa_params_t                                         install_params,
    input  sa_state_word_t                                     install_word,
    input  sa_keys_t                                           install_keys,
    input  sa_auth_t                                           install_auth,
    input  logic                                               install_state_only,
    input  logic                                               state_read_valid,
    output logic                                               state_read_ready,
    input  logic           [   SA_ENTRY_W-1:0]                 state_read_entry,
    output logic                                               state_result_valid,
    output sa_state_word_t                                     state_result,
    output logic                                               state_result_error,
    input  logic                                               window_write_valid,
    output logic                                               window_write_ready,
    input  logic           [WINDOW_ADDR_W-1:0]                 window_write_addr,
    input  logic           [   AXI_DATA_W-1:0]                 window_write_data,
    input  logic                                               window_read_valid,
    output logic                                               window_read_ready,
    input  logic           [WINDOW_ADDR_W-1:0]                 window_read_addr,
    output logic                                               window_result_valid,
    output logic           [   AXI_DATA_W-1:0]                 window_result,
    output logic                                               window_result_error,
    output logic                                               store_error_valid,
    output logic           [   SA_ENTRY_W-1:0]                 store_error_entry,
    output logic                                               sa_esp_state_error,
    input  logic                                               scrub_enable,
    output logic                                               scrub_ready,
    input  logic                                               scrub_valid,
    input  logic           [   SA_ENTRY_W-1:0]                 scrub_entry,
    output logic                                               scrub_result_valid,
    output scrub_result_t                                      scrub_result,
    input  logic                                               inject_valid,
    input  ecc_memory_e                                        inject_memory,
    input  ecc_inject_t                                        inject,
    output logic                                               inject_applied
);

  localparam int unsigned WORD_W = $bits(sa_state_word_t);
  localparam int unsigned PARAMS_W = $bits(sa_params_t);
  localparam int unsigned KEYS_W = $bits(sa_keys_t);
  localparam int unsigned AUTH_W = $bits(sa_auth_t);

  // Input stage
  logic rd_valid_s1;
  logic [SA_ENTRY_W-1:0] rd_entry_s1;
  logic wr_valid_s1;
  logic [SA_ENTRY_W-1:0] wr_entry_s1;
  logic [SA_ENTRY_W-1:0] engine_read_entry_q;
  logic engine_read_stale_q;
  logic entry_install;
  logic state_install;
  sa_state_t wr_state_s1;
  logic window_wr_valid_s1;
  sa_window_t window_wr_s1;
  logic [NUM_LANES-1:0] key_valid_s1;
  logic [NUM_LANES-1:0][SA_ENTRY_W-1:0] key_entry_s1;
  logic auth_valid_s1;
  logic [SA_ENTRY_W-1:0] auth_entry_s1;
  logic install_s1;
  logic [SA_ENTRY_W-1:0] install_entry_s1;
  sa_params_t install_params_s1;
  logic [SA_IDX_W-1:0] install_index_s1;
  sa_keys_t install_keys_s1;
  sa_auth_t install_auth_s1;

  // RAM stage
  logic rd_valid_s2;
  logic [SA_ENTRY_W-1:0] rd_entry_s2;
  logic engine_read_s2;
  logic [NUM_LANES-1:0] key_valid_s2;
  logic [NUM_LANES-1:0][SA_ENTRY_W-1:0] key_entry_s2;
  logic auth_valid_s2;
  logic [SA_ENTRY_W-1:0] auth_entry_s2;
  logic window_read_s2;
  logic [1:0] window_bank_s2;

  logic state_read_enable;
  logic [SA_ENTRY_W-1:0] state_read_addr;
  logic state_write_enable;
  logic [SA_ENTRY_W-1:0] state_write_addr;
  sa_state_word_t state_write_data;
  sa_state_word_t state_read_word;
  logic state_double;
  sa_params_t params_read;
  logic params_double;
  logic [SA_IDX_W-1:0] index_read;
  logic index_double;
  logic [NUM_LANES-1:0][KEYS_W-1:0] keys_read;
  logic [NUM_LANES-1:0] keys_double;
  sa_auth_t auth_read;
  logic auth_double;
  logic [WINDOW_BEATS-1:0] window_double;

  // Single-bit errors are corrected on the way out; counting them is left to the scrubber
  /* verilator lint_off UNUSEDSIGNAL */
  logic state_single;
  logic params_single;
  logic index_single;
  logic [NUM_LANES-1:0] keys_single;
  logic auth_single;
  logic [WINDOW_BEATS-1:0] window_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WINDOW_BEATS-1:0][AXI_DATA_W-1:0] window_read;

  // Scrub and injection
  logic scrub_held_q;
  logic [SA_ENTRY_W-1:0] scrub_entry_q;
  logic [SA_ENTRY_W-1:0] scrub_issued_entry_q;
  logic scrub_issue;
  logic scrub_ports_free;
  logic scrub_double_q;
  logic state_scrub_ready;
  logic params_scrub_ready;
  logic [NUM_LANES-1:0] keys_scrub_ready;
  logic auth_scrub_ready;
  logic auth_scrub_double;
  logic state_scrub_valid;
  logic state_scrub_double;
  logic params_scrub_double;
  logic [NUM_LANES-1:0] keys_scrub_double;
  scrub_count_t state_scrub_count;
  scrub_count_t params_scrub_count;
  scrub_count_t [NUM_LANES-1:0] keys_scrub_count;
  scrub_count_t auth_scrub_count;
  scrub_count_t [WINDOW_BEATS-1:0] window_scrub_count;
  scrub_count_t scrub_count;
  // Every RAM is issued with the state RAM, so its valid stands for all of them, and the
  // counts stand for the single-error flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic params_scrub_valid;
  logic [NUM_LANES-1:0] keys_scrub_valid;
  logic auth_scrub_valid;
  logic auth_scrub_single;
  logic state_scrub_single;
  logic params_scrub_single;
  logic [NUM_LANES-1:0] keys_scrub_single;
  logic [WINDOW_BEATS-1:0] window_scrub_single;
  /* verilator lint_on UNUSEDSIGNAL */
  logic state_inject_applied;
  logic params_inject_applied;
  logic [NUM_LANES-1:0] keys_inject_applied;
  logic auth_inject_applied;
  logic [WINDOW_BEATS-1:0] window_scrub_ready;
  logic [WINDOW_BEATS-1:0] window_scrub_double;
  logic [WINDOW_BEATS-1:0] window_inject_applied;
  logic window_init_q;
  logic [SA_ENTRY_W-1:0] window_init_entry_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WINDOW_BEATS-1:0] window_scrub_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign state_read_ready = !rd_valid_s1;
  assign install_ready = !wr_valid_s1;
  assign window_write_ready = !window_wr_valid_s1 && !window_init_q;
  assign window_read_ready = !rd_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      wr_valid_s1 <= 1'b0;
      window_wr_valid_s1 <= 1'b0;
      key_valid_s1 <= '0;
      auth_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      engine_read_s2 <= 1'b0;
      key_valid_s2 <= '0;
      auth_valid_s2 <= 1'b0;
      window_read_s2 <= 1'b0;
    end else begin
      rd_valid_s1 <= esp_sa_state_rd_valid;
      wr_valid_s1 <= esp_sa_state_wr_valid;
      window_wr_valid_s1 <= esp_sa_state_wr_valid && esp_sa_window_wr_valid;
      key_valid_s1 <= esp_sa_key_rd_valid;
      auth_valid_s1 <= esp_sa_auth_rd_valid;
      rd_valid_s2 <= rd_valid_s1;
      engine_read_s2 <= state_read_valid && state_read_ready;
      key_valid_s2 <= key_valid_s1;
      auth_valid_s2 <= auth_valid_s1;
      window_read_s2 <= window_read_valid && window_read_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (esp_sa_state_rd_valid) begin
      rd_entry_s1 <= esp_sa_state_rd_entry;
    end
    if (esp_sa_state_wr_valid) begin
      wr_entry_s1 <= esp_sa_state_wr_entry;
      wr_state_s1 <= esp_sa_state_wr;
    end
    if (esp_sa_state_wr_valid && esp_sa_window_wr_valid) begin
      window_wr_s1 <= esp_sa_window_wr;
    end
    if (window_read_valid && window_read_ready) begin
      window_bank_s2 <= window_read_addr[1:0];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (esp_sa_key_rd_valid[lane]) begin
        key_entry_s1[lane] <= esp_sa_key_rd_entry[lane];
      end
      if (key_valid_s1[lane]) begin
        key_entry_s2[lane] <= key_entry_s1[lane];
      end
    end
    if (rd_valid_s1) begin
      rd_entry_s2 <= rd_entry_s1;
    end
    if (esp_sa_auth_rd_valid) begin
      auth_entry_s1 <= esp_sa_auth_rd_entry;
    end
    if (auth_valid_s1) begin
      auth_entry_s2 <= auth_entry_s1;
    end
  end

  // A state-only install rewrites the state word the engine read last, so it is dropped
  // when the ESP has written that word since the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_read_stale_q <= 1'b0;
    end else if (state_read_valid && state_read_ready) begin
      engine_read_stale_q <= wr_valid_s1 && (wr_entry_s1 == state_read_entry);
    end else if (wr_valid_s1 && (wr_entry_s1 == engine_read_entry_q)) begin
      engine_read_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_read_valid && state_read_ready) begin
      engine_read_entry_q <= state_read_entry;
    end
  end

  assign entry_install = install_valid && install_ready && !install_state_only;
  assign state_install = install_valid && !(install_state_only && engine_read_stale_q);

  // Entry installs reach the parameter, index, key and HMAC state RAMs one cycle after the
  // engine hands them over, which keeps the sequencer off their write ports. The ESP can
  // reach the entry only after a tag hit, which takes longer, and no one else reads them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_s1 <= 1'b0;
    end else begin
      install_s1 <= entry_install;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_install) begin
      install_entry_s1 <= install_entry;
      install_params_s1 <= install_params;
      install_index_s1 <= install_word.sa_index;
      install_keys_s1 <= install_keys;
      install_auth_s1 <= install_auth;
    end
  end

  // State RAM ports: the ESP first, the engine in free cycles
  assign state_read_enable = rd_valid_s1 || state_read_valid;
  assign state_read_addr = rd_valid_s1 ? rd_entry_s1 : state_read_entry;
  assign state_write_enable = wr_valid_s1 || state_install;
  assign state_write_addr = wr_valid_s1 ? wr_entry_s1 : install_entry;

  always_comb begin
    state_write_data = install_word;
    if (wr_valid_s1) begin
      state_write_data = '{state: wr_state_s1, sa_index: index_read, valid: 1'b1, dirty: 1'b1};
    end
  end

  arr_ecc_ram_1r1w #(
      .DATA_W(WORD_W),
      .DEPTH (SA_ENTRIES)
  ) state_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (state_write_enable),
      .write_addr         (state_write_addr),
      .write_data         (state_write_data),
      .read_enable        (state_read_enable),
      .read_addr          (state_read_addr),
      .read_data          (state_read_word),
      .single_error       (state_single),
      .double_error       (state_double),
      .scrub_ready        (state_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_entry_q),
      .scrub_result_valid (state_scrub_valid),
      .scrub_result_single(state_scrub_single),
      .scrub_result_double(state_scrub_double),
      .scrub_result_count (state_scrub_count),
      .inject_valid       (inject_valid && inject_memory == MEM_SA_STATE),
      .inject             (inject),
      .inject_applied     (state_inject_applied)
  );

  // The SA index copy is read as the ESP write arrives, so the write can keep it
  arr_sa_ecc_ram #(
      .DATA_W(SA_IDX_W),
      .DEPTH (SA_ENTRIES)
  ) index_ram (
      .clk         (clk),
      .write_enable(install_s1),
      .write_addr  (install_entry_s1),
      .write_data  (install_index_s1),
      .read_enable (esp_sa_state_wr_valid),
      .read_addr   (esp_sa_state_wr_entry),
      .read_data   (index_read),
      .single_error(index_single),
      .double_error(index_double)
  );

  arr_ecc_ram_1r1w #(
      .DATA_W(PARAMS_W),
      .DEPTH (SA_ENTRIES)
  ) params_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (install_s1),
      .write_addr         (install_entry_s1),
      .write_data         (install_params_s1),
      .read_enable        (rd_valid_s1),
      .read_addr          (rd_entry_s1),
      .read_data          (params_read),
      .single_error       (params_single),
      .double_error       (params_double),
      .scrub_ready        (params_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_entry_q),
      .scrub_result_valid (params_scrub_valid),
      .scrub_result_single(params_scrub_single),
      .scrub_result_double(params_scrub_double),
      .scrub_result_count (params_scrub_count),
      .inject_valid       (inject_valid && inject_memory == MEM_SA_PARAMS),
      .inject             (inject),
      .inject_applied     (params_inject_applied)
  );

  // One key copy per lane, so both lanes read in the same cycle
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_keys
    // Injection goes to the lane 0 copy
    arr_ecc_ram_1r1w #(
        .DATA_W(KEYS_W),
        .DEPTH (SA_ENTRIES)
    ) keys_ram (
        .clk                (clk),
        .rst_n              (rst_n),
        .write_enable       (install_s1),
        .write_addr         (install_entry_s1),
        .write_data         (install_keys_s1),
        .read_enable        (key_valid_s1[lane]),
        .read_addr          (key_entry_s1[lane]),
        .read_data          (keys_read[lane]),
        .single_error       (keys_single[lane]),
        .double_error       (keys_double[lane]),
        .scrub_ready        (keys_scrub_ready[lane]),
        .scrub_valid        (scrub_issue),
        .scrub_addr         (scrub_entry_q),
        .scrub_result_valid (keys_scrub_valid[lane]),
        .scrub_result_single(keys_scrub_single[lane]),
        .scrub_result_double(keys_scrub_double[lane]),
        .scrub_result_count (keys_scrub_count[lane]),
        .inject_valid       (inject_valid && inject_memory == MEM_SA_KEYS && lane == 0),
        .inject             (inject),
        .inject_applied     (keys_inject_applied[lane])
    );
  end

  // HMAC states, written by fills and cleared with the rest of the entry
  arr_ecc_ram_1r1w #(
      .DATA_W(AUTH_W),
      .DEPTH (SA_ENTRIES)
  ) auth_ram (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_enable       (install_s1),
      .write_addr         (install_entry_s1),
      .write_data         (install_auth_s1),
      .read_enable        (auth_valid_s1),
      .read_addr          (auth_entry_s1),
      .read_data          (auth_read),
      .single_error       (auth_single),
      .double_error       (auth_double),
      .scrub_ready        (auth_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (scrub_entry_q),
      .scrub_result_valid (auth_scrub_valid),
      .scrub_result_single(auth_scrub_single),
      .scrub_result_double(auth_scrub_double),
      .scrub_result_count (auth_scrub_count),
      .inject_valid       (inject_valid && inject_memory == MEM_SA_AUTH),
      .inject             (inject),
      .inject_applied     (auth_inject_applied)
  );
  // Every window word is written with zeros after reset, because the engine's own
  // initialization clears the entries but not their windows, and the scrubber reads both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_init_q <= 1'b1;
      window_init_entry_q <= '0;
    end else if (window_init_q) begin
      window_init_entry_q <= window_init_entry_q + 1'b1;
      if (window_init_entry_q == '1) begin
        window_init_q <= 1'b0;
      end
    end
  end

  // Window banks, one per record beat, so the ESP reads and writes the whole window at once.
  // The ESP comes first on both ports and the engine waits on the ready outputs. Injection
  // goes to bank 0, which every ESP window write and every fill writes.
  for (genvar bank = 0; bank < WINDOW_BEATS; bank++) begin : g_window
    logic engine_write;
    logic engine_read;
    logic write_enable;
    logic [SA_ENTRY_W-1:0] write_addr;
    logic [AXI_DATA_W-1:0] write_data;
    logic read_enable;
    logic [SA_ENTRY_W-1:0] read_addr;

    assign engine_write = window_write_valid && window_write_ready &&
                          (window_write_addr[1:0] == 2'(bank));
    assign engine_read = window_read_valid && window_read_ready &&
                         (window_read_addr[1:0] == 2'(bank));
    assign write_enable = window_init_q || window_wr_valid_s1 || engine_write;

    always_comb begin
      if (window_init_q) begin
        write_addr = window_init_entry_q;
        write_data = '0;
      end else if (window_wr_valid_s1) begin
        write_addr = wr_entry_s1;
        write_data = window_wr_s1[bank*AXI_DATA_W+:AXI_DATA_W];
      end else begin
        write_addr = window_write_addr[WINDOW_ADDR_W-1:2];
        write_data = window_write_data;
      end
    end
    assign read_enable = rd_valid_s1 || engine_read;
    assign read_addr   = rd_valid_s1 ? rd_entry_s1 : window_read_addr[WINDOW_ADDR_W-1:2];

    arr_ecc_ram_1r1w #(
        .DATA_W(AXI_DATA_W),
        .DEPTH (SA_ENTRIES)
    ) window_ram (
        .clk                (clk),
        .rst_n              (rst_n),
        .write_enable       (write_enable),
        .write_addr         (write_addr),
        .write_data         (write_data),
        .read_enable        (read_enable),
        .read_addr          (read_addr),
        .read_data          (window_read[bank]),
        .single_error       (window_single[bank]),
        .double_error       (window_double[bank]),
        .scrub_ready        (window_scrub_ready[bank]),
        .scrub_valid        (scrub_issue),
        .scrub_addr         (scrub_entry_q),
        .scrub_result_valid (window_scrub_valid[bank]),
        .scrub_result_single(window_scrub_single[bank]),
        .scrub_result_double(window_scrub_double[bank]),
        .scrub_result_count (window_scrub_count[bank]),
        .inject_valid       (inject_valid && inject_memory == MEM_SA_WINDOW && bank == 0),
        .inject             (inject),
        .inject_applied     (window_inject_applied[bank])
    );
  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_esp_state_rd_valid <= 1'b0;
      sa_esp_key_valid <= '0;
      sa_esp_auth_valid <= 1'b0;
      state_result_valid <= 1'b0;
      window_result_valid <= 1'b0;
      store_error_valid <= 1'b0;
    end else begin
      sa_esp_state_rd_valid <= rd_valid_s2;
      sa_esp_key_valid <= key_valid_s2;
      sa_esp_auth_valid <= auth_valid_s2;
      state_result_valid <= engine_read_s2;
      window_result_valid <= window_read_s2;
      store_error_valid <= (rd_valid_s2 && (state_double || params_double || |window_double)) ||
                           (key_valid_s2[0] && keys_double[0]) ||
                           (key_valid_s2[1] && keys_double[1]) ||
                           (auth_valid_s2 && auth_double) ||
                           (wr_valid_s1 && index_double) ||
                           scrub_double_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_s2) begin
      sa_esp_params <= params_read;
      sa_esp_state <= state_read_word.state;
      sa_esp_window <= window_read;
      sa_esp_state_error <= state_double || params_double || (|window_double);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (key_valid_s2[lane]) begin
        sa_esp_keys[lane] <= keys_read[lane];
        sa_esp_key_error[lane] <= keys_double[lane];
      end
    end
    if (auth_valid_s2) begin
      sa_esp_auth <= auth_read;
      sa_esp_auth_error <= auth_double;
    end
    if (engine_read_s2) begin
      state_result <= state_read_word;
      state_result_error <= state_double;
    end
    if (window_read_s2) begin
      window_result <= window_read[window_bank_s2];
      window_result_error <= window_double[window_bank_s2];
    end
    if (rd_valid_s2 && (state_double || params_double || |window_double)) begin
      store_error_entry <= rd_entry_s2;
    end else if (key_valid_s2[0] && keys_double[0]) begin
      store_error_entry <= key_entry_s2[0];
    end else if (key_valid_s2[1] && keys_double[1]) begin
      store_error_entry <= key_entry_s2[1];
    end else if (auth_valid_s2 && auth_double) begin
      store_error_entry <= auth_entry_s2;
    end else if (scrub_double_q) begin
      store_error_entry <= scrub_result.addr[SA_ENTRY_W-1:0];
    end else begin
      store_error_entry <= wr_entry_s1;
    end
  end

  // Scrub requests wait for a cycle in which no ESP, engine or key read uses the RAMs.
  // A scrubbed uncorrectable entry goes to the engine's repair like one found by a read.
  assign scrub_ready = !scrub_held_q;
  assign scrub_ports_free = !rd_valid_s1 && !state_read_valid && (key_valid_s1 == '0) &&
                            !auth_valid_s1 && !window_read_valid;
  assign scrub_issue = scrub_held_q && scrub_enable && !window_init_q && scrub_ports_free &&
                       state_scrub_ready && params_scrub_ready && (&keys_scrub_ready) &&
                       auth_scrub_ready && (&window_scrub_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_held_q <= 1'b0;
      scrub_result_valid <= 1'b0;
      scrub_double_q <= 1'b0;
      inject_applied <= 1'b0;
    end else begin
      if (scrub_valid && scrub_ready) begin
        scrub_held_q <= 1'b1;
      end else if (scrub_issue) begin
        scrub_held_q <= 1'b0;
      end
      scrub_result_valid <= state_scrub_valid;
      scrub_double_q <= state_scrub_valid &&
                        (state_scrub_double || params_scrub_double || (|keys_scrub_double) ||
                         auth_scrub_double || (|window_scrub_double));
      inject_applied <= state_inject_applied || params_inject_applied ||
                        (|keys_inject_applied) || auth_inject_applied || (|window_inject_applied);
    end
  end

  // Corrected errors of every RAM of the entry
  always_comb begin
    scrub_count = state_scrub_count + params_scrub_count + auth_scrub_count;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      scrub_count += keys_scrub_count[lane];
    end
    for (int bank = 0; bank < WINDOW_BEATS; bank++) begin
      scrub_count += window_scrub_count[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid && scrub_ready) begin
      scrub_entry_q <= scrub_entry;
    end
    if (scrub_issue) begin
      scrub_issued_entry_q <= scrub_entry_q;
    end
    if (state_scrub_valid) begin
      scrub_result.addr <= SCRUB_ADDR_W'(scrub_issued_entry_q);
      scrub_result.corrected <= scrub_count;
      scrub_result.uncorrectable <= state_scrub_double || params_scrub_double ||
                                    (|keys_scrub_double) || auth_scrub_double ||
                                    (|window_scrub_double);
      if (state_scrub_double) begin
        scrub_result.memory <= MEM_SA_STATE;
      end else if (params_scrub_double) begin
        scrub_result.memory <= MEM_SA_PARAMS;
      end else if (|keys_scrub_double) begin
        scrub_result.memory <= MEM_SA_KEYS;
      end else if (auth_scrub_double) begin
        scrub_result.memory <= MEM_SA_AUTH;
      end else begin
        scrub_result.memory <= MEM_SA_WINDOW;
      end
    end
  end

endmodule
