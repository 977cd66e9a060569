// SA miss, fill and command engine
//
// We take miss-table entries in allocation order, with their records read ahead by
// arr_sa_fill_reads. A fill evicts the reserved way into the victim buffer, checks the
// record (restoring the state from the victim buffer when a write-back of its SA is
// still held there) and asks the key engine to open the sealed keys. It then moves to a
// second context, which sends the open mark and installs the entry once the keys are
// open, while the next fill is evicted and checked beside the opening. arr_sa_mark_wait
// releases an installed fill once its mark is acknowledged. SA commands, flush-all,
// zeroize and error repair run here too, after any opening in flight has finished, so
// tags, entries and the host table have one writer.
module arr_sa_engine
  import arr_pkg::*;
  import arr_sa_pkg::*;
#(
    parameter bit CHACHA_EN = 1'b1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic           [       ADDR_W-1:0] table_base,
    input  logic                               miss_valid,
    input  sa_miss_t                           miss,
    output logic                               complete_valid,
    output logic           [       MISS_W-1:0] complete_id,
    output logic                               complete_replay,
    output logic                               tag_write_valid,
    output logic           [   SA_ENTRY_W-1:0] tag_write_entry,
    output sa_tag_t                            tag_write_tag,
    input  logic                               poison_valid,
    output logic                               engine_poison,
    output logic           [     SA_IDX_W-1:0] engine_poison_index,
    output logic                               engine_poison_value,
    input  logic                               engine_poison_taken,
    output logic                               engine_error,
    output err_event_t                         engine_error_event,
    input  logic                               engine_error_taken,
    output logic                               done_push,
    output job_done_t                          done_next,
    input  logic                               done_push_ready,
    output logic           [   SA_ENTRY_W-1:0] pin_query_entry,
    input  logic                               pin_query_zero,
    input  logic                               pins_all_zero,
    input  logic                               lookup_idle,
    input  logic                               lookup_poison_busy,
    input  logic                               repair_valid,
    input  logic           [   SA_ENTRY_W-1:0] repair_entry,
    output logic                               repair_done,
    output logic                               install_valid,
    input  logic                               install_ready,
    output logic           [   SA_ENTRY_W-1:0] install_entry,
    output sa_params_t                         install_params,
    output sa_state_word_t                     install_word,
    output sa_keys_t                           install_keys,
    output sa_auth_t                           install_auth,
    output logic                               install_state_only,
    output logic                               state_read_valid,
    input  logic                               state_read_ready,
    output logic           [   SA_ENTRY_W-1:0] state_read_entry,
    input  logic                               state_result_valid,
    input  sa_state_word_t                     state_result,
    input  logic                               state_result_error,
    output logic                               window_write_valid,
    input  logic                               window_write_ready,
    output logic           [WINDOW_ADDR_W-1:0] window_write_addr,
    output logic           [   AXI_DATA_W-1:0] window_write_data,
    output logic                               window_read_valid,
    input  logic                               window_read_ready,
    output logic           [WINDOW_ADDR_W-1:0] window_read_addr,
    input  logic                               window_result_valid,
    input  logic           [   AXI_DATA_W-1:0] window_result,
    input  logic                               window_result_error,
    input  logic                               store_error_valid,
    input  logic           [   SA_ENTRY_W-1:0] store_error_entry,
    input  logic                               key_loaded,
    output logic                               key_request_valid,
    input  logic                               key_request_ready,
    output logic                               key_request_seal,
    output logic           [     SA_IDX_W-1:0] key_request_index,
    output key_size_e                          key_request_key_size,
    output auth_e                              key_request_auth,
    output logic           [   KEY_BLOB_W-1:0] key_request_blob,
    input  logic                               key_result_valid,
    input  logic                               key_result_ok,
    input  logic           [   KEY_BLOB_W-1:0] key_result_blob,
    input  sa_keys_t                           key_result_keys,
    input  sa_auth_t                           key_result_auth,
    output logic                               key_zeroize,
    output logic                               push_valid,
    input  logic                               push_ready,
    output logic           [     SA_IDX_W-1:0] push_sa,
    output logic           [   AXI_DATA_W-1:0] push_data,
    output logic                               push_last,
    output logic                               push_drop,
    output logic           [     SA_IDX_W-1:0] match_sa,
    input  logic                               match_pending,
    input  logic                               mark_done_valid,
    output logic           [     SA_IDX_W-1:0] ahead_sa,
    input  logic                               ahead_pending,
    input  logic                               match_current,
    input  logic           [     VICTIM_W-1:0] match_slot,
    output logic                               restore_hold,
    output logic                               restore_read,
    input  logic                               restore_ready,
    output logic           [     VICTIM_W-1:0] restore_slot,
    output logic           [              2:0] restore_beat,
    input  logic           [   AXI_DATA_W-1:0] restore_data,
    input  logic                               restore_error,
    input  logic                               victim_empty,
    input  logic                               wb_done_valid,
    input  logic           [     SA_IDX_W-1:0] wb_done_sa,
    input  logic                               wb_done_error,
    input  logic                               wb_ecc_error,
    output logic                               eng_cmd_valid,
    output logic                               eng_cmd_mark,
    output logic           [     SA_IDX_W-1:0] eng_cmd_sa,
    input  logic                               eng_cmd_ready,
    output dma_cmd_t                           eng_cmd,
    output logic                               eng_beat_valid,
    input  logic                               eng_beat_ready,
    output dma_wr_beat_t                       eng_beat,
    input  logic                               eng_resp_valid,
    input  logic                               eng_resp_error,
    output logic                               rd_cmd_valid,
    input  logic                               rd_cmd_ready,
    output dma_cmd_t                           rd_cmd,
    input  logic                               rd_data_valid,
    output logic                               rd_data_ready,
    // Only data, last and error matter; the stream carries one command at a time
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rd_beat_t                       rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               zeroize,
    output logic                               zeroize_busy,
    output logic                               lookup_stop
);

  // FIFO occupancy and single-bit correction flags are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  typedef enum logic [5:0] {
    S_INIT,
    S_IDLE,
    S_DISPATCH,
    S_PINS,
    S_DROP,
    S_EVICT,
    S_VICTIM_WAIT,
    S_READ_CMD,
    S_READ_DATA,
    S_CHECK,
    S_KEY_REQUEST,
    S_KEY_WAIT,
    S_WRITE,
    S_UNPOISON,
    S_POISON,
    S_FINISH,
    S_FLUSH_WAIT,
    S_SCAN,
    S_SCAN_NEXT,
    S_SCAN_DRAIN,
    S_ZERO_PINS,
    S_ZERO_KEYS,
    S_REPAIR,
    S_RESTORE,
    S_REPAIR_TAG,
    S_REPAIR_CLEAR,
    S_READ_TAIL,
    S_OPENED_WRITE,
    S_OPENED_INSTALL,
    S_OPENED_FINISH
  } step_e;

  step_e step_q;
  step_e return_q;
  table_write_e write_kind_q;
  logic write_done;
  logic write_error;

  // Current entry
  // The staged record address is used by arr_sa_fill_reads only
  /* verilator lint_off UNUSEDSIGNAL */
  sa_miss_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  status_e status_q;
  logic send_done_q;
  logic replay_q;
  logic wb_error_q;
  logic wb_uncorrectable_q;

  // Eviction context
  logic [SA_ENTRY_W-1:0] evict_entry_q;
  logic [SA_IDX_W-1:0] evict_sa_q;
  logic evict_sa_known_q;
  logic evict_keep_open_q;
  logic evict_drop_q;
  logic evict_only_dirty_q;
  logic evict_done;
  logic evict_error;
  sa_state_word_t evict_word;
  logic evict_poison;
  logic [SA_IDX_W-1:0] evict_poison_index;
  logic evict_state_read;
  logic restore_q;
  logic [VICTIM_W-1:0] restore_slot_q;
  logic restore_failed;
  logic restore_capture;
  logic restore_window_valid;
  logic [WINDOW_ADDR_W-1:0] restore_window_addr;

  // Record
  logic [3:0] beat_q;
  logic read_error_q;
  logic tail_q;
  logic tail_request;
  logic tail_skip;

  // Fill whose keys are being opened. The key engine holds its result until its next
  // request, which waits until this fill is installed, so the keys and HMAC states are
  // installed straight from its outputs.
  logic opened_valid_q;
  logic opened_result_q;
  logic opened_ok_q;
  step_e opened_return_q;
  // Only the id, job, SA and entry are used, and the rest is left to synthesis to drop
  /* verilator lint_off UNUSEDSIGNAL */
  sa_miss_t opened_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sa_params_t opened_params_q;
  sa_state_word_t opened_word_q;
  logic [AXI_DATA_W-1:0] opened_mark_q;
  logic opened_step;
  logic opened_due;
  logic handoff;
  logic head_fill;
  logic fill_q;

  // Scans, zeroize and repair
  logic [SA_ENTRY_W-1:0] scan_entry_q;
  logic scan_zeroize_q;
  logic zeroize_pending_q;

  // Staged record for sa_add
  logic [3:0] stage_read_addr;
  logic stage_read;
  logic [3:0] table_beat;

  logic head_valid;
  sa_miss_t head;
  logic head_pop;
  logic head_issued;
  logic head_offered;
  logic tail_wait;
  logic drop_pending;
  logic drain_q;
  logic repair_pending;
  logic [SA_ENTRY_W-1:0] repair_pending_entry;
  logic repair_poisoned_q;
  sa_state_word_t repair_word;


  logic [ADDR_W-1:0] record_addr;
  logic [ADDR_W-1:0] opened_addr;
  logic installing;
  logic finish_taken;
  logic opened_finish_taken;
  logic mark_release_valid;
  logic [MISS_W-1:0] mark_release_id;
  logic [SA_ENTRY_W-1:0] clear_entry;
  logic [AXI_DATA_W-1:0] evict_beat0;
  logic [AXI_DATA_W-1:0] mark_beat;
  logic [AXI_DATA_W-1:0] delete_beat;
  logic [AXI_DATA_W-1:0] table_beat_data;
  logic [BEAT_COUNT_W-1:0] table_beat_bytes;
  sa_params_t params_next;
  sa_state_word_t record_word;
  logic record_valid;
  logic record_malformed;
  logic record_open;
  logic staged_malformed;
  logic table_long;

  arr_sa_fill_reads fill_reads (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_base   (table_base),
      .miss_valid   (miss_valid),
      .miss         (miss),
      .head_valid   (head_valid),
      .head         (head),
      .head_pop     (head_pop),
      .head_issued  (head_issued),
      .head_offered (head_offered),
      .head_read    (step_q == S_READ_CMD),
      .ahead_sa     (ahead_sa),
      .ahead_pending(ahead_pending),
      .tail_request (tail_request),
      .tail_wait    (tail_wait),
      .drop_pending (drop_pending),
      .drop_taken   (tail_skip && rd_data_valid && rd_data.last),
      .rd_cmd_valid (rd_cmd_valid),
      .rd_cmd_ready (rd_cmd_ready),
      .rd_cmd       (rd_cmd)
  );

  assign record_addr = table_base + ADDR_W'({job_q.sa_index, 9'h0});
  assign opened_addr = table_base + ADDR_W'({opened_q.sa_index, 9'h0});
  assign head_fill = head.has_way && (head.op == SA_OP_ESP_OUT || head.op == SA_OP_ESP_IN);
  assign opened_step = (step_q == S_OPENED_WRITE) || (step_q == S_OPENED_INSTALL) ||
                       (step_q == S_OPENED_FINISH);
  assign opened_due = opened_valid_q && opened_result_q;
  assign handoff = (step_q == S_KEY_REQUEST) && fill_q && key_request_valid && key_request_ready;

  // An HMAC record's first beat asks for the tail read. Beats of reads dropped behind it
  // are taken and discarded until the tail arrives.
  assign tail_request = (step_q == S_READ_DATA) && rd_data_valid && rd_data_ready &&
                        (beat_q == 4'd0) && fill_q && !drain_q && !rd_data.error &&
                        (rd_data.data[31:24] >= 8'(AUTH_SHA1_96)) &&
                        (rd_data.data[31:24] <= 8'(AUTH_SHA512_256));
  assign tail_skip = (step_q == S_READ_TAIL) && drop_pending;
  assign match_sa = job_q.sa_index;
  assign pin_query_entry = job_q.entry;

  arr_sa_record #(
      .CHACHA_EN(CHACHA_EN)
  ) record (
      .clk             (clk),
      .capture_valid   ((rd_data_valid && rd_data_ready && !tail_skip) || restore_capture),
      .capture_beat    (restore_capture ? 4'd2 : beat_q),
      .capture_data    (restore_capture ? restore_data : rd_data.data),
      .key_capture     ((step_q == S_KEY_WAIT) && key_result_valid),
      .key_blob        (key_result_blob),
      .sa_index        (job_q.sa_index),
      .op              (job_q.op),
      .evict_word      (evict_word),
      .evict_keep_open (evict_keep_open_q),
      .stage_read      (stage_read),
      .stage_read_addr (stage_read_addr),
      .table_beat      (table_beat),
      .record_valid    (record_valid),
      .record_malformed(record_malformed),
      .record_open     (record_open),
      .staged_malformed(staged_malformed),
      .params          (params_next),
      .install_word    (record_word),
      .key_size        (key_request_key_size),
      .auth            (key_request_auth),
      .table_long      (table_long),
      .key_request_blob(key_request_blob),
      .evict_beat      (evict_beat0),
      .mark_beat       (mark_beat),
      .delete_beat     (delete_beat),
      .table_beat_data (table_beat_data),
      .table_beat_bytes(table_beat_bytes)
  );

  // Port drives
  assign finish_taken = (step_q == S_FINISH) && (!send_done_q || done_push_ready) && !poison_valid &&
                        !lookup_poison_busy;
  assign opened_finish_taken = (step_q == S_OPENED_FINISH) && done_push_ready && !poison_valid &&
                               !lookup_poison_busy;
  assign head_pop = finish_taken || handoff;

  arr_sa_mark_wait mark_wait (
      .clk            (clk),
      .rst_n          (rst_n),
      .install_valid  (installing && install_ready),
      .install_id     (opened_q.id),
      .mark_done_valid(mark_done_valid),
      .hold           (finish_taken || opened_finish_taken || poison_valid || lookup_poison_busy),
      .release_valid  (mark_release_valid),
      .release_id     (mark_release_id)
  );
  assign state_read_valid = evict_state_read;
  assign state_read_entry = evict_entry_q;

  assign window_write_valid = restore_window_valid ||
                              ((step_q == S_READ_DATA) && rd_data_valid && job_q.has_way &&
                               (job_q.op == SA_OP_ESP_OUT || job_q.op == SA_OP_ESP_IN) &&
                               (beat_q >= 4'd3) && (beat_q < 4'd7));
  assign window_write_addr = restore_window_valid ? restore_window_addr : {job_q.entry, 2'(beat_q - 4'd3)};
  assign window_write_data = restore_window_valid ? restore_data : rd_data.data;

  assign restore_hold = (step_q == S_RESTORE);
  assign restore_slot = restore_slot_q;
  assign eng_cmd_mark = opened_step;
  assign eng_cmd_sa = opened_step ? opened_q.sa_index : job_q.sa_index;

  arr_sa_evict evict (
      .clk                 (clk),
      .rst_n               (rst_n),
      .active              ((step_q == S_EVICT) || (step_q == S_REPAIR) || (step_q == S_RESTORE)),
      .repair              (step_q == S_REPAIR),
      .restore             (step_q == S_RESTORE),
      .lookup_repair_valid (repair_valid),
      .lookup_repair_entry (repair_entry),
      .lookup_repair_done  (repair_done),
      .store_error_valid   (store_error_valid),
      .store_error_entry   (store_error_entry),
      .repair_pending      (repair_pending),
      .repair_entry        (repair_pending_entry),
      .repair_start        ((step_q == S_IDLE) && repair_pending && !opened_valid_q),
      .repair_finish       (step_q == S_REPAIR_TAG),
      .entry               (evict_entry_q),
      .sa_index            (evict_sa_q),
      .sa_known            (evict_sa_known_q),
      .only_dirty          (evict_only_dirty_q),
      .done                (evict_done),
      .error_raise         (evict_error),
      .word                (evict_word),
      .poison_valid        (evict_poison),
      .poison_index        (evict_poison_index),
      .poison_taken        (engine_poison_taken),
      .state_read_valid    (evict_state_read),
      .state_read_ready    (state_read_ready),
      .state_result_valid  (state_result_valid),
      .state_result        (state_result),
      .state_result_error  (state_result_error),
      .window_read_valid   (window_read_valid),
      .window_read_ready   (window_read_ready),
      .window_read_addr    (window_read_addr),
      .window_result_valid (window_result_valid),
      .window_result       (window_result),
      .window_result_error (window_result_error),
      .push_valid          (push_valid),
      .push_ready          (push_ready),
      .push_sa             (push_sa),
      .push_data           (push_data),
      .push_last           (push_last),
      .push_drop           (push_drop),
      .first_beat          (evict_beat0),
      .restore_read        (restore_read),
      .restore_ready       (restore_ready),
      .restore_beat        (restore_beat),
      .restore_error       (restore_error),
      .restore_failed      (restore_failed),
      .restore_capture     (restore_capture),
      .restore_window_valid(restore_window_valid),
      .restore_window_ready(window_write_ready),
      .restore_window_addr (restore_window_addr)
  );

  assign rd_data_ready = ((step_q == S_READ_DATA) && (!window_write_valid || window_write_ready)) ||
                         ((step_q == S_READ_TAIL) && !tail_wait);

  arr_sa_table_write table_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          ((step_q == S_WRITE) || (step_q == S_OPENED_WRITE)),
      .kind            (opened_step ? WRITE_MARK : write_kind_q),
      .long_record     (table_long),
      .job             (opened_step ? opened_q.job : job_q.job),
      .record_addr     (opened_step ? opened_addr : record_addr),
      .done            (write_done),
      .error           (write_error),
      .mark_beat       (opened_mark_q),
      .delete_beat     (delete_beat),
      .table_beat_data (table_beat_data),
      .table_beat_bytes(table_beat_bytes),
      .stage_read      (stage_read),
      .stage_read_addr (stage_read_addr),
      .table_beat      (table_beat),
      .eng_cmd_valid   (eng_cmd_valid),
      .eng_cmd_ready   (eng_cmd_ready),
      .eng_cmd         (eng_cmd),
      .eng_beat_valid  (eng_beat_valid),
      .eng_beat_ready  (eng_beat_ready),
      .eng_beat        (eng_beat),
      .eng_resp_valid  (eng_resp_valid),
      .eng_resp_error  (eng_resp_error)
  );

  assign key_request_valid = (step_q == S_KEY_REQUEST) && !opened_valid_q;
  assign key_request_seal = (job_q.op == SA_OP_ADD);
  assign key_request_index = job_q.sa_index;

  // Cache writes: install a fill, or clear an entry (power-up walk, dropped way, repair)
  assign installing = (step_q == S_OPENED_INSTALL);
  assign clear_entry = (step_q == S_INIT) ? scan_entry_q : evict_entry_q;
  assign install_valid = installing || (step_q == S_INIT) || (step_q == S_DROP) ||
      (step_q == S_REPAIR_CLEAR);
  assign install_state_only = (step_q == S_REPAIR_CLEAR);
  assign install_entry = installing ? opened_q.entry : clear_entry;
  assign install_params = installing ? opened_params_q : '0;
  assign install_keys = installing ? key_result_keys : '0;
  assign install_auth = installing ? key_result_auth : '0;
  assign install_word = installing ? opened_word_q : (install_state_only ? repair_word : '0);
  assign tag_write_valid = (install_valid && install_ready && !install_state_only) ||
      (step_q == S_REPAIR_TAG);

  // A repaired entry keeps its damaged word, so the scrubber finds it again on its next
  // pass. Its state word loses the valid bit, so that pass poisons nothing, which matters
  // once sa_add has replaced the SA. The store drops the write if the ESP wrote the word
  // after our read.
  always_comb begin
    repair_word = evict_word;
    repair_word.valid = 1'b0;
  end
  assign tag_write_entry = install_entry;
  assign tag_write_tag = installing ? '{valid: 1'b1, sa_index: opened_q.sa_index} : '0;

  // Poison updates: write-back failures first, the engine's own when the port is free
  assign engine_poison = (step_q == S_POISON) || (step_q == S_UNPOISON) || evict_poison;
  assign engine_poison_index = evict_poison ? evict_poison_index : job_q.sa_index;
  assign engine_poison_value = (step_q != S_UNPOISON);

  assign done_push = (((step_q == S_FINISH) && send_done_q) || (step_q == S_OPENED_FINISH)) &&
                     !poison_valid && !lookup_poison_busy;
  assign done_next = '{
          job: opened_step ? opened_q.job : job_q.job,
          status: opened_step ? ST_KEY_UNWRAP_FAIL : status_q,
          soft_lifetime: 1'b0,
          out_len: '0,
          info: '0
      };

  assign key_zeroize = (step_q == S_ZERO_KEYS);
  assign zeroize_busy = zeroize_pending_q;
  assign lookup_stop = zeroize_pending_q || (step_q == S_INIT);

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= S_INIT;
      scan_entry_q <= '0;
      repair_poisoned_q <= 1'b0;
      return_q <= S_IDLE;
      write_kind_q <= WRITE_MARK;
      complete_valid <= 1'b0;
      complete_replay <= 1'b0;
      complete_id <= '0;
      zeroize_pending_q <= 1'b0;
      engine_error <= 1'b0;
      send_done_q <= 1'b0;
      scan_zeroize_q <= 1'b0;
      wb_error_q <= 1'b0;
      wb_uncorrectable_q <= 1'b0;
      opened_valid_q <= 1'b0;
      opened_result_q <= 1'b0;
      opened_ok_q <= 1'b0;
      opened_return_q <= S_IDLE;
    end else begin
      complete_valid <= mark_release_valid;
      if (key_result_valid && opened_valid_q) begin
        opened_result_q <= 1'b1;
        opened_ok_q <= key_result_ok;
      end
      if (mark_release_valid) begin
        complete_id <= mark_release_id;
        complete_replay <= 1'b1;
      end
      if (zeroize) begin
        zeroize_pending_q <= 1'b1;
      end
      if (engine_error_taken) begin
        engine_error <= 1'b0;
      end
      if (evict_error) begin
        engine_error <= 1'b1;
        engine_error_event <= '{
            unit: UNIT_SA,
            code: ST_UNCORRECTABLE,
            ring: '0,
            job: '0,
            addr: ADDR_W'(evict_entry_q)
        };
      end
      if (wb_done_valid && wb_done_error &&
          (wb_done_sa == job_q.sa_index || (job_q.op == SA_OP_FLUSH_ALL && !scan_zeroize_q))) begin
        wb_error_q <= 1'b1;
        wb_uncorrectable_q <= wb_uncorrectable_q || wb_ecc_error;
      end

      unique case (step_q)
        // Tags and entries come up with random contents, so every entry is cleared first
        S_INIT: begin
          if (install_ready) begin
            scan_entry_q <= scan_entry_q + 1'b1;
            if (scan_entry_q == '1) begin
              step_q <= S_IDLE;
            end
          end
        end

        // An opened fill is finished first. While its keys are being opened only the
        // next fill may start, and everything else waits for the opening. A zeroize stops
        // the lookup and starts once the misses and commands already taken, and those of
        // the jobs parked behind them, have all been served and the lookup is idle.
        S_IDLE: begin
          if (opened_due) begin
            opened_return_q <= S_IDLE;
            step_q <= opened_ok_q ? S_OPENED_WRITE : S_OPENED_FINISH;
          end else if (opened_valid_q && !(head_valid && head_fill && !repair_pending)) begin
            step_q <= S_IDLE;
          end else if (repair_pending) begin
            evict_entry_q <= repair_pending_entry;
            repair_poisoned_q <= 1'b0;
            step_q <= S_REPAIR;
          end else if (head_valid) begin
            job_q  <= head;
            step_q <= S_DISPATCH;
          end else if (zeroize_pending_q && lookup_idle) begin
            step_q <= S_ZERO_PINS;
          end
        end

        S_DISPATCH: begin
          status_q <= ST_SUCCESS;
          send_done_q <= 1'b1;
          replay_q <= 1'b0;
          restore_q <= 1'b0;
          drain_q <= 1'b0;
          wb_error_q <= 1'b0;
          wb_uncorrectable_q <= 1'b0;
          read_error_q <= 1'b0;
          tail_q <= 1'b0;
          fill_q <= job_q.has_way && (job_q.op == SA_OP_ESP_OUT || job_q.op == SA_OP_ESP_IN);
          beat_q <= '0;
          evict_entry_q <= job_q.entry;
          evict_sa_q <= job_q.victim_sa;
          evict_sa_known_q <= 1'b1;
          evict_keep_open_q <= 1'b0;
          evict_drop_q <= 1'b1;
          evict_only_dirty_q <= 1'b0;
          unique case (job_q.op)
            SA_OP_ESP_OUT, SA_OP_ESP_IN: begin
              if (job_q.victim_valid) begin
                return_q <= S_VICTIM_WAIT;
                step_q   <= S_EVICT;
              end else begin
                step_q <= S_VICTIM_WAIT;
              end
            end
            SA_OP_FLUSH_ALL: begin
              scan_zeroize_q <= 1'b0;
              scan_entry_q <= '0;
              step_q <= S_SCAN;
            end
            default: begin
              if (job_q.has_way) begin
                step_q <= S_PINS;
              end else if (job_q.op == SA_OP_FLUSH) begin
                step_q <= S_FINISH;
              end else begin
                step_q <= S_VICTIM_WAIT;
              end
            end
          endcase
        end

        S_PINS: begin
          if (pin_query_zero) begin
            if (job_q.op == SA_OP_FLUSH) begin
              evict_keep_open_q <= 1'b1;
              evict_drop_q <= 1'b0;
              evict_only_dirty_q <= 1'b1;
              evict_sa_q <= job_q.sa_index;
              return_q <= S_FLUSH_WAIT;
              step_q <= S_EVICT;
            end else begin
              return_q <= S_VICTIM_WAIT;
              step_q   <= S_DROP;
            end
          end
        end

        S_DROP: begin
          if (install_ready) begin
            step_q <= return_q;
          end
        end

        S_EVICT: begin
          if (evict_done) begin
            step_q <= evict_drop_q ? S_DROP : return_q;
          end
        end

        // A fill whose SA is still in the victim buffer reads the host record for its
        // parameters and keys and restores the state from the newest held copy. Commands
        // wait for the write-back to land before the record is replaced.
        S_VICTIM_WAIT: begin
          if (job_q.has_way && (job_q.op == SA_OP_ESP_OUT || job_q.op == SA_OP_ESP_IN) &&
              match_current && !wb_error_q && !wb_done_valid) begin
            restore_q <= 1'b1;
            restore_slot_q <= match_slot;
            step_q <= S_READ_CMD;
          end else if (!match_pending && !wb_done_valid) begin
            // A record already read ahead is still taken, so the next miss gets its own
            if (wb_error_q && !head_offered) begin
              status_q <= ST_UNCORRECTABLE;
              drain_q  <= head_issued;
              step_q   <= head_issued ? S_READ_CMD : S_FINISH;
            end else if (!wb_error_q) begin
              step_q <= S_READ_CMD;
            end
          end
        end

        S_READ_CMD: begin
          if (head_issued) begin
            beat_q <= '0;
            step_q <= S_READ_DATA;
          end
        end
        S_READ_DATA: begin
          if (rd_data_valid && rd_data_ready) begin
            beat_q <= beat_q + 4'd1;
            if (rd_data.error) begin
              read_error_q <= 1'b1;
            end
            if (tail_request) begin
              tail_q <= 1'b1;
            end
            if (rd_data.last) begin
              step_q <= drain_q ? S_FINISH :
                        (tail_q || tail_request) ? S_READ_TAIL :
                        restore_q ? S_RESTORE : S_CHECK;
            end
          end
        end
        S_READ_TAIL: begin
          if (rd_data_valid && rd_data_ready && !tail_skip) begin
            beat_q <= beat_q + 4'd1;
            if (rd_data.error) begin
              read_error_q <= 1'b1;
            end
            if (rd_data.last) begin
              step_q <= restore_q ? S_RESTORE : S_CHECK;
            end
          end
        end

        S_RESTORE: begin
          if (evict_done) begin
            if (restore_failed) begin
              status_q <= ST_UNCORRECTABLE;
              step_q   <= S_POISON;
            end else begin
              step_q <= S_CHECK;
            end
          end
        end

        S_CHECK: begin
          step_q <= S_FINISH;
          if (read_error_q) begin
            status_q <= ST_BUS_ERROR;
          end else if (job_q.op == SA_OP_DELETE) begin
            write_kind_q <= WRITE_DELETE;
            step_q <= S_WRITE;
          end else if (job_q.op == SA_OP_ADD) begin
            if (staged_malformed) begin
              status_q <= ST_MALFORMED;
            end else if (!key_loaded) begin
              status_q <= ST_KEY_UNWRAP_FAIL;
            end else begin
              step_q <= S_KEY_REQUEST;
            end
          end else if (!record_valid || record_malformed) begin
            status_q <= ST_MALFORMED;
          end else if (record_open) begin
            status_q <= ST_UNCORRECTABLE;
            step_q   <= S_POISON;
          end else if (!key_loaded) begin
            status_q <= ST_KEY_UNWRAP_FAIL;
          end else begin
            step_q <= S_KEY_REQUEST;
          end
        end

        // A fill goes on to the opened context and the next miss starts
        S_KEY_REQUEST: begin
          if (opened_due) begin
            opened_return_q <= S_KEY_REQUEST;
            step_q <= opened_ok_q ? S_OPENED_WRITE : S_OPENED_FINISH;
          end else if (handoff) begin
            opened_valid_q <= 1'b1;
            opened_result_q <= 1'b0;
            opened_q <= job_q;
            opened_params_q <= params_next;
            opened_word_q <= record_word;
            opened_mark_q <= mark_beat;
            step_q <= S_IDLE;
          end else if (key_request_valid && key_request_ready) begin
            step_q <= S_KEY_WAIT;
          end
        end
        S_KEY_WAIT: begin
          if (key_result_valid) begin
            if (!key_result_ok) begin
              status_q <= ST_KEY_UNWRAP_FAIL;
              step_q   <= S_FINISH;
            end else begin
              write_kind_q <= WRITE_TABLE;
              step_q <= S_WRITE;
            end
          end
        end

        // Table writes, the open mark landing before the entry can be used
        S_WRITE: begin
          if (write_done) begin
            if (write_error) begin
              status_q <= ST_BUS_ERROR;
              step_q   <= S_FINISH;
            end else begin
              step_q <= (write_kind_q == WRITE_TABLE) ? S_UNPOISON : S_FINISH;
            end
          end
        end

        // Open mark, then install. A mark's error comes back through the victim buffer
        // as a failed write-back, and arr_sa_mark_wait releases the miss once the mark
        // is acknowledged.
        S_OPENED_WRITE: begin
          if (write_done) begin
            step_q <= S_OPENED_INSTALL;
          end
        end
        S_OPENED_INSTALL: begin
          if (install_ready) begin
            opened_valid_q <= 1'b0;
            step_q <= opened_return_q;
          end
        end
        S_OPENED_FINISH: begin
          if (opened_finish_taken) begin
            complete_valid <= 1'b1;
            complete_id <= opened_q.id;
            complete_replay <= 1'b0;
            opened_valid_q <= 1'b0;
            step_q <= opened_return_q;
          end
        end

        S_UNPOISON: begin
          if (engine_poison_taken) begin
            step_q <= S_FINISH;
          end
        end

        S_POISON: begin
          if (engine_poison_taken) begin
            step_q <= S_FINISH;
          end
        end

        S_FLUSH_WAIT: begin
          if (!match_pending && !wb_done_valid) begin
            status_q <= !wb_error_q ? ST_SUCCESS :
                        wb_uncorrectable_q ? ST_UNCORRECTABLE : ST_BUS_ERROR;
            step_q <= S_FINISH;
          end
        end

        // Poison updates land before the parked jobs replay
        S_FINISH: begin
          if (finish_taken) begin
            complete_valid <= 1'b1;
            complete_id <= job_q.id;
            complete_replay <= replay_q;
            step_q <= S_IDLE;
          end
        end

        // Flush-all and zeroize walk every entry
        S_SCAN: begin
          evict_entry_q <= scan_entry_q;
          evict_sa_known_q <= 1'b0;
          evict_keep_open_q <= !scan_zeroize_q;
          evict_drop_q <= scan_zeroize_q;
          evict_only_dirty_q <= !scan_zeroize_q;
          return_q <= S_SCAN_NEXT;
          step_q <= S_EVICT;
        end
        S_SCAN_NEXT: begin
          scan_entry_q <= scan_entry_q + 1'b1;
          step_q <= (scan_entry_q == '1) ? S_SCAN_DRAIN : S_SCAN;
        end
        S_SCAN_DRAIN: begin
          if (victim_empty && !wb_done_valid) begin
            if (wb_error_q) begin
              status_q <= wb_uncorrectable_q ? ST_UNCORRECTABLE : ST_BUS_ERROR;
            end
            step_q <= scan_zeroize_q ? S_ZERO_KEYS : S_FINISH;
          end
        end

        S_ZERO_PINS: begin
          if (pins_all_zero) begin
            scan_zeroize_q <= 1'b1;
            scan_entry_q <= '0;
            step_q <= S_SCAN;
          end
        end
        S_ZERO_KEYS: begin
          zeroize_pending_q <= 1'b0;
          scan_zeroize_q <= 1'b0;
          step_q <= S_IDLE;
        end

        // Uncorrectable tag or entry: name the SA from its state word and poison it
        S_REPAIR: begin
          if (evict_poison && engine_poison_taken) begin
            repair_poisoned_q <= 1'b1;
          end
          if (evict_done) begin
            step_q <= S_REPAIR_TAG;
          end
        end
        S_REPAIR_TAG: begin
          step_q <= repair_poisoned_q ? S_REPAIR_CLEAR : S_IDLE;
        end
        S_REPAIR_CLEAR: begin
          if (install_ready) begin
            step_q <= S_IDLE;
          end
        end

        default: step_q <= S_IDLE;
      endcase
    end
  end

endmodule
