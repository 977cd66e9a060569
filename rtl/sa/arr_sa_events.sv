// SA engine outputs: poison bitmap updates, error events and job completions
module arr_sa_events
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic       [  ADDR_W-1:0] table_base,
    input  logic                      wb_done_valid,
    input  logic       [SA_IDX_W-1:0] wb_done_sa,
    input  logic                      wb_done_error,
    input  logic                      engine_poison,
    input  logic       [SA_IDX_W-1:0] engine_poison_index,
    input  logic                      engine_poison_value,
    output logic                      engine_poison_taken,
    output logic                      poison_valid,
    input  logic                      poison_ready,
    output logic       [SA_IDX_W-1:0] poison_index,
    output logic                      poison_value,
    input  logic                      lookup_error_valid,
    input  logic       [SA_IDX_W-1:0] lookup_error_sa,
    input  logic                      engine_error,
    input  err_event_t                engine_error_event,
    output logic                      engine_error_taken,
    output logic                      error_valid,
    input  logic                      error_ready,
    output err_event_t                error,
    input  logic                      done_push,
    input  job_done_t                 done_next,
    output logic                      done_push_ready,
    output logic                      done_valid,
    input  logic                      done_ready,
    output job_done_t                 done
);

  // FIFO occupancy is not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  logic wb_failed;
  logic poison_fifo_ready;
  logic error_fifo_ready;
  logic error_push;
  err_event_t error_next;

  assign wb_failed = wb_done_valid && wb_done_error;

  // Write-back failures go first, the engine's own updates when the port is free
  arr_fifo #(
      .T    (logic [SA_IDX_W:0]),
      .DEPTH(VICTIM_ENTRIES + 2)
  ) poison_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb_failed || engine_poison),
      .in_ready (poison_fifo_ready),
      .in_data  (wb_failed ? {wb_done_sa, 1'b1} : {engine_poison_index, engine_poison_value}),
      .out_valid(poison_valid),
      .out_ready(poison_ready),
      .out_data ({poison_index, poison_value}),
      .count    ()
  );

  assign engine_poison_taken = engine_poison && poison_fifo_ready && !wb_failed;

  // Lookup and write-back reports win a shared cycle, and the engine's event waits
  always_comb begin
    error_push = 1'b0;
    error_next = engine_error_event;
    if (lookup_error_valid) begin
      error_push = 1'b1;
      error_next = '{
          unit: UNIT_SA,
          code: ST_UNCORRECTABLE,
          ring: '0,
          job: '0,
          addr: table_base + ADDR_W'({lookup_error_sa, 9'h0})
      };
    end else if (wb_failed) begin
      error_push = 1'b1;
      error_next = '{
          unit: UNIT_SA,
          code: ST_BUS_ERROR,
          ring: '0,
          job: '0,
          addr: table_base + ADDR_W'({wb_done_sa, 9'h0}) + ADDR_W'(SA_STATE_OFFSET)
      };
    end else if (engine_error) begin
      error_push = 1'b1;
    end
  end

  assign engine_error_taken = engine_error && !lookup_error_valid && !wb_failed && error_fifo_ready;

  arr_fifo #(
      .T    (err_event_t),
      .DEPTH(4)
  ) error_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (error_push),
      .in_ready (error_fifo_ready),
      .in_data  (error_next),
      .out_valid(error_valid),
      .out_ready(error_ready),
      .out_data (error),
      .count    ()
  );

  arr_fifo #(
      .T    (job_done_t),
      .DEPTH(2)
  ) done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_push),
      .in_ready (done_push_ready),
      .in_data  (done_next),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      .count    ()
  );

endmodule
