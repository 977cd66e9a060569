// ESP engine. Pinned hits wait in the queue of their dispatch class, fetch their packet headers,
// pass the per-SA dispatch (sequence numbers, lifetimes, the replay pre-check and ESN
// inference, state write-back) and go to a lane of their class, whose ingress and egress build
// or strip the ESP framing. Inbound results wait for their SA's earlier jobs in the commit order
// and come back through dispatch to be judged against the window, and every job completes once.
module arr_esp
  import arr_pkg::*;
  import arr_esp_pkg::*;
  import arr_chacha_pkg::chacha_lane_in_t;
  import arr_hash_pkg::hash_open_t;
  import arr_hash_pkg::hash_chunk_t;
  import arr_hash_pkg::hash_result_t;
  import arr_hash_pkg::CONTEXT_W;
#(
    parameter int unsigned NUM_JOBS  = NUM_JOBS_MAX,
    parameter bit          CHACHA_EN = 1'b1
) (
    input  logic                                              clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                              sched_esp_job_valid,
    input  logic            [      JOB_W-1:0]                 sched_esp_job_id,
    input  esp_job_t                                          sched_esp_job,
    input  logic                                              sa_esp_hit_valid,
    output logic                                              esp_sa_hit_ready,
    input  sa_hit_t                                           sa_esp_hit,
    output logic                                              esp_sa_state_rd_valid,
    output logic            [ SA_ENTRY_W-1:0]                 esp_sa_state_rd_entry,
    input  logic                                              sa_esp_state_rd_valid,
    input  sa_params_t                                        sa_esp_params,
    input  sa_state_t                                         sa_esp_state,
    input  sa_window_t                                        sa_esp_window,
    input  logic                                              sa_esp_state_error,
    output logic                                              esp_sa_state_wr_valid,
    output logic            [ SA_ENTRY_W-1:0]                 esp_sa_state_wr_entry,
    output sa_state_t                                         esp_sa_state_wr,
    output logic                                              esp_sa_window_wr_valid,
    output sa_window_t                                        esp_sa_window_wr,
    output logic            [  NUM_LANES-1:0]                 esp_sa_key_rd_valid,
    output logic            [  NUM_LANES-1:0][SA_ENTRY_W-1:0] esp_sa_key_rd_entry,
    input  logic            [  NUM_LANES-1:0]                 sa_esp_key_valid,
    input  sa_keys_t        [  NUM_LANES-1:0]                 sa_esp_keys,
    input  logic            [  NUM_LANES-1:0]                 sa_esp_key_error,
    output logic                                              esp_sa_unpin_valid,
    output logic            [ SA_ENTRY_W-1:0]                 esp_sa_unpin_entry,
    output logic            [  NUM_LANES-1:0]                 esp_lane_valid,
    input  logic            [  NUM_LANES-1:0]                 lane_esp_ready,
    output lane_in_t        [  NUM_LANES-1:0]                 esp_lane_block,
    input  logic            [  NUM_LANES-1:0]                 lane_esp_valid,
    output logic            [  NUM_LANES-1:0]                 esp_lane_ready,
    input  lane_out_t       [  NUM_LANES-1:0]                 lane_esp_block,
    output logic            [  NUM_LANES-1:0]                 esp_lane_hmac_valid,
    output lane_in_t                                          esp_lane_hmac_block,
    input  logic            [  NUM_LANES-1:0]                 lane_esp_hmac_valid,
    input  lane_out_t       [  NUM_LANES-1:0]                 lane_esp_hmac_block,
    output logic                                              esp_chacha_valid,
    input  logic                                              chacha_esp_ready,
    output chacha_lane_in_t                                   esp_chacha_block,
    input  logic                                              chacha_esp_valid,
    output logic                                              esp_chacha_ready,
    input  lane_out_t                                         chacha_esp_block,
    output logic                                              esp_dma_hdr_cmd_valid,
    input  logic                                              dma_esp_hdr_cmd_ready,
    output dma_cmd_t                                          esp_dma_hdr_cmd,
    input  logic                                              dma_esp_hdr_data_valid,
    output logic                                              esp_dma_hdr_data_ready,
    input  dma_rd_beat_t                                      dma_esp_hdr_data,
    output logic            [NUM_FRAMERS-1:0]                 esp_dma_rd_cmd_valid,
    input  logic            [NUM_FRAMERS-1:0]                 dma_esp_rd_cmd_ready,
    output dma_cmd_t        [NUM_FRAMERS-1:0]                 esp_dma_rd_cmd,
    input  logic            [NUM_FRAMERS-1:0]                 dma_esp_rd_data_valid,
    output logic            [NUM_FRAMERS-1:0]                 esp_dma_rd_data_ready,
    input  dma_rd_beat_t    [NUM_FRAMERS-1:0]                 dma_esp_rd_data,
    output logic            [NUM_FRAMERS-1:0]                 esp_dma_wr_cmd_valid,
    input  logic            [NUM_FRAMERS-1:0]                 dma_esp_wr_cmd_ready,
    output dma_cmd_t        [NUM_FRAMERS-1:0]                 esp_dma_wr_cmd,
    output logic            [NUM_FRAMERS-1:0]                 esp_dma_wr_data_valid,
    input  logic            [NUM_FRAMERS-1:0]                 dma_esp_wr_data_ready,
    output dma_wr_beat_t    [NUM_FRAMERS-1:0]                 esp_dma_wr_data,
    input  logic            [NUM_FRAMERS-1:0]                 dma_esp_wr_resp_valid,
    output logic            [NUM_FRAMERS-1:0]                 esp_dma_wr_resp_ready,
    input  dma_wr_resp_t    [NUM_FRAMERS-1:0]                 dma_esp_wr_resp,
    output logic                                              esp_sched_done_valid,
    input  logic                                              sched_esp_done_ready,
    output job_done_t                                         esp_sched_done,
    output logic                                              esp_host_sa_irq_valid,
    input  logic                                              host_esp_sa_irq_ready,
    output logic            [   SA_IDX_W-1:0]                 esp_host_sa_irq_sa,
    output logic                                              esp_host_err_valid,
    output err_event_t                                        esp_host_err,
    output logic                                              esp_sa_auth_rd_valid,
    output logic            [ SA_ENTRY_W-1:0]                 esp_sa_auth_rd_entry,
    input  logic                                              sa_esp_auth_valid,
    input  sa_auth_t                                          sa_esp_auth,
    input  logic                                              sa_esp_auth_error,
    output logic                                              esp_hash_open_valid,
    input  logic                                              hash_esp_open_ready,
    input  logic            [  CONTEXT_W-1:0]                 hash_esp_open_context,
    output hash_open_t                                        esp_hash_open,
    output logic                                              lane_hash_chunk_valid,
    input  logic                                              hash_lane_chunk_ready,
    output hash_chunk_t                                       lane_hash_chunk,
    input  logic            [   CONTEXTS-1:0]                 hash_lane_room,
    input  logic                                              hash_esp_result_valid,
    output logic                                              esp_hash_result_ready,
    input  hash_result_t                                      hash_esp_result,
    input  logic                                              drbg_esp_rand_valid,
    output logic                                              esp_drbg_rand_ready,
    input  rand_word_t                                        drbg_esp_rand_word
);

  // Class queues
  logic classes_fetch_valid;
  logic fetch_classes_ready;
  sa_hit_t classes_fetch_hit;
  logic dispatch_release_valid;
  esp_class_e dispatch_release_class;
  logic [NUM_CLASSES-1:0] dispatch_select_valid;
  logic [NUM_CLASSES-1:0] select_dispatch_ready;
  // The ChaCha class queue stays empty and unread in the build without the lane
  /* verilator lint_off UNUSEDSIGNAL */
  esp_dispatched_t [NUM_CLASSES-1:0] dispatch_select_job;
  /* verilator lint_on UNUSEDSIGNAL */

  arr_esp_classes #(
      .NUM_JOBS (NUM_JOBS),
      .CHACHA_EN(CHACHA_EN)
  ) classes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sa_esp_hit_valid      (sa_esp_hit_valid),
      .esp_sa_hit_ready      (esp_sa_hit_ready),
      .sa_esp_hit            (sa_esp_hit),
      .classes_fetch_valid   (classes_fetch_valid),
      .fetch_classes_ready   (fetch_classes_ready),
      .classes_fetch_hit     (classes_fetch_hit),
      .dispatch_release_valid(dispatch_release_valid),
      .dispatch_release_class(dispatch_release_class),
      .select_release_valid  (dispatch_select_valid & select_dispatch_ready)
  );

  // Header fetch and parse
  logic fetch_parse_valid;
  logic parse_fetch_ready;
  esp_fetched_t fetch_parse_job;
  logic parse_dispatch_valid;
  logic dispatch_parse_ready;
  esp_parsed_t parse_dispatch_job;

  arr_esp_hdr_fetch #(
      .NUM_JOBS(NUM_JOBS)
  ) hdr_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_esp_job_valid   (sched_esp_job_valid),
      .sched_esp_job_id      (sched_esp_job_id),
      .sched_esp_job         (sched_esp_job),
      .sa_esp_hit_valid      (classes_fetch_valid),
      .esp_sa_hit_ready      (fetch_classes_ready),
      .sa_esp_hit            (classes_fetch_hit),
      .esp_dma_hdr_cmd_valid (esp_dma_hdr_cmd_valid),
      .dma_esp_hdr_cmd_ready (dma_esp_hdr_cmd_ready),
      .esp_dma_hdr_cmd       (esp_dma_hdr_cmd),
      .dma_esp_hdr_data_valid(dma_esp_hdr_data_valid),
      .esp_dma_hdr_data_ready(esp_dma_hdr_data_ready),
      .dma_esp_hdr_data      (dma_esp_hdr_data),
      .fetch_parse_valid     (fetch_parse_valid),
      .parse_fetch_ready     (parse_fetch_ready),
      .fetch_parse_job       (fetch_parse_job)
  );

  arr_esp_parse parse (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_parse_valid   (fetch_parse_valid),
      .parse_fetch_ready   (parse_fetch_ready),
      .fetch_parse_job     (fetch_parse_job),
      .parse_dispatch_valid(parse_dispatch_valid),
      .dispatch_parse_ready(dispatch_parse_ready),
      .parse_dispatch_job  (parse_dispatch_job)
  );

  // Dispatch
  logic commit_dispatch_valid;
  logic dispatch_commit_ready;
  esp_parsed_t commit_dispatch_job;
  logic dispatch_finish_valid;
  logic finish_dispatch_ready;
  esp_lane_done_t dispatch_finish_job;
  logic dispatch_commit_link_valid;
  esp_commit_link_t dispatch_commit_link;
  logic dispatch_reject_valid;
  logic reject_dispatch_ready;
  esp_lane_done_t dispatch_reject_job;

  arr_esp_dispatch #(
      .CHACHA_EN(CHACHA_EN)
  ) dispatch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .parse_dispatch_valid      (parse_dispatch_valid),
      .dispatch_parse_ready      (dispatch_parse_ready),
      .parse_dispatch_job        (parse_dispatch_job),
      .commit_dispatch_valid     (commit_dispatch_valid),
      .dispatch_commit_ready     (dispatch_commit_ready),
      .commit_dispatch_job       (commit_dispatch_job),
      .esp_sa_state_rd_valid     (esp_sa_state_rd_valid),
      .esp_sa_state_rd_entry     (esp_sa_state_rd_entry),
      .sa_esp_state_rd_valid     (sa_esp_state_rd_valid),
      .sa_esp_params             (sa_esp_params),
      .sa_esp_state              (sa_esp_state),
      .sa_esp_state_error        (sa_esp_state_error),
      .sa_esp_window             (sa_esp_window),
      .esp_sa_state_wr_valid     (esp_sa_state_wr_valid),
      .esp_sa_state_wr_entry     (esp_sa_state_wr_entry),
      .esp_sa_state_wr           (esp_sa_state_wr),
      .esp_sa_window_wr_valid    (esp_sa_window_wr_valid),
      .esp_sa_window_wr          (esp_sa_window_wr),
      .dispatch_commit_link_valid(dispatch_commit_link_valid),
      .dispatch_commit_link      (dispatch_commit_link),
      .dispatch_reject_valid     (dispatch_reject_valid),
      .reject_dispatch_ready     (reject_dispatch_ready),
      .dispatch_reject_job       (dispatch_reject_job),
      .dispatch_select_valid     (dispatch_select_valid),
      .select_dispatch_ready     (select_dispatch_ready),
      .dispatch_select_job       (dispatch_select_job),
      .dispatch_release_valid    (dispatch_release_valid),
      .dispatch_release_class    (dispatch_release_class),
      .dispatch_finish_valid     (dispatch_finish_valid),
      .finish_dispatch_ready     (finish_dispatch_ready),
      .dispatch_finish_job       (dispatch_finish_job),
      .esp_host_sa_irq_valid     (esp_host_sa_irq_valid),
      .host_esp_sa_irq_ready     (host_esp_sa_irq_ready),
      .esp_host_sa_irq_sa        (esp_host_sa_irq_sa)
  );

  // GCM lane selection by queued bytes
  logic [NUM_LANES-1:0][QUEUE_BYTES_W-1:0] queued_bytes;
  logic [NUM_LANES-1:0] select_ingress_valid;
  logic [NUM_LANES-1:0] ingress_select_ready;
  logic [NUM_LANES-1:0] dequeue_valid;
  logic [NUM_LANES-1:0][LEN_W-1:0] dequeue_bytes;
  logic [LANE_W-1:0] lane_choice;

  always_comb begin
    lane_choice = (queued_bytes[1] < queued_bytes[0]) ? LANE_W'(1) : LANE_W'(0);
    if (!ingress_select_ready[lane_choice]) begin
      lane_choice = ~lane_choice;
    end
    select_ingress_valid = '0;
    select_ingress_valid[lane_choice] = dispatch_select_valid[CLASS_GCM];
  end

  assign select_dispatch_ready[CLASS_GCM] = ingress_select_ready[lane_choice];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_bytes <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        queued_bytes[lane] <= queued_bytes[lane] +
            ((select_ingress_valid[lane] && ingress_select_ready[lane]) ?
             QUEUE_BYTES_W'(dispatch_select_job[CLASS_GCM].text_len) : '0) -
            (dequeue_valid[lane] ? QUEUE_BYTES_W'(dequeue_bytes[lane]) : '0);
      end
    end
  end

  // Key ports. The last AES lane shares its port with the ChaCha framer, which asks for one
  // key per packet, because a third copy of the key RAM would cost far more than the odd cycle.
  localparam int unsigned KEY_SHARED = NUM_LANES - 1;
  localparam int unsigned KEY_HMAC = 0;

  logic [NUM_FRAMERS-1:0] key_request;
  logic [NUM_FRAMERS-1:0] key_grant;
  logic [NUM_FRAMERS-1:0] framer_key_rd_valid;
  logic [NUM_FRAMERS-1:0][SA_ENTRY_W-1:0] framer_key_rd_entry;
  logic [NUM_FRAMERS-1:0] key_framer_valid;
  sa_keys_t [NUM_FRAMERS-1:0] key_framer_keys;
  logic [NUM_FRAMERS-1:0] key_framer_error;

  for (genvar lane = KEY_HMAC + 1; lane < KEY_SHARED; lane++) begin : gen_key_port
    assign key_grant[lane] = 1'b1;
    assign esp_sa_key_rd_valid[lane] = framer_key_rd_valid[lane];
    assign esp_sa_key_rd_entry[lane] = framer_key_rd_entry[lane];
    assign key_framer_valid[lane] = sa_esp_key_valid[lane];
    assign key_framer_keys[lane] = sa_esp_keys[lane];
    assign key_framer_error[lane] = sa_esp_key_error[lane];
  end

  // The HMAC framer shares the first lane's key port in the same way
  begin : gen_key_hmac
    logic [1:0] share_request;
    logic [1:0] share_grant;
    logic share_any;
    // The grant vector is used directly
    /* verilator lint_off UNUSEDSIGNAL */
    logic share_index;
    /* verilator lint_on UNUSEDSIGNAL */
    logic owner_valid;
    logic owner_hmac;
    // The owner FIFO never fills, because the SA answers within SA_PORT_LATENCY cycles
    /* verilator lint_off UNUSEDSIGNAL */
    logic owner_in_ready;
    logic [$clog2(SA_PORT_LATENCY+2)-1:0] owner_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign share_request = {key_request[FRAMER_HMAC], key_request[KEY_HMAC]};

    arr_rr_arb #(
        .N(2)
    ) key_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (share_request),
        .advance    (share_any),
        .grant      (share_grant),
        .grant_index(share_index),
        .grant_valid(share_any)
    );

    assign key_grant[KEY_HMAC] = share_grant[0];
    assign key_grant[FRAMER_HMAC] = share_grant[1];

    assign esp_sa_key_rd_valid[KEY_HMAC] = framer_key_rd_valid[KEY_HMAC] ||
        framer_key_rd_valid[FRAMER_HMAC];
    assign esp_sa_key_rd_entry[KEY_HMAC] = framer_key_rd_valid[FRAMER_HMAC] ?
        framer_key_rd_entry[FRAMER_HMAC] : framer_key_rd_entry[KEY_HMAC];

    arr_fifo #(
        .T    (logic),
        .DEPTH(SA_PORT_LATENCY + 1)
    ) owner_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (esp_sa_key_rd_valid[KEY_HMAC]),
        .in_ready (owner_in_ready),
        .in_data  (framer_key_rd_valid[FRAMER_HMAC]),
        .out_valid(owner_valid),
        .out_ready(sa_esp_key_valid[KEY_HMAC]),
        .out_data (owner_hmac),
        .count    (owner_count)
    );

    assign key_framer_valid[KEY_HMAC] = sa_esp_key_valid[KEY_HMAC] && owner_valid && !owner_hmac;
    assign key_framer_valid[FRAMER_HMAC] = sa_esp_key_valid[KEY_HMAC] && owner_valid && owner_hmac;
    assign key_framer_keys[KEY_HMAC] = sa_esp_keys[KEY_HMAC];
    assign key_framer_keys[FRAMER_HMAC] = sa_esp_keys[KEY_HMAC];
    assign key_framer_error[KEY_HMAC] = sa_esp_key_error[KEY_HMAC];
    assign key_framer_error[FRAMER_HMAC] = sa_esp_key_error[KEY_HMAC];
  end

  if (CHACHA_EN) begin : gen_key_shared
    logic [1:0] share_request;
    logic [1:0] share_grant;
    logic share_any;
    // The grant vector is used directly
    /* verilator lint_off UNUSEDSIGNAL */
    logic share_index;
    /* verilator lint_on UNUSEDSIGNAL */
    logic owner_valid;
    logic owner_chacha;
    // The owner FIFO never fills, because the SA answers within SA_PORT_LATENCY cycles
    /* verilator lint_off UNUSEDSIGNAL */
    logic owner_in_ready;
    logic [$clog2(SA_PORT_LATENCY+2)-1:0] owner_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign share_request = {key_request[FRAMER_CHACHA], key_request[KEY_SHARED]};

    arr_rr_arb #(
        .N(2)
    ) key_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (share_request),
        .advance    (share_any),
        .grant      (share_grant),
        .grant_index(share_index),
        .grant_valid(share_any)
    );

    assign key_grant[KEY_SHARED] = share_grant[0];
    assign key_grant[FRAMER_CHACHA] = share_grant[1];

    // Reads leave the framers one cycle after their grant, so they never meet
    assign esp_sa_key_rd_valid[KEY_SHARED] = framer_key_rd_valid[KEY_SHARED] ||
        framer_key_rd_valid[FRAMER_CHACHA];
    assign esp_sa_key_rd_entry[KEY_SHARED] = framer_key_rd_valid[FRAMER_CHACHA] ?
        framer_key_rd_entry[FRAMER_CHACHA] : framer_key_rd_entry[KEY_SHARED];

    arr_fifo #(
        .T    (logic),
        .DEPTH(SA_PORT_LATENCY + 1)
    ) owner_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (esp_sa_key_rd_valid[KEY_SHARED]),
        .in_ready (owner_in_ready),
        .in_data  (framer_key_rd_valid[FRAMER_CHACHA]),
        .out_valid(owner_valid),
        .out_ready(sa_esp_key_valid[KEY_SHARED]),
        .out_data (owner_chacha),
        .count    (owner_count)
    );

    assign key_framer_valid[KEY_SHARED] = sa_esp_key_valid[KEY_SHARED] && owner_valid &&
        !owner_chacha;
    assign key_framer_valid[FRAMER_CHACHA] = sa_esp_key_valid[KEY_SHARED] && owner_valid &&
        owner_chacha;
    assign key_framer_keys[KEY_SHARED] = sa_esp_keys[KEY_SHARED];
    assign key_framer_keys[FRAMER_CHACHA] = sa_esp_keys[KEY_SHARED];
    assign key_framer_error[KEY_SHARED] = sa_esp_key_error[KEY_SHARED];
    assign key_framer_error[FRAMER_CHACHA] = sa_esp_key_error[KEY_SHARED];
  end else begin : gen_key_alone
    assign key_grant[KEY_SHARED] = 1'b1;
    assign key_grant[FRAMER_CHACHA] = 1'b0;
    assign esp_sa_key_rd_valid[KEY_SHARED] = framer_key_rd_valid[KEY_SHARED];
    assign esp_sa_key_rd_entry[KEY_SHARED] = framer_key_rd_entry[KEY_SHARED];
    assign key_framer_valid[KEY_SHARED] = sa_esp_key_valid[KEY_SHARED];
    assign key_framer_valid[FRAMER_CHACHA] = 1'b0;
    assign key_framer_keys[KEY_SHARED] = sa_esp_keys[KEY_SHARED];
    assign key_framer_keys[FRAMER_CHACHA] = '0;
    assign key_framer_error[KEY_SHARED] = sa_esp_key_error[KEY_SHARED];
    assign key_framer_error[FRAMER_CHACHA] = 1'b0;
  end

  // Framer pair per lane
  logic [NUM_FRAMERS-1:0] egress_done_valid;
  logic [NUM_FRAMERS-1:0] done_egress_ready;
  esp_lane_done_t [NUM_FRAMERS-1:0] egress_done_job;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    logic ingress_egress_valid;
    logic egress_ingress_ready;
    esp_dispatched_t ingress_egress_job;
    logic [LANE_PACKET_W-1:0] ingress_egress_packet;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_read_error;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_key_error;
    // Only the HMAC framer draws random IVs
    /* verilator lint_off UNUSEDSIGNAL */
    logic rand_unused_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    arr_esp_ingress ingress (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .select_ingress_valid        (select_ingress_valid[lane]),
        .ingress_select_ready        (ingress_select_ready[lane]),
        .select_ingress_job          (dispatch_select_job[CLASS_GCM]),
        .ingress_select_dequeue_valid(dequeue_valid[lane]),
        .ingress_select_dequeue_bytes(dequeue_bytes[lane]),
        .esp_dma_rd_cmd_valid        (esp_dma_rd_cmd_valid[lane]),
        .dma_esp_rd_cmd_ready        (dma_esp_rd_cmd_ready[lane]),
        .esp_dma_rd_cmd              (esp_dma_rd_cmd[lane]),
        .dma_esp_rd_data_valid       (dma_esp_rd_data_valid[lane]),
        .esp_dma_rd_data_ready       (esp_dma_rd_data_ready[lane]),
        .dma_esp_rd_data             (dma_esp_rd_data[lane]),
        .ingress_key_request         (key_request[lane]),
        .key_ingress_grant           (key_grant[lane]),
        .esp_sa_key_rd_valid         (framer_key_rd_valid[lane]),
        .esp_sa_key_rd_entry         (framer_key_rd_entry[lane]),
        .sa_esp_key_valid            (key_framer_valid[lane]),
        .sa_esp_keys                 (key_framer_keys[lane]),
        .sa_esp_key_error            (key_framer_error[lane]),
        .drbg_ingress_rand_valid     (1'b0),
        .ingress_drbg_rand_ready     (rand_unused_ready),
        .drbg_ingress_rand_word      ('0),
        .esp_lane_valid              (esp_lane_valid[lane]),
        .lane_esp_ready              (lane_esp_ready[lane]),
        .esp_lane_block              (esp_lane_block[lane]),
        .ingress_egress_valid        (ingress_egress_valid),
        .egress_ingress_ready        (egress_ingress_ready),
        .ingress_egress_job          (ingress_egress_job),
        .ingress_egress_packet       (ingress_egress_packet),
        .ingress_egress_read_error   (ingress_egress_read_error),
        .ingress_egress_key_error    (ingress_egress_key_error)
    );

    arr_esp_egress egress (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .ingress_egress_valid     (ingress_egress_valid),
        .egress_ingress_ready     (egress_ingress_ready),
        .ingress_egress_job       (ingress_egress_job),
        .ingress_egress_packet    (ingress_egress_packet),
        .ingress_egress_read_error(ingress_egress_read_error),
        .ingress_egress_key_error (ingress_egress_key_error),
        .lane_egress_state_error  ('0),
        .lane_esp_valid           (lane_esp_valid[lane]),
        .esp_lane_ready           (esp_lane_ready[lane]),
        .lane_esp_block           (lane_esp_block[lane]),
        .esp_dma_wr_cmd_valid     (esp_dma_wr_cmd_valid[lane]),
        .dma_esp_wr_cmd_ready     (dma_esp_wr_cmd_ready[lane]),
        .esp_dma_wr_cmd           (esp_dma_wr_cmd[lane]),
        .esp_dma_wr_data_valid    (esp_dma_wr_data_valid[lane]),
        .dma_esp_wr_data_ready    (dma_esp_wr_data_ready[lane]),
        .esp_dma_wr_data          (esp_dma_wr_data[lane]),
        .dma_esp_wr_resp_valid    (dma_esp_wr_resp_valid[lane]),
        .esp_dma_wr_resp_ready    (esp_dma_wr_resp_ready[lane]),
        .dma_esp_wr_resp          (dma_esp_wr_resp[lane]),
        .egress_done_valid        (egress_done_valid[lane]),
        .done_egress_ready        (done_egress_ready[lane]),
        .egress_done_job          (egress_done_job[lane])
    );
  end

  // ChaCha20-Poly1305 framer pair on the LANE2 stream
  if (CHACHA_EN) begin : gen_chacha
    logic ingress_egress_valid;
    logic egress_ingress_ready;
    esp_dispatched_t ingress_egress_job;
    logic [LANE_PACKET_W-1:0] ingress_egress_packet;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_read_error;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_key_error;
    // The ChaCha lane needs no GHASH powers, key size or queued-byte count
    /* verilator lint_off UNUSEDSIGNAL */
    lane_in_t chacha_block;
    logic dequeue_unused_valid;
    logic [LEN_W-1:0] dequeue_unused_bytes;
    logic rand_unused_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    arr_esp_ingress ingress (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .select_ingress_valid        (dispatch_select_valid[CLASS_CHACHA]),
        .ingress_select_ready        (select_dispatch_ready[CLASS_CHACHA]),
        .select_ingress_job          (dispatch_select_job[CLASS_CHACHA]),
        .ingress_select_dequeue_valid(dequeue_unused_valid),
        .ingress_select_dequeue_bytes(dequeue_unused_bytes),
        .esp_dma_rd_cmd_valid        (esp_dma_rd_cmd_valid[FRAMER_CHACHA]),
        .dma_esp_rd_cmd_ready        (dma_esp_rd_cmd_ready[FRAMER_CHACHA]),
        .esp_dma_rd_cmd              (esp_dma_rd_cmd[FRAMER_CHACHA]),
        .dma_esp_rd_data_valid       (dma_esp_rd_data_valid[FRAMER_CHACHA]),
        .esp_dma_rd_data_ready       (esp_dma_rd_data_ready[FRAMER_CHACHA]),
        .dma_esp_rd_data             (dma_esp_rd_data[FRAMER_CHACHA]),
        .ingress_key_request         (key_request[FRAMER_CHACHA]),
        .key_ingress_grant           (key_grant[FRAMER_CHACHA]),
        .esp_sa_key_rd_valid         (framer_key_rd_valid[FRAMER_CHACHA]),
        .esp_sa_key_rd_entry         (framer_key_rd_entry[FRAMER_CHACHA]),
        .sa_esp_key_valid            (key_framer_valid[FRAMER_CHACHA]),
        .sa_esp_keys                 (key_framer_keys[FRAMER_CHACHA]),
        .sa_esp_key_error            (key_framer_error[FRAMER_CHACHA]),
        .drbg_ingress_rand_valid     (1'b0),
        .ingress_drbg_rand_ready     (rand_unused_ready),
        .drbg_ingress_rand_word      ('0),
        .esp_lane_valid              (esp_chacha_valid),
        .lane_esp_ready              (chacha_esp_ready),
        .esp_lane_block              (chacha_block),
        .ingress_egress_valid        (ingress_egress_valid),
        .egress_ingress_ready        (egress_ingress_ready),
        .ingress_egress_job          (ingress_egress_job),
        .ingress_egress_packet       (ingress_egress_packet),
        .ingress_egress_read_error   (ingress_egress_read_error),
        .ingress_egress_key_error    (ingress_egress_key_error)
    );

    // The nonce is the salt and IV, which lead the GCM counter block
    always_comb begin
      esp_chacha_block = '0;
      esp_chacha_block.op = chacha_block.op;
      esp_chacha_block.first = chacha_block.first;
      esp_chacha_block.last = chacha_block.last;
      esp_chacha_block.inbound = chacha_block.inbound;
      esp_chacha_block.bytes = chacha_block.bytes;
      esp_chacha_block.data = chacha_block.data;
      esp_chacha_block.key = chacha_block.key;
      esp_chacha_block.nonce = chacha_block.counter[127:32];
      esp_chacha_block.icv = chacha_block.icv;
      esp_chacha_block.packet = chacha_block.packet;
    end

    arr_esp_egress egress (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .ingress_egress_valid     (ingress_egress_valid),
        .egress_ingress_ready     (egress_ingress_ready),
        .ingress_egress_job       (ingress_egress_job),
        .ingress_egress_packet    (ingress_egress_packet),
        .ingress_egress_read_error(ingress_egress_read_error),
        .ingress_egress_key_error (ingress_egress_key_error),
        .lane_egress_state_error  ('0),
        .lane_esp_valid           (chacha_esp_valid),
        .esp_lane_ready           (esp_chacha_ready),
        .lane_esp_block           (chacha_esp_block),
        .esp_dma_wr_cmd_valid     (esp_dma_wr_cmd_valid[FRAMER_CHACHA]),
        .dma_esp_wr_cmd_ready     (dma_esp_wr_cmd_ready[FRAMER_CHACHA]),
        .esp_dma_wr_cmd           (esp_dma_wr_cmd[FRAMER_CHACHA]),
        .esp_dma_wr_data_valid    (esp_dma_wr_data_valid[FRAMER_CHACHA]),
        .dma_esp_wr_data_ready    (dma_esp_wr_data_ready[FRAMER_CHACHA]),
        .esp_dma_wr_data          (esp_dma_wr_data[FRAMER_CHACHA]),
        .dma_esp_wr_resp_valid    (dma_esp_wr_resp_valid[FRAMER_CHACHA]),
        .esp_dma_wr_resp_ready    (esp_dma_wr_resp_ready[FRAMER_CHACHA]),
        .dma_esp_wr_resp          (dma_esp_wr_resp[FRAMER_CHACHA]),
        .egress_done_valid        (egress_done_valid[FRAMER_CHACHA]),
        .done_egress_ready        (done_egress_ready[FRAMER_CHACHA]),
        .egress_done_job          (egress_done_job[FRAMER_CHACHA])
    );
  end else begin : gen_no_chacha
    // Inputs of the absent framer pair, and key requests that need no arbiter
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_chacha;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_chacha = chacha_esp_valid ^ (^chacha_esp_block) ^
        dma_esp_rd_data_valid[FRAMER_CHACHA] ^ (^dma_esp_rd_data[FRAMER_CHACHA]) ^
        dma_esp_wr_resp_valid[FRAMER_CHACHA] ^ (^dma_esp_wr_resp[FRAMER_CHACHA]) ^
        key_request[FRAMER_CHACHA] ^ key_request[KEY_SHARED] ^ key_grant[FRAMER_CHACHA] ^
        key_framer_valid[FRAMER_CHACHA] ^ (^key_framer_keys[FRAMER_CHACHA]) ^
        key_framer_error[FRAMER_CHACHA] ^ done_egress_ready[FRAMER_CHACHA];
    assign select_dispatch_ready[CLASS_CHACHA] = 1'b1;
    assign key_request[FRAMER_CHACHA] = 1'b0;
    assign framer_key_rd_valid[FRAMER_CHACHA] = 1'b0;
    assign framer_key_rd_entry[FRAMER_CHACHA] = '0;
    assign esp_chacha_valid = 1'b0;
    assign esp_chacha_block = '0;
    assign esp_chacha_ready = 1'b1;
    assign esp_dma_rd_cmd_valid[FRAMER_CHACHA] = 1'b0;
    assign esp_dma_rd_cmd[FRAMER_CHACHA] = '0;
    assign esp_dma_rd_data_ready[FRAMER_CHACHA] = 1'b1;
    assign esp_dma_wr_cmd_valid[FRAMER_CHACHA] = 1'b0;
    assign esp_dma_wr_cmd[FRAMER_CHACHA] = '0;
    assign esp_dma_wr_data_valid[FRAMER_CHACHA] = 1'b0;
    assign esp_dma_wr_data[FRAMER_CHACHA] = '0;
    assign esp_dma_wr_resp_ready[FRAMER_CHACHA] = 1'b1;
    assign egress_done_valid[FRAMER_CHACHA] = 1'b0;
    assign egress_done_job[FRAMER_CHACHA] = '0;
  end

  // NULL and AES-CTR with HMAC on the LANE3 stream
  begin : gen_hmac
    logic ingress_egress_valid;
    logic egress_ingress_ready;
    esp_dispatched_t ingress_egress_job;
    logic [LANE_PACKET_W-1:0] ingress_egress_packet;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_read_error;
    logic [(1<<LANE_PACKET_W)-1:0] ingress_egress_key_error;
    logic ingress_aes_valid;
    logic aes_ingress_ready;
    lane_in_t ingress_aes_block;
    logic ingress_hmac_valid;
    logic hmac_ingress_ready;
    lane_in_t ingress_hmac_block;
    logic [127:0] ingress_hmac_text;
    logic [(1<<LANE_PACKET_W)-1:0] hmac_egress_state_error;
    logic hmac_egress_valid;
    logic egress_hmac_ready;
    lane_out_t hmac_egress_block;
    // The class has one framer, so nothing counts its queued bytes
    /* verilator lint_off UNUSEDSIGNAL */
    logic dequeue_unused_valid;
    logic [LEN_W-1:0] dequeue_unused_bytes;
    /* verilator lint_on UNUSEDSIGNAL */

    arr_esp_ingress #(
        .HMAC(1'b1)
    ) ingress (
        .clk                         (clk),
        .rst_n                       (rst_n),
        .select_ingress_valid        (dispatch_select_valid[CLASS_HMAC]),
        .ingress_select_ready        (select_dispatch_ready[CLASS_HMAC]),
        .select_ingress_job          (dispatch_select_job[CLASS_HMAC]),
        .ingress_select_dequeue_valid(dequeue_unused_valid),
        .ingress_select_dequeue_bytes(dequeue_unused_bytes),
        .esp_dma_rd_cmd_valid        (esp_dma_rd_cmd_valid[FRAMER_HMAC]),
        .dma_esp_rd_cmd_ready        (dma_esp_rd_cmd_ready[FRAMER_HMAC]),
        .esp_dma_rd_cmd              (esp_dma_rd_cmd[FRAMER_HMAC]),
        .dma_esp_rd_data_valid       (dma_esp_rd_data_valid[FRAMER_HMAC]),
        .esp_dma_rd_data_ready       (esp_dma_rd_data_ready[FRAMER_HMAC]),
        .dma_esp_rd_data             (dma_esp_rd_data[FRAMER_HMAC]),
        .ingress_key_request         (key_request[FRAMER_HMAC]),
        .key_ingress_grant           (key_grant[FRAMER_HMAC]),
        .esp_sa_key_rd_valid         (framer_key_rd_valid[FRAMER_HMAC]),
        .esp_sa_key_rd_entry         (framer_key_rd_entry[FRAMER_HMAC]),
        .sa_esp_key_valid            (key_framer_valid[FRAMER_HMAC]),
        .sa_esp_keys                 (key_framer_keys[FRAMER_HMAC]),
        .sa_esp_key_error            (key_framer_error[FRAMER_HMAC]),
        .drbg_ingress_rand_valid     (drbg_esp_rand_valid),
        .ingress_drbg_rand_ready     (esp_drbg_rand_ready),
        .drbg_ingress_rand_word      (drbg_esp_rand_word),
        .esp_lane_valid              (ingress_aes_valid),
        .lane_esp_ready              (aes_ingress_ready),
        .esp_lane_block              (ingress_aes_block),
        .ingress_egress_valid        (ingress_egress_valid),
        .egress_ingress_ready        (egress_ingress_ready),
        .ingress_egress_job          (ingress_egress_job),
        .ingress_egress_packet       (ingress_egress_packet),
        .ingress_egress_read_error   (ingress_egress_read_error),
        .ingress_egress_key_error    (ingress_egress_key_error)
    );

    arr_esp_hmac_aes aes (
        .clk                (clk),
        .rst_n              (rst_n),
        .ingress_aes_valid  (ingress_aes_valid),
        .aes_ingress_ready  (aes_ingress_ready),
        .ingress_aes_block  (ingress_aes_block),
        .esp_lane_hmac_valid(esp_lane_hmac_valid),
        .esp_lane_valid     (esp_lane_valid),
        .esp_lane_hmac_block(esp_lane_hmac_block),
        .lane_esp_hmac_valid(lane_esp_hmac_valid),
        .lane_esp_hmac_block(lane_esp_hmac_block),
        .aes_hmac_valid     (ingress_hmac_valid),
        .hmac_aes_ready     (hmac_ingress_ready),
        .aes_hmac_block     (ingress_hmac_block),
        .aes_hmac_text      (ingress_hmac_text)
    );

    arr_esp_hmac hmac (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .ingress_hmac_valid     (ingress_hmac_valid),
        .hmac_ingress_ready     (hmac_ingress_ready),
        .ingress_hmac_block     (ingress_hmac_block),
        .ingress_hmac_text      (ingress_hmac_text),
        .hmac_egress_state_error(hmac_egress_state_error),
        .hmac_egress_valid      (hmac_egress_valid),
        .egress_hmac_ready      (egress_hmac_ready),
        .hmac_egress_block      (hmac_egress_block),
        .esp_sa_auth_rd_valid   (esp_sa_auth_rd_valid),
        .esp_sa_auth_rd_entry   (esp_sa_auth_rd_entry),
        .sa_esp_auth_valid      (sa_esp_auth_valid),
        .sa_esp_auth            (sa_esp_auth),
        .sa_esp_auth_error      (sa_esp_auth_error),
        .esp_hash_open_valid    (esp_hash_open_valid),
        .hash_esp_open_ready    (hash_esp_open_ready),
        .hash_esp_open_context  (hash_esp_open_context),
        .esp_hash_open          (esp_hash_open),
        .lane_hash_chunk_valid  (lane_hash_chunk_valid),
        .hash_lane_chunk_ready  (hash_lane_chunk_ready),
        .lane_hash_chunk        (lane_hash_chunk),
        .hash_lane_room         (hash_lane_room),
        .hash_esp_result_valid  (hash_esp_result_valid),
        .esp_hash_result_ready  (esp_hash_result_ready),
        .hash_esp_result        (hash_esp_result)
    );

    // Outbound CBC keeps a packet in the AES pass for about 90 chained blocks, so the egress
    // takes as many jobs as the 5-bit packet numbers allow, which lets the ingress start the
    // packets that keep the chains busy
    arr_esp_egress #(
        .HMAC     (1'b1),
        .JOB_DEPTH(1 << LANE_PACKET_W)
    ) egress (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .ingress_egress_valid     (ingress_egress_valid),
        .egress_ingress_ready     (egress_ingress_ready),
        .ingress_egress_job       (ingress_egress_job),
        .ingress_egress_packet    (ingress_egress_packet),
        .ingress_egress_read_error(ingress_egress_read_error),
        .ingress_egress_key_error (ingress_egress_key_error),
        .lane_egress_state_error  (hmac_egress_state_error),
        .lane_esp_valid           (hmac_egress_valid),
        .esp_lane_ready           (egress_hmac_ready),
        .lane_esp_block           (hmac_egress_block),
        .esp_dma_wr_cmd_valid     (esp_dma_wr_cmd_valid[FRAMER_HMAC]),
        .dma_esp_wr_cmd_ready     (dma_esp_wr_cmd_ready[FRAMER_HMAC]),
        .esp_dma_wr_cmd           (esp_dma_wr_cmd[FRAMER_HMAC]),
        .esp_dma_wr_data_valid    (esp_dma_wr_data_valid[FRAMER_HMAC]),
        .dma_esp_wr_data_ready    (dma_esp_wr_data_ready[FRAMER_HMAC]),
        .esp_dma_wr_data          (esp_dma_wr_data[FRAMER_HMAC]),
        .dma_esp_wr_resp_valid    (dma_esp_wr_resp_valid[FRAMER_HMAC]),
        .esp_dma_wr_resp_ready    (esp_dma_wr_resp_ready[FRAMER_HMAC]),
        .dma_esp_wr_resp          (dma_esp_wr_resp[FRAMER_HMAC]),
        .egress_done_valid        (egress_done_valid[FRAMER_HMAC]),
        .done_egress_ready        (done_egress_ready[FRAMER_HMAC]),
        .egress_done_job          (egress_done_job[FRAMER_HMAC])
    );
  end

  // Inbound results and pre-rejected jobs enter the commit order, one a cycle
  localparam int unsigned RESULT_SOURCES = NUM_FRAMERS + 1;

  logic [RESULT_SOURCES-1:0] result_request;
  logic [RESULT_SOURCES-1:0] result_grant;
  logic [$clog2(RESULT_SOURCES)-1:0] result_index;
  logic result_any;
  esp_lane_done_t [RESULT_SOURCES-1:0] result_candidate;
  logic order_dispatch_valid;
  // The soft flag of an inbound result is decided again at its commit
  /* verilator lint_off UNUSEDSIGNAL */
  esp_lane_done_t order_dispatch_job;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int framer = 0; framer < NUM_FRAMERS; framer++) begin
      result_request[framer]   = egress_done_valid[framer] && egress_done_job[framer].hit.inbound;
      result_candidate[framer] = egress_done_job[framer];
    end
    result_request[NUM_FRAMERS]   = dispatch_reject_valid;
    result_candidate[NUM_FRAMERS] = dispatch_reject_job;
  end

  arr_rr_arb #(
      .N(RESULT_SOURCES)
  ) result_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (result_request),
      .advance    (result_any),
      .grant      (result_grant),
      .grant_index(result_index),
      .grant_valid(result_any)
  );

  assign reject_dispatch_ready = result_grant[NUM_FRAMERS];

  arr_esp_commit #(
      .NUM_JOBS(NUM_JOBS)
  ) commit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .dispatch_commit_link_valid(dispatch_commit_link_valid),
      .dispatch_commit_link      (dispatch_commit_link),
      .result_commit_valid       (result_any),
      .result_commit_job         (result_candidate[result_index]),
      .commit_dispatch_valid     (order_dispatch_valid),
      .dispatch_commit_ready     (dispatch_commit_ready),
      .commit_dispatch_job       (order_dispatch_job)
  );

  assign commit_dispatch_valid = order_dispatch_valid;

  always_comb begin
    commit_dispatch_job = '0;
    commit_dispatch_job.commit = 1'b1;
    commit_dispatch_job.hit = order_dispatch_job.hit;
    commit_dispatch_job.ring = order_dispatch_job.ring;
    commit_dispatch_job.src_len = order_dispatch_job.src_len;
    commit_dispatch_job.seq_lo = order_dispatch_job.info;
    commit_dispatch_job.commit_status = order_dispatch_job.status;
    commit_dispatch_job.commit_out_len = order_dispatch_job.out_len;
    commit_dispatch_job.commit_seq_high = order_dispatch_job.seq_high;
  end

  // Completion merge: dispatch results and outbound lane results
  localparam int unsigned DONE_SOURCES = NUM_FRAMERS + 1;

  logic [DONE_SOURCES-1:0] done_request;
  logic [DONE_SOURCES-1:0] done_grant;
  logic [$clog2(DONE_SOURCES)-1:0] done_index;
  logic done_any;
  logic done_in_ready;
  esp_lane_done_t [DONE_SOURCES-1:0] done_candidate;
  // The input length only matters to the commit
  /* verilator lint_off UNUSEDSIGNAL */
  esp_lane_done_t done_chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  job_done_t done_record;

  always_comb begin
    done_request[0]   = dispatch_finish_valid;
    done_candidate[0] = dispatch_finish_job;
    for (int framer = 0; framer < NUM_FRAMERS; framer++) begin
      done_request[framer+1]   = egress_done_valid[framer] && !egress_done_job[framer].hit.inbound;
      done_candidate[framer+1] = egress_done_job[framer];
    end
  end

  arr_rr_arb #(
      .N(DONE_SOURCES)
  ) done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_request),
      .advance    (done_any && done_in_ready),
      .grant      (done_grant),
      .grant_index(done_index),
      .grant_valid(done_any)
  );

  assign finish_dispatch_ready = done_grant[0] && done_in_ready;
  for (genvar framer = 0; framer < NUM_FRAMERS; framer++) begin : gen_done_ready
    assign done_egress_ready[framer] = egress_done_job[framer].hit.inbound ?
        result_grant[framer] : (done_grant[framer+1] && done_in_ready);
  end

  always_comb begin
    done_chosen = done_candidate[done_index];
    done_record = '0;
    done_record.job = done_chosen.hit.job;
    done_record.status = done_chosen.status;
    done_record.soft_lifetime = done_chosen.soft_lifetime;
    done_record.out_len = done_chosen.out_len;
    done_record.info = done_chosen.info;
  end

  arr_reg_slice #(
      .T(job_done_t)
  ) done_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_any),
      .in_ready (done_in_ready),
      .in_data  (done_record),
      .out_valid(esp_sched_done_valid),
      .out_ready(sched_esp_done_ready),
      .out_data (esp_sched_done)
  );

  // Unpin and bus-error report with each completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      esp_sa_unpin_valid <= 1'b0;
      esp_host_err_valid <= 1'b0;
    end else begin
      esp_sa_unpin_valid <= done_any && done_in_ready;
      esp_host_err_valid <= done_any && done_in_ready && (done_chosen.status == ST_BUS_ERROR);
    end
  end

  always_ff @(posedge clk) begin
    if (done_any && done_in_ready) begin
      esp_sa_unpin_entry <= done_chosen.hit.entry;
      esp_host_err <= '{
          unit: UNIT_ESP,
          code: ST_BUS_ERROR,
          ring: done_chosen.ring,
          job: done_chosen.hit.job,
          addr: '0
      };
    end
  end

endmodule
