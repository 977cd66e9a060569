// Entry moves between the cache and the victim buffer, and repair of a damaged entry
//
// An eviction reads the entry's state word, pushes it as the first write-back beat and
// streams the four replay-window beats behind it. A state word or window beat that cannot
// be corrected poisons the SA instead, named by the engine or by the state word itself.
// A restore copies a held write-back back into the entry being filled, the state beat to
// the record and the window beats to the window RAM. A repair reads the state word only,
// to name and poison the SA of a damaged entry. The done strobe is combinational, so the
// engine moves on in the cycle the last beat or poison update is taken.
module arr_sa_evict
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               active,
    input  logic                               repair,
    input  logic                               restore,
    input  logic                               lookup_repair_valid,
    input  logic           [   SA_ENTRY_W-1:0] lookup_repair_entry,
    output logic                               lookup_repair_done,
    input  logic                               store_error_valid,
    input  logic           [   SA_ENTRY_W-1:0] store_error_entry,
    output logic                               repair_pending,
    output logic           [   SA_ENTRY_W-1:0] repair_entry,
    input  logic                               repair_start,
    input  logic                               repair_finish,
    input  logic           [   SA_ENTRY_W-1:0] entry,
    input  logic           [     SA_IDX_W-1:0] sa_index,
    input  logic                               sa_known,
    input  logic                               only_dirty,
    output logic                               done,
    output logic                               error_raise,
    output sa_state_word_t                     word,
    output logic                               poison_valid,
    output logic           [     SA_IDX_W-1:0] poison_index,
    input  logic                               poison_taken,
    output logic                               state_read_valid,
    input  logic                               state_read_ready,
    input  logic                               state_result_valid,
    input  sa_state_word_t                     state_result,
    input  logic                               state_result_error,
    output logic                               window_read_valid,
    input  logic                               window_read_ready,
    output logic           [WINDOW_ADDR_W-1:0] window_read_addr,
    input  logic                               window_result_valid,
    input  logic           [   AXI_DATA_W-1:0] window_result,
    input  logic                               window_result_error,
    output logic                               push_valid,
    input  logic                               push_ready,
    output logic           [     SA_IDX_W-1:0] push_sa,
    output logic           [   AXI_DATA_W-1:0] push_data,
    output logic                               push_last,
    output logic                               push_drop,
    input  logic           [   AXI_DATA_W-1:0] first_beat,
    output logic                               restore_read,
    input  logic                               restore_ready,
    output logic           [              2:0] restore_beat,
    input  logic                               restore_error,
    output logic                               restore_failed,
    output logic                               restore_capture,
    output logic                               restore_window_valid,
    input  logic                               restore_window_ready,
    output logic           [WINDOW_ADDR_W-1:0] restore_window_addr
);

  typedef enum logic [2:0] {
    EVICT_STATE,
    EVICT_STATE_WAIT,
    EVICT_PUSH,
    EVICT_WINDOW,
    EVICT_POISON,
    EVICT_RESTORE
  } evict_e;

  evict_e step_q;
  logic word_error_q;
  logic [2:0] window_issued_q;
  logic [2:0] window_received_q;
  logic [SA_IDX_W-1:0] poison_index_q;
  logic word_skip;
  logic window_last;
  logic window_failed;
  logic store_error_pending;
  logic [SA_ENTRY_W-1:0] store_error_head;
  logic repair_store_q;
  logic [2:0] restore_beat_q;
  logic restore_error_q;
  logic restore_advance;
  logic restore_last;

  // FIFO occupancy is not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Repairs: the lookup's tag errors first, then the store's entry errors
  arr_fifo #(
      .T    (logic [SA_ENTRY_W-1:0]),
      .DEPTH(4)
  ) store_error_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (store_error_valid),
      .in_ready (),
      .in_data  (store_error_entry),
      .out_valid(store_error_pending),
      .out_ready(repair_finish && repair_store_q),
      .out_data (store_error_head),
      .count    ()
  );

  assign repair_pending = lookup_repair_valid || store_error_pending;
  assign repair_entry = lookup_repair_valid ? lookup_repair_entry : store_error_head;
  assign lookup_repair_done = repair_finish && !repair_store_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_store_q <= 1'b0;
    end else if (repair_start) begin
      repair_store_q <= !lookup_repair_valid;
    end
  end

  assign state_read_valid  = active && !restore && (step_q == EVICT_STATE);
  assign window_read_valid = (step_q == EVICT_WINDOW) && (window_issued_q < 3'(WINDOW_BEATS));
  assign window_read_addr  = {entry, window_issued_q[1:0]};

  // Write-back beats
  always_comb begin
    push_valid = 1'b0;
    push_data  = first_beat;
    push_last  = 1'b0;
    push_drop  = 1'b0;
    if (step_q == EVICT_PUSH) begin
      push_valid = 1'b1;
    end else if (step_q == EVICT_WINDOW && window_result_valid) begin
      push_valid = 1'b1;
      push_data  = window_result;
      push_last  = window_last;
      push_drop  = window_failed;
    end
  end
  assign push_sa = word.sa_index;

  assign poison_valid = (step_q == EVICT_POISON);

  // Restore: one read and one write per beat, because the RAM output holds until the next read
  assign restore_read = active && restore && (step_q == EVICT_STATE);
  assign restore_beat = restore_beat_q;
  assign restore_capture = (step_q == EVICT_RESTORE) && (restore_beat_q == '0);
  assign restore_window_valid = (step_q == EVICT_RESTORE) && (restore_beat_q != '0);
  assign restore_window_addr = {entry, 2'(restore_beat_q - 3'd1)};
  assign restore_advance = restore_capture || (restore_window_valid && restore_window_ready);
  assign restore_last = (restore_beat_q == 3'(WRITEBACK_BEATS - 1));
  assign restore_failed = restore_error_q || restore_error;
  assign poison_index = poison_index_q;

  // Exits
  assign word_skip = !state_result.valid || (only_dirty && !state_result.dirty);
  assign window_last = (window_received_q == 3'(WINDOW_BEATS - 1));
  assign window_failed = word_error_q || window_result_error;

  always_comb begin
    done = 1'b0;
    error_raise = 1'b0;
    unique case (step_q)
      EVICT_STATE_WAIT: begin
        if (state_result_valid && repair) begin
          error_raise = 1'b1;
          done = state_result_error || !state_result.valid;
        end else if (state_result_valid) begin
          error_raise = state_result_error;
          done = state_result_error ? !sa_known : word_skip;
        end
      end
      EVICT_WINDOW: begin
        if (window_result_valid && window_last) begin
          error_raise = window_failed;
          done = !window_failed;
        end
      end
      EVICT_POISON: done = poison_taken;
      EVICT_RESTORE: begin
        done = restore_advance && restore_last;
        error_raise = done && restore_failed;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= EVICT_STATE;
      word_error_q <= 1'b0;
      window_issued_q <= '0;
      window_received_q <= '0;
      restore_beat_q <= '0;
      restore_error_q <= 1'b0;
    end else begin
      unique case (step_q)
        EVICT_STATE: begin
          if (state_read_valid && state_read_ready) begin
            step_q <= EVICT_STATE_WAIT;
          end
          if (restore_read && restore_ready) begin
            step_q <= EVICT_RESTORE;
          end
        end

        EVICT_RESTORE: begin
          if (restore_advance) begin
            step_q <= EVICT_STATE;
            restore_beat_q <= restore_last ? '0 : restore_beat_q + 3'd1;
            restore_error_q <= !restore_last && restore_failed;
          end
        end

        EVICT_STATE_WAIT: begin
          if (state_result_valid) begin
            word_error_q <= state_result_error;
            window_issued_q <= '0;
            window_received_q <= '0;
            if (repair) begin
              step_q <= (state_result_error || !state_result.valid) ? EVICT_STATE : EVICT_POISON;
            end else if (state_result_error) begin
              step_q <= sa_known ? EVICT_POISON : EVICT_STATE;
            end else begin
              step_q <= word_skip ? EVICT_STATE : EVICT_PUSH;
            end
          end
        end

        EVICT_PUSH: begin
          if (push_ready) begin
            step_q <= EVICT_WINDOW;
          end
        end

        EVICT_WINDOW: begin
          if (window_read_valid && window_read_ready) begin
            window_issued_q <= window_issued_q + 3'd1;
          end
          if (window_result_valid) begin
            window_received_q <= window_received_q + 3'd1;
            if (window_result_error) begin
              word_error_q <= 1'b1;
            end
            if (window_last) begin
              step_q <= window_failed ? EVICT_POISON : EVICT_STATE;
            end
          end
        end

        EVICT_POISON: begin
          if (poison_taken) begin
            step_q <= EVICT_STATE;
          end
        end

        default: step_q <= EVICT_STATE;
      endcase
    end
  end

  // The poisoned SA is the engine's when the word is lost, else the one the word names
  always_ff @(posedge clk) begin
    if (step_q == EVICT_STATE_WAIT && state_result_valid) begin
      word <= state_result;
      poison_index_q <= repair ? state_result.sa_index : sa_index;
    end
    if (step_q == EVICT_WINDOW && window_result_valid && window_last) begin
      poison_index_q <= word.sa_index;
    end
  end

endmodule
