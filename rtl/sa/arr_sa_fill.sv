// SA fill path: the miss engine, the victim buffer, their events and the SA stream port
module arr_sa_fill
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
    output logic                               poison_valid,
    input  logic                               poison_ready,
    output logic           [     SA_IDX_W-1:0] poison_index,
    output logic                               poison_value,
    output logic           [   SA_ENTRY_W-1:0] pin_query_entry,
    input  logic                               pin_query_zero,
    input  logic                               pins_all_zero,
    input  logic                               lookup_idle,
    input  logic                               lookup_poison_busy,
    input  logic                               repair_valid,
    input  logic           [   SA_ENTRY_W-1:0] repair_entry,
    output logic                               repair_done,
    input  logic                               lookup_error_valid,
    input  logic           [     SA_IDX_W-1:0] lookup_error_sa,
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
    input  logic                               zeroize,
    output logic                               zeroize_busy,
    output logic                               lookup_stop,
    output logic                               error_valid,
    input  logic                               error_ready,
    output err_event_t                         error,
    output logic                               done_valid,
    input  logic                               done_ready,
    output job_done_t                          done,
    input  logic                               scrub_valid,
    input  logic           [     VICTIM_W+2:0] scrub_word,
    output logic                               scrub_done,
    output logic           [     VICTIM_W+2:0] scrub_done_word,
    output scrub_count_t                       scrub_count,
    output logic                               scrub_double,
    input  logic                               inject_valid,
    input  ecc_inject_t                        inject,
    output logic                               inject_applied,
    output logic                               sa_dma_rd_cmd_valid,
    input  logic                               dma_sa_rd_cmd_ready,
    output dma_cmd_t                           sa_dma_rd_cmd,
    input  logic                               dma_sa_rd_data_valid,
    output logic                               sa_dma_rd_data_ready,
    input  dma_rd_beat_t                       dma_sa_rd_data,
    output logic                               sa_dma_wr_cmd_valid,
    input  logic                               dma_sa_wr_cmd_ready,
    output dma_cmd_t                           sa_dma_wr_cmd,
    output logic                               sa_dma_wr_data_valid,
    input  logic                               dma_sa_wr_data_ready,
    output dma_wr_beat_t                       sa_dma_wr_data,
    input  logic                               dma_sa_wr_resp_valid,
    output logic                               sa_dma_wr_resp_ready,
    input  dma_wr_resp_t                       dma_sa_wr_resp,
    output logic                               sa_dma_mark_cmd_valid,
    input  logic                               dma_sa_mark_cmd_ready,
    output dma_cmd_t                           sa_dma_mark_cmd,
    output logic                               sa_dma_mark_data_valid,
    input  logic                               dma_sa_mark_data_ready,
    output dma_wr_beat_t                       sa_dma_mark_data,
    input  logic                               dma_sa_mark_resp_valid,
    output logic                               sa_dma_mark_resp_ready,
    input  dma_wr_resp_t                       dma_sa_mark_resp
);

  // Engine and events
  logic engine_poison;
  logic [SA_IDX_W-1:0] engine_poison_index;
  logic engine_poison_value;
  logic engine_poison_taken;
  logic engine_error;
  err_event_t engine_error_event;
  logic engine_error_taken;
  logic engine_done_push;
  job_done_t engine_done_next;
  logic engine_done_push_ready;

  // Victim buffer and write port
  logic push_valid;
  logic push_ready;
  logic [SA_IDX_W-1:0] push_sa;
  logic [AXI_DATA_W-1:0] push_data;
  logic push_last;
  logic push_drop;
  logic [SA_IDX_W-1:0] match_sa;
  logic match_pending;
  logic [SA_IDX_W-1:0] ahead_sa;
  logic ahead_pending;
  logic match_current;
  logic [VICTIM_W-1:0] match_slot;
  logic restore_hold;
  logic restore_read;
  logic restore_ready;
  logic [VICTIM_W-1:0] restore_slot;
  logic [2:0] restore_beat;
  logic [AXI_DATA_W-1:0] restore_data;
  logic restore_error;
  logic mark_done_valid;
  logic victim_empty;
  logic wb_done_valid;
  logic [SA_IDX_W-1:0] wb_done_sa;
  logic wb_done_error;
  logic wb_ecc_error;
  logic eng_cmd_valid;
  logic eng_cmd_ready;
  logic eng_cmd_mark;
  logic [SA_IDX_W-1:0] eng_cmd_sa;
  dma_cmd_t eng_cmd;
  logic eng_beat_valid;
  logic eng_beat_ready;
  dma_wr_beat_t eng_beat;
  logic eng_resp_valid;
  logic eng_resp_error;

  // SA stream slices
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  dma_cmd_t rd_cmd;
  logic rd_data_valid;
  logic rd_data_ready;
  dma_rd_beat_t rd_data;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  dma_cmd_t wr_cmd;
  logic wr_data_valid;
  logic wr_data_ready;
  dma_wr_beat_t wr_data;
  logic wr_resp_valid;
  logic wr_resp_ready;
  dma_wr_resp_t wr_resp;
  logic mark_cmd_valid;
  logic mark_cmd_ready;
  dma_cmd_t mark_cmd;
  logic mark_data_valid;
  logic mark_data_ready;
  dma_wr_beat_t mark_data;
  logic mark_resp_valid;
  logic mark_resp_ready;
  dma_wr_resp_t mark_resp;

  arr_sa_engine #(
      .CHACHA_EN(CHACHA_EN)
  ) engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_base          (table_base),
      .miss_valid          (miss_valid),
      .miss                (miss),
      .complete_valid      (complete_valid),
      .complete_id         (complete_id),
      .complete_replay     (complete_replay),
      .tag_write_valid     (tag_write_valid),
      .tag_write_entry     (tag_write_entry),
      .tag_write_tag       (tag_write_tag),
      .poison_valid        (poison_valid),
      .engine_poison       (engine_poison),
      .engine_poison_index (engine_poison_index),
      .engine_poison_value (engine_poison_value),
      .engine_poison_taken (engine_poison_taken),
      .engine_error        (engine_error),
      .engine_error_event  (engine_error_event),
      .engine_error_taken  (engine_error_taken),
      .done_push           (engine_done_push),
      .done_next           (engine_done_next),
      .done_push_ready     (engine_done_push_ready),
      .pin_query_entry     (pin_query_entry),
      .pin_query_zero      (pin_query_zero),
      .pins_all_zero       (pins_all_zero),
      .lookup_idle         (lookup_idle),
      .lookup_poison_busy  (lookup_poison_busy),
      .repair_valid        (repair_valid),
      .repair_entry        (repair_entry),
      .repair_done         (repair_done),
      .install_valid       (install_valid),
      .install_ready       (install_ready),
      .install_entry       (install_entry),
      .install_params      (install_params),
      .install_word        (install_word),
      .install_keys        (install_keys),
      .install_auth        (install_auth),
      .install_state_only  (install_state_only),
      .state_read_valid    (state_read_valid),
      .state_read_ready    (state_read_ready),
      .state_read_entry    (state_read_entry),
      .state_result_valid  (state_result_valid),
      .state_result        (state_result),
      .state_result_error  (state_result_error),
      .window_write_valid  (window_write_valid),
      .window_write_ready  (window_write_ready),
      .window_write_addr   (window_write_addr),
      .window_write_data   (window_write_data),
      .window_read_valid   (window_read_valid),
      .window_read_ready   (window_read_ready),
      .window_read_addr    (window_read_addr),
      .window_result_valid (window_result_valid),
      .window_result       (window_result),
      .window_result_error (window_result_error),
      .store_error_valid   (store_error_valid),
      .store_error_entry   (store_error_entry),
      .key_loaded          (key_loaded),
      .key_request_valid   (key_request_valid),
      .key_request_ready   (key_request_ready),
      .key_request_seal    (key_request_seal),
      .key_request_index   (key_request_index),
      .key_request_key_size(key_request_key_size),
      .key_request_auth    (key_request_auth),
      .key_request_blob    (key_request_blob),
      .key_result_valid    (key_result_valid),
      .key_result_ok       (key_result_ok),
      .key_result_blob     (key_result_blob),
      .key_result_keys     (key_result_keys),
      .key_result_auth     (key_result_auth),
      .key_zeroize         (key_zeroize),
      .push_valid          (push_valid),
      .push_ready          (push_ready),
      .push_sa             (push_sa),
      .push_data           (push_data),
      .push_last           (push_last),
      .push_drop           (push_drop),
      .match_sa            (match_sa),
      .match_pending       (match_pending),
      .mark_done_valid     (mark_done_valid),
      .ahead_sa            (ahead_sa),
      .ahead_pending       (ahead_pending),
      .match_current       (match_current),
      .match_slot          (match_slot),
      .restore_hold        (restore_hold),
      .restore_read        (restore_read),
      .restore_ready       (restore_ready),
      .restore_slot        (restore_slot),
      .restore_beat        (restore_beat),
      .restore_data        (restore_data),
      .restore_error       (restore_error),
      .victim_empty        (victim_empty),
      .wb_done_valid       (wb_done_valid),
      .wb_done_sa          (wb_done_sa),
      .wb_done_error       (wb_done_error),
      .wb_ecc_error        (wb_ecc_error),
      .eng_cmd_valid       (eng_cmd_valid),
      .eng_cmd_mark        (eng_cmd_mark),
      .eng_cmd_sa          (eng_cmd_sa),
      .eng_cmd_ready       (eng_cmd_ready),
      .eng_cmd             (eng_cmd),
      .eng_beat_valid      (eng_beat_valid),
      .eng_beat_ready      (eng_beat_ready),
      .eng_beat            (eng_beat),
      .eng_resp_valid      (eng_resp_valid),
      .eng_resp_error      (eng_resp_error),
      .rd_cmd_valid        (rd_cmd_valid),
      .rd_cmd_ready        (rd_cmd_ready),
      .rd_cmd              (rd_cmd),
      .rd_data_valid       (rd_data_valid),
      .rd_data_ready       (rd_data_ready),
      .rd_data             (rd_data),
      .zeroize             (zeroize),
      .zeroize_busy        (zeroize_busy),
      .lookup_stop         (lookup_stop)
  );

  arr_sa_events events (
      .clk                (clk),
      .rst_n              (rst_n),
      .table_base         (table_base),
      .wb_done_valid      (wb_done_valid),
      .wb_done_sa         (wb_done_sa),
      .wb_done_error      (wb_done_error),
      .engine_poison      (engine_poison),
      .engine_poison_index(engine_poison_index),
      .engine_poison_value(engine_poison_value),
      .engine_poison_taken(engine_poison_taken),
      .poison_valid       (poison_valid),
      .poison_ready       (poison_ready),
      .poison_index       (poison_index),
      .poison_value       (poison_value),
      .lookup_error_valid (lookup_error_valid),
      .lookup_error_sa    (lookup_error_sa),
      .engine_error       (engine_error),
      .engine_error_event (engine_error_event),
      .engine_error_taken (engine_error_taken),
      .error_valid        (error_valid),
      .error_ready        (error_ready),
      .error              (error),
      .done_push          (engine_done_push),
      .done_next          (engine_done_next),
      .done_push_ready    (engine_done_push_ready),
      .done_valid         (done_valid),
      .done_ready         (done_ready),
      .done               (done)
  );

  arr_sa_victim victim (
      .clk            (clk),
      .rst_n          (rst_n),
      .table_base     (table_base),
      .push_valid     (push_valid),
      .push_ready     (push_ready),
      .push_sa        (push_sa),
      .push_data      (push_data),
      .push_last      (push_last),
      .push_drop      (push_drop),
      .match_sa       (match_sa),
      .match_pending  (match_pending),
      .ahead_sa       (ahead_sa),
      .ahead_pending  (ahead_pending),
      .match_current  (match_current),
      .match_slot     (match_slot),
      .restore_hold   (restore_hold),
      .restore_read   (restore_read),
      .restore_ready  (restore_ready),
      .restore_slot   (restore_slot),
      .restore_beat   (restore_beat),
      .restore_data   (restore_data),
      .restore_error  (restore_error),
      .empty          (victim_empty),
      .wb_done_valid  (wb_done_valid),
      .wb_done_sa     (wb_done_sa),
      .wb_done_error  (wb_done_error),
      .wb_ecc_error   (wb_ecc_error),
      .eng_cmd_valid  (eng_cmd_valid),
      .eng_cmd_ready  (eng_cmd_ready),
      .eng_cmd        (eng_cmd),
      .eng_cmd_mark   (eng_cmd_mark),
      .eng_cmd_sa     (eng_cmd_sa),
      .eng_beat_valid (eng_beat_valid),
      .eng_beat_ready (eng_beat_ready),
      .eng_beat       (eng_beat),
      .eng_resp_valid (eng_resp_valid),
      .eng_resp_error (eng_resp_error),
      .mark_done_valid(mark_done_valid),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd         (wr_cmd),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_resp_valid  (wr_resp_valid),
      .wr_resp_ready  (wr_resp_ready),
      .wr_resp        (wr_resp),
      .mark_cmd_valid (mark_cmd_valid),
      .mark_cmd_ready (mark_cmd_ready),
      .mark_cmd       (mark_cmd),
      .mark_data_valid(mark_data_valid),
      .mark_data_ready(mark_data_ready),
      .mark_data      (mark_data),
      .mark_resp_valid(mark_resp_valid),
      .mark_resp_ready(mark_resp_ready),
      .mark_resp      (mark_resp),
      .scrub_valid    (scrub_valid),
      .scrub_word     (scrub_word),
      .scrub_done     (scrub_done),
      .scrub_done_word(scrub_done_word),
      .scrub_count    (scrub_count),
      .scrub_double   (scrub_double),
      .inject_valid   (inject_valid),
      .inject         (inject),
      .inject_applied (inject_applied)
  );

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) rd_cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_cmd_valid),
      .in_ready (rd_cmd_ready),
      .in_data  (rd_cmd),
      .out_valid(sa_dma_rd_cmd_valid),
      .out_ready(dma_sa_rd_cmd_ready),
      .out_data (sa_dma_rd_cmd)
  );

  arr_reg_slice #(
      .T(dma_rd_beat_t)
  ) rd_data_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_sa_rd_data_valid),
      .in_ready (sa_dma_rd_data_ready),
      .in_data  (dma_sa_rd_data),
      .out_valid(rd_data_valid),
      .out_ready(rd_data_ready),
      .out_data (rd_data)
  );

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) wr_cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_cmd_valid),
      .in_ready (wr_cmd_ready),
      .in_data  (wr_cmd),
      .out_valid(sa_dma_wr_cmd_valid),
      .out_ready(dma_sa_wr_cmd_ready),
      .out_data (sa_dma_wr_cmd)
  );

  arr_reg_slice #(
      .T(dma_wr_beat_t)
  ) wr_data_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_data_valid),
      .in_ready (wr_data_ready),
      .in_data  (wr_data),
      .out_valid(sa_dma_wr_data_valid),
      .out_ready(dma_sa_wr_data_ready),
      .out_data (sa_dma_wr_data)
  );

  arr_reg_slice #(
      .T(dma_wr_resp_t)
  ) wr_resp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_sa_wr_resp_valid),
      .in_ready (sa_dma_wr_resp_ready),
      .in_data  (dma_sa_wr_resp),
      .out_valid(wr_resp_valid),
      .out_ready(wr_resp_ready),
      .out_data (wr_resp)
  );

  arr_reg_slice #(
      .T(dma_cmd_t)
  ) mark_cmd_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mark_cmd_valid),
      .in_ready (mark_cmd_ready),
      .in_data  (mark_cmd),
      .out_valid(sa_dma_mark_cmd_valid),
      .out_ready(dma_sa_mark_cmd_ready),
      .out_data (sa_dma_mark_cmd)
  );

  arr_reg_slice #(
      .T(dma_wr_beat_t)
  ) mark_data_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mark_data_valid),
      .in_ready (mark_data_ready),
      .in_data  (mark_data),
      .out_valid(sa_dma_mark_data_valid),
      .out_ready(dma_sa_mark_data_ready),
      .out_data (sa_dma_mark_data)
  );

  arr_reg_slice #(
      .T(dma_wr_resp_t)
  ) mark_resp_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_sa_mark_resp_valid),
      .in_ready (sa_dma_mark_resp_ready),
      .in_data  (dma_sa_mark_resp),
      .out_valid(mark_resp_valid),
      .out_ready(mark_resp_ready),
      .out_data (mark_resp)
  );

endmodule
