// PKA arithmetic core: operand memory, two Montgomery lanes, the adder and the sequencer.
// A routine is started with its entry and sizes and runs to a HALT. The operand memory is
// loaded, read and cleared through the host ports while no routine runs.
module arr_pka_core
  import arr_pka_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start_valid,
    output logic                           start_ready,
    input  seq_start_t                     start,
    output logic                           done_valid,
    output halt_status_e                   done_status,
    output logic                           done_error,
    input  mem_read_t                      host_read,
    output logic         [     WORD_W-1:0] host_read_data,
    input  mem_write_t                     host_write,
    input  mem_write_t                     host_mirror_write,
    input  logic                           clear_valid,
    input  logic         [BANK_ADDR_W-1:0] clear_offset
);

  mem_read_t read[NUM_READERS];
  logic [WORD_W-1:0] read_data[NUM_READERS];
  mem_write_t write[NUM_WRITERS];

  logic [1:0] lane_cmd_valid;
  logic [1:0] lane_cmd_ready;
  mont_cmd_t lane_cmd[2];
  logic [1:0] lane_busy;
  logic add_cmd_valid;
  logic add_cmd_ready;
  add_cmd_t add_cmd;
  logic add_busy;
  add_flags_t add_flags;
  mem_read_t seq_read;
  mem_read_t add_read;
  mem_read_t add_read_y;
  mem_read_t add_read_n;

  // The host port shares the sequencer's read path, which is idle between routines
  always_comb begin
    read[READ_SEQ] = seq_read;
    if (host_read.valid) begin
      read[READ_SEQ] = host_read;
    end
    read[READ_ADDER]   = add_read;
    read[READ_ADDER_Y] = add_read_y;
    read[READ_ADDER_N] = add_read_n;
  end

  assign host_read_data = read_data[READ_SEQ];

  arr_pka_mem memory (
      .clk         (clk),
      .read        (read),
      .read_data   (read_data),
      .write       (write),
      .clear_valid (clear_valid),
      .clear_offset(clear_offset)
  );

  arr_pka_mont lane0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (lane_cmd_valid[0]),
      .cmd_ready (lane_cmd_ready[0]),
      .cmd       (lane_cmd[0]),
      .busy      (lane_busy[0]),
      .mem_read_a(read[READ_LANE0_A]),
      .mem_read_b(read[READ_LANE0_B]),
      .mem_read_n(read[READ_LANE0_N]),
      .mem_data_a(read_data[READ_LANE0_A]),
      .mem_data_b(read_data[READ_LANE0_B]),
      .mem_data_n(read_data[READ_LANE0_N]),
      .mem_write (write[WRITE_LANE0])
  );

  arr_pka_mont lane1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (lane_cmd_valid[1]),
      .cmd_ready (lane_cmd_ready[1]),
      .cmd       (lane_cmd[1]),
      .busy      (lane_busy[1]),
      .mem_read_a(read[READ_LANE1_A]),
      .mem_read_b(read[READ_LANE1_B]),
      .mem_read_n(read[READ_LANE1_N]),
      .mem_data_a(read_data[READ_LANE1_A]),
      .mem_data_b(read_data[READ_LANE1_B]),
      .mem_data_n(read_data[READ_LANE1_N]),
      .mem_write (write[WRITE_LANE1])
  );

  arr_pka_addsub adder (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (add_cmd_valid),
      .cmd_ready (add_cmd_ready),
      .cmd       (add_cmd),
      .busy      (add_busy),
      .flags     (add_flags),
      .mem_read  (add_read),
      .mem_data  (read_data[READ_ADDER]),
      .mem_read_y(add_read_y),
      .mem_data_y(read_data[READ_ADDER_Y]),
      .mem_read_n(add_read_n),
      .mem_data_n(read_data[READ_ADDER_N]),
      .mem_write (write[WRITE_ADDER])
  );

  arr_pka_seq sequencer (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_ready   (start_ready),
      .start         (start),
      .done_valid    (done_valid),
      .done_status   (done_status),
      .done_error    (done_error),
      .lane_cmd_valid(lane_cmd_valid),
      .lane_cmd_ready(lane_cmd_ready),
      .lane_cmd      (lane_cmd),
      .lane_busy     (lane_busy),
      .add_cmd_valid (add_cmd_valid),
      .add_cmd_ready (add_cmd_ready),
      .add_cmd       (add_cmd),
      .add_busy      (add_busy),
      .add_flags     (add_flags),
      .mem_read      (seq_read),
      .mem_data      (read_data[READ_SEQ])
  );

  assign write[WRITE_HOST] = host_write;
  assign write[WRITE_HOST_MIRROR] = host_mirror_write;

endmodule
