// Per-SA dispatch of ESP jobs through the SA state port. Every job, and every inbound commit,
// reads its SA state and replay window, is checked over two cycles and writes the state back.
// Inbound jobs are only pre-checked against the committed window here, and the commit of each
// inbound result judges it again and moves the window. Results of the last four writes are
// forwarded because a read does not see a write issued in the same or a later cycle, and an
// entry is never issued twice in a row, so the two-cycle check sees the previous result of its
// own SA.
module arr_esp_dispatch
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter bit          CHACHA_EN     = 1'b1,
    parameter int unsigned CLASS_CREDITS = 24,
    parameter int unsigned FINISH_DEPTH  = 8,
    parameter int unsigned REJECT_DEPTH  = 4,
    parameter int unsigned IRQ_DEPTH     = 16
) (
    input  logic                               clk,
    // The bound checkers use rst_n in disable iff, which Verilator counts as a
    // synchronous use of the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               parse_dispatch_valid,
    output logic                               dispatch_parse_ready,
    input  esp_parsed_t                        parse_dispatch_job,
    input  logic                               commit_dispatch_valid,
    output logic                               dispatch_commit_ready,
    input  esp_parsed_t                        commit_dispatch_job,
    output logic                               esp_sa_state_rd_valid,
    output logic             [ SA_ENTRY_W-1:0] esp_sa_state_rd_entry,
    // The fixed port latency is asserted by the checker, not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               sa_esp_state_rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sa_params_t                         sa_esp_params,
    input  sa_state_t                          sa_esp_state,
    input  logic                               sa_esp_state_error,
    input  sa_window_t                         sa_esp_window,
    output logic                               esp_sa_state_wr_valid,
    output logic             [ SA_ENTRY_W-1:0] esp_sa_state_wr_entry,
    output sa_state_t                          esp_sa_state_wr,
    output logic                               esp_sa_window_wr_valid,
    output sa_window_t                         esp_sa_window_wr,
    output logic                               dispatch_commit_link_valid,
    output esp_commit_link_t                   dispatch_commit_link,
    output logic                               dispatch_reject_valid,
    input  logic                               reject_dispatch_ready,
    output esp_lane_done_t                     dispatch_reject_job,
    output logic             [NUM_CLASSES-1:0] dispatch_select_valid,
    input  logic             [NUM_CLASSES-1:0] select_dispatch_ready,
    output esp_dispatched_t  [NUM_CLASSES-1:0] dispatch_select_job,
    output logic                               dispatch_release_valid,
    output esp_class_e                         dispatch_release_class,
    output logic                               dispatch_finish_valid,
    input  logic                               finish_dispatch_ready,
    output esp_lane_done_t                     dispatch_finish_job,
    output logic                               esp_host_sa_irq_valid,
    input  logic                               host_esp_sa_irq_ready,
    output logic             [   SA_IDX_W-1:0] esp_host_sa_irq_sa
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned INFLIGHT_W = $clog2(STAGES + 1);
  localparam int unsigned FORWARDS = 4;
  localparam int unsigned TEMPLATE_BYTES = 40;

  // Issue
  logic [INFLIGHT_W-1:0] inflight;
  logic [$clog2(FINISH_DEPTH+1)-1:0] finish_count;
  logic [$clog2(IRQ_DEPTH+1)-1:0] irq_count;
  logic [$clog2(REJECT_DEPTH+1)-1:0] reject_count;
  logic commit_room;
  logic job_room;
  logic valid_s1;
  esp_parsed_t op_s1;
  logic pick_commit;
  logic pick_job;
  logic issue;
  logic retire;

  // A commit never needs the lane queue. Letting it wait for one would deadlock when the
  // lanes are blocked behind inbound results that have not been committed yet.
  assign commit_room = (32'(finish_count) + 32'(inflight) < FINISH_DEPTH) &&
      (32'(irq_count) + 32'(inflight) < IRQ_DEPTH);
  // Class credits taken before the header fetch hold each job's place in its class queue
  assign job_room = commit_room && (32'(reject_count) + 32'(inflight) < REJECT_DEPTH);
  assign pick_commit = commit_room && commit_dispatch_valid &&
      !(valid_s1 && op_s1.hit.entry == commit_dispatch_job.hit.entry);
  assign pick_job = job_room && !pick_commit && parse_dispatch_valid &&
      !(valid_s1 && op_s1.hit.entry == parse_dispatch_job.hit.entry);
  assign issue = pick_commit || pick_job;
  assign dispatch_commit_ready = pick_commit;
  assign dispatch_parse_ready = pick_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (issue != retire) begin
      inflight <= issue ? inflight + 1'b1 : inflight - 1'b1;
    end
  end

  // Read stages: the state arrives with the op in stage 4
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  esp_parsed_t op_s2;
  esp_parsed_t op_s3;
  esp_parsed_t op_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_s1 <= pick_commit ? commit_dispatch_job : parse_dispatch_job;
    end
    if (valid_s1) begin
      op_s2 <= op_s1;
    end
    if (valid_s2) begin
      op_s3 <= op_s2;
    end
    if (valid_s3) begin
      op_s4 <= op_s3;
    end
  end

  assign esp_sa_state_rd_valid = valid_s1;
  assign esp_sa_state_rd_entry = op_s1.hit.entry;

  // Forwarding history: stage 6 is the write, stages 7 to 9 its shadows
  logic [FORWARDS-1:0] history_valid;
  logic [FORWARDS-1:0][SA_ENTRY_W-1:0] history_entry;
  sa_state_t [FORWARDS-1:0] history_state;
  sa_window_t [FORWARDS-1:0] history_window;
  sa_state_t state_current;
  sa_window_t window_current;

  always_comb begin
    state_current  = sa_esp_state;
    window_current = sa_esp_window;
    for (int index = FORWARDS - 1; index >= 0; index--) begin
      if (history_valid[index] && history_entry[index] == op_s4.hit.entry) begin
        state_current  = history_state[index];
        window_current = history_window[index];
      end
    end
  end

  // Window check: inference and pre-check for inbound jobs, judgment and update for commits
  logic replay_replayed;
  logic [31:0] replay_seq_high;
  logic replay_accept;
  logic [63:0] replay_top;
  sa_window_t replay_window;

  arr_esp_replay replay (
      .clk            (clk),
      .check_valid    (valid_s4),
      .check_esn      (sa_esp_params.esn),
      .check_top      (state_current.seq),
      .check_window   (window_current),
      .check_seq_lo   (op_s4.seq_lo),
      .result_replayed(replay_replayed),
      .result_seq_high(replay_seq_high),
      .result_accept  (replay_accept),
      .result_top     (replay_top),
      .result_window  (replay_window)
  );

  // Check stage A: limits that need no sum, and the sums
  typedef struct packed {
    esp_parsed_t                 op;
    logic                        uncorrectable;
    logic                        malformed;
    logic                        exhausted;
    logic                        hard_packets_hit;
    logic                        tunnel;
    logic                        esn;
    logic                        outer_ipv6;
    logic                        replay_enable;
    key_size_e                   key_size;
    logic                        hmac;
    logic                        hmac_auth_bad;
    auth_e                       auth;
    logic [4:0]                  iv_len;
    logic                        cbc;
    logic [3:0]                  cbc_pad;
    logic [5:0]                  icv_len;
    logic [LEN_W:0]              hmac_text_len;
    logic [LEN_W:0]              hmac_out_len;
    logic [31:0]                 spi;
    logic [31:0]                 salt;
    logic [63:0]                 hard_bytes;
    logic [63:0]                 soft_bytes;
    logic [63:0]                 soft_packets;
    logic [TEMPLATE_BYTES*8-1:0] template_bytes;
    sa_state_t                   state_old;
    logic [63:0]                 seq_next;
    logic [63:0]                 bytes_next;
    logic [63:0]                 packets_next;
  } checked_t;

  checked_t checked;
  logic valid_s5;
  checked_t checked_s5;
  logic mode_bad;
  logic mode_fit;
  logic [LEN_W-1:0] gcm_out_len;
  logic [6:0] hmac_delta;
  logic [6:0] hmac_overhead;
  logic [3:0] cbc_payload;
  logic [3:0] cbc_extra;

  always_comb begin
    checked = '0;
    checked.op = op_s4;
    checked.uncorrectable = sa_esp_state_error;
    checked.tunnel = sa_esp_params.tunnel;
    checked.esn = sa_esp_params.esn;
    checked.outer_ipv6 = sa_esp_params.outer_ipv6;
    checked.replay_enable = sa_esp_params.replay_enable;
    checked.key_size = sa_esp_params.key_size;
    checked.spi = sa_esp_params.spi;
    checked.salt = sa_esp_params.salt;
    checked.hard_bytes = sa_esp_params.hard_bytes;
    checked.soft_bytes = sa_esp_params.soft_bytes;
    checked.soft_packets = sa_esp_params.soft_packets;
    checked.template_bytes = sa_esp_params.tunnel_template[TEMPLATE_BYTES*8-1:0];
    checked.state_old = state_current;

    mode_bad = sa_esp_params.tunnel ? op_s4.tunnel_bad : op_s4.transport_bad;
    if (sa_esp_params.tunnel) begin
      mode_fit = (sa_esp_params.outer_ipv6 && !op_s4.hit.inbound) ? op_s4.fit_tunnel6 :
          op_s4.fit_tunnel4;
      gcm_out_len = sa_esp_params.outer_ipv6 ? op_s4.out_len_tunnel6 : op_s4.out_len_tunnel4;
    end else begin
      mode_fit = op_s4.fit_transport;
      gcm_out_len = op_s4.out_len_transport;
    end

    // HMAC framing: the parse sized every packet for GCM, so the HMAC lengths are the GCM ones
    // moved by the difference in overhead, and their fit is checked in the next stage
    checked.hmac = cipher_hmac(sa_esp_params.cipher);
    checked.hmac_auth_bad = !auth_valid(sa_esp_params.auth);
    checked.auth = sa_esp_params.auth;
    checked.iv_len = cipher_iv_bytes(sa_esp_params.cipher);
    checked.cbc = (sa_esp_params.cipher == CIPHER_AES_CBC);
    checked.icv_len = auth_icv_bytes(sa_esp_params.auth);
    hmac_overhead = 7'(ESP_HDR_BYTES) + 7'(checked.iv_len) + 7'(checked.icv_len);
    hmac_delta = hmac_overhead - 7'(ESP_HDR_IV_BYTES + ICV_BYTES);
    checked.hmac_text_len = {1'b0, op_s4.body_len_transport} - (LEN_W + 1)'(hmac_overhead);
    // CBC pads to 16 bytes where GCM pads to 4, which adds 0, 4, 8 or 12 bytes
    cbc_payload = sa_esp_params.tunnel ? op_s4.src_len[3:0] : op_s4.body_len_transport[3:0];
    checked.cbc_pad = 4'd14 - cbc_payload;
    cbc_extra = checked.cbc ? {checked.cbc_pad[3:2], 2'b00} : 4'd0;
    if (op_s4.hit.inbound) begin
      checked.hmac_out_len = sa_esp_params.tunnel ? checked.hmac_text_len :
          ({1'b0, op_s4.src_len} - (LEN_W + 1)'(hmac_overhead));
    end else begin
      checked.hmac_out_len = {1'b0, gcm_out_len} + {{(LEN_W - 6) {hmac_delta[6]}}, hmac_delta} +
          (LEN_W + 1)'(cbc_extra);
    end
    if (checked.hmac) begin
      mode_fit = 1'b1;
    end
    checked.malformed = mode_bad || !mode_fit || (op_s4.hit.inbound != sa_esp_params.inbound) ||
        !cipher_supported(sa_esp_params.cipher, CHACHA_EN) ||
        (sa_esp_params.cipher != op_s4.hit.cipher) ||
        (op_s4.hit.inbound && op_s4.spi != sa_esp_params.spi);
    checked.exhausted = sa_esp_params.esn ? (&state_current.seq) :
        ((state_current.seq[63:32] != '0) || (&state_current.seq[31:0]));
    checked.hard_packets_hit = (sa_esp_params.hard_packets != '0) &&
        (state_current.packets >= sa_esp_params.hard_packets);
    checked.seq_next = state_current.seq + 64'd1;
    checked.packets_next = state_current.packets + 64'd1;
    checked.bytes_next = state_current.bytes + 64'(op_s4.src_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      checked_s5 <= checked;
    end
  end

  // Check stage B: byte limits, status, new state and the dispatched record
  // Parse results of the other direction are carried but not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  esp_parsed_t op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hard_bytes_hit;
  logic soft_reached;
  logic outbound;
  logic inbound_job;
  logic lifetime_hit;
  logic replay_hit;
  logic judged;
  logic update;
  status_e status;
  sa_state_t state_new;
  esp_dispatched_t record;
  logic [FRAME_LEN_W-1:0] ip_len_out;
  logic [FRAME_BYTES*8-1:0] frame;
  logic [191:0] esp_header;
  logic [LEN_W-1:0] payload_len;
  logic [3:0] pad_len;
  logic hmac_short;
  logic hmac_long;
  logic hmac_malformed;

  always_comb begin
    op = checked_s5.op;

    // A negative or too short ciphertext, or an output that does not fit
    hmac_short = op.hit.inbound && (checked_s5.hmac_text_len[LEN_W] ||
                                    checked_s5.hmac_text_len < (LEN_W + 1)'(MIN_CIPHERTEXT));
    hmac_long = checked_s5.hmac_out_len[LEN_W] || checked_s5.hmac_out_len[LEN_W-1] ||
        (checked_s5.hmac_out_len[LEN_W-1:0] > op.dst_len);
    // CBC ciphertext comes in whole blocks
    hmac_short = hmac_short || (op.hit.inbound && checked_s5.cbc &&
                                checked_s5.hmac_text_len[3:0] != '0);
    hmac_malformed = checked_s5.hmac && (checked_s5.hmac_auth_bad || hmac_short || hmac_long);

    outbound = !op.hit.inbound && !op.commit;
    hard_bytes_hit = (checked_s5.hard_bytes != '0) &&
        (checked_s5.bytes_next > checked_s5.hard_bytes);
    soft_reached = ((checked_s5.soft_bytes != '0) &&
                    (checked_s5.bytes_next >= checked_s5.soft_bytes)) ||
        ((checked_s5.soft_packets != '0) &&
         (checked_s5.packets_next >= checked_s5.soft_packets));

    inbound_job = op.hit.inbound && !op.commit;
    lifetime_hit = checked_s5.hard_packets_hit || hard_bytes_hit;
    replay_hit = checked_s5.replay_enable && replay_replayed;

    // The commit judges again in the sequential order. Lane failures other than the ICV and
    // the padding pass it unchanged, and so would a pre-rejected job that passed every check,
    // which the window never allows.
    judged = (op.commit_status == ST_SUCCESS) || (op.commit_status == ST_ICV_MISMATCH) ||
        (op.commit_status == ST_BAD_PADDING) || (op.commit_status == ST_REPLAY_REJECT) ||
        (op.commit_status == ST_LIFETIME_EXPIRED);

    // An entry that failed its SECDED check is neither used nor updated
    if (checked_s5.uncorrectable) begin
      status = ST_UNCORRECTABLE;
    end else if (op.commit) begin
      if (!judged) begin
        status = op.commit_status;
      end else if (lifetime_hit) begin
        status = ST_LIFETIME_EXPIRED;
      end else if (replay_hit) begin
        status = ST_REPLAY_REJECT;
      end else if (checked_s5.esn && replay_seq_high != op.commit_seq_high) begin
        status = ST_ICV_MISMATCH;
      end else begin
        status = op.commit_status;
      end
    end else if (op.bus_error) begin
      status = ST_BUS_ERROR;
    end else if (checked_s5.malformed || hmac_malformed) begin
      status = ST_MALFORMED;
    end else if (lifetime_hit) begin
      status = ST_LIFETIME_EXPIRED;
    end else if (outbound && checked_s5.exhausted) begin
      status = ST_SEQ_EXHAUSTED;
    end else if (inbound_job && replay_hit) begin
      status = ST_REPLAY_REJECT;
    end else begin
      status = ST_SUCCESS;
    end
    update = (status == ST_SUCCESS) && (outbound || op.commit);
    replay_accept = op.commit && (status == ST_SUCCESS);

    state_new = checked_s5.state_old;
    if (outbound) begin
      state_new.seq = checked_s5.seq_next;
    end else if (op.commit) begin
      state_new.seq = replay_top;
    end
    state_new.bytes = checked_s5.bytes_next;
    state_new.packets = checked_s5.packets_next;
    state_new.soft_fired = checked_s5.state_old.soft_fired || soft_reached;

    // Outbound frame: IP header, SPI, low sequence word and the IV, which is the 64-bit number
    // for GCM and CTR and the descriptor's 16 bytes for CBC
    payload_len = checked_s5.tunnel ? op.src_len : op.body_len_transport;
    pad_len = checked_s5.cbc ? checked_s5.cbc_pad : {2'b00, 2'd2 - payload_len[1:0]};
    ip_len_out = op.ip_len;
    if (outbound && checked_s5.tunnel) begin
      ip_len_out = checked_s5.outer_ipv6 ? FRAME_LEN_W'(40) : FRAME_LEN_W'(20);
    end
    esp_header = {
      64'd0, swap_block({checked_s5.spi, checked_s5.seq_next[31:0], checked_s5.seq_next})
    };
    if (checked_s5.cbc) begin
      esp_header[191:64] = op.iv;
    end
    frame = '0;
    for (int index = 0; index < IP_MAX_BYTES; index++) begin
      if (FRAME_LEN_W'(index) < ip_len_out) begin
        frame[8*index+:8] = (checked_s5.tunnel && outbound) ?
            ((index < TEMPLATE_BYTES) ? checked_s5.template_bytes[8*index+:8] : 8'd0) :
            op.ip_header[8*index+:8];
      end
    end
    if (outbound) begin
      for (int words = 5; words <= 15; words++) begin
        if (ip_len_out == FRAME_LEN_W'(4 * words)) begin
          frame[32*words+:192] = esp_header;
        end
      end
    end

    record = '0;
    record.commit = op.commit;
    record.hit = op.hit;
    record.ring = op.ring;
    record.status = status;
    record.soft_lifetime = update && soft_reached;
    record.tunnel = checked_s5.tunnel;
    record.esn = checked_s5.esn;
    record.key_size = checked_s5.key_size;
    record.auth = checked_s5.auth;
    record.spi = checked_s5.spi;
    record.salt = checked_s5.salt;
    record.src_addr = op.src_addr;
    record.src_sg_count = op.src_sg_count;
    record.dst_addr = op.dst_addr;
    record.dst_sg_count = op.dst_sg_count;
    record.src_len = op.src_len;
    record.frame = frame;
    if (outbound) begin
      record.seq = checked_s5.seq_next;
      record.iv = checked_s5.cbc ? op.iv : {64'd0, checked_s5.seq_next};
      record.iv_drbg = checked_s5.cbc && op.iv_drbg;
      record.read_offset = checked_s5.tunnel ? '0 : LEN_W'(op.ip_len);
      record.read_len = payload_len;
      record.payload_len = payload_len;
      record.pad_len = pad_len;
      record.text_len = payload_len + LEN_W'(pad_len) + LEN_W'(2);
      record.next_header = checked_s5.tunnel ? (op.ipv6 ? IP_PROTO_IPV6 : IP_PROTO_IPV4) :
          op.protocol;
      record.out_len = checked_s5.tunnel ?
          (checked_s5.outer_ipv6 ? op.out_len_tunnel6 : op.out_len_tunnel4) : op.out_len_transport;
      record.ipv6 = checked_s5.tunnel ? checked_s5.outer_ipv6 : op.ipv6;
      record.ip_len = ip_len_out;
      record.frame_len = ip_len_out + FRAME_LEN_W'(ESP_HDR_IV_BYTES);
      if (checked_s5.hmac) begin
        record.out_len = checked_s5.hmac_out_len[LEN_W-1:0];
        record.frame_len = ip_len_out + FRAME_LEN_W'(ESP_HDR_BYTES) +
            FRAME_LEN_W'(checked_s5.iv_len);
      end
    end else begin
      record.seq = {replay_seq_high, op.seq_lo};
      record.iv = op.iv;
      record.read_offset = LEN_W'(op.ip_len) + LEN_W'(ESP_HDR_IV_BYTES);
      record.read_len = op.cipher_len + LEN_W'(ICV_BYTES);
      record.payload_len = op.cipher_len;
      record.text_len = op.cipher_len;
      record.out_len = op.commit ? LEN_W'(op.commit_out_len) : op.cipher_len;
      record.ipv6 = op.ipv6;
      record.ip_len = op.ip_len;
      record.frame_len = op.ip_len;
      if (checked_s5.hmac) begin
        // The CBC IV is read with the ciphertext, because the parse keeps only 8 IV bytes
        record.read_offset = LEN_W'(op.ip_len) + LEN_W'(ESP_HDR_BYTES) +
            (checked_s5.cbc ? '0 : LEN_W'(checked_s5.iv_len));
        record.read_len = checked_s5.hmac_text_len[LEN_W-1:0] + LEN_W'(checked_s5.icv_len) +
            (checked_s5.cbc ? LEN_W'(checked_s5.iv_len) : '0);
        record.payload_len = checked_s5.hmac_text_len[LEN_W-1:0];
        record.text_len = checked_s5.hmac_text_len[LEN_W-1:0];
        record.out_len = op.commit ? LEN_W'(op.commit_out_len) :
            checked_s5.hmac_text_len[LEN_W-1:0];
      end
    end
  end

  // Write stage
  logic valid_s6;
  logic irq_s6;
  esp_dispatched_t record_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      esp_sa_state_wr_valid <= 1'b0;
      esp_sa_window_wr_valid <= 1'b0;
      irq_s6 <= 1'b0;
      history_valid <= '0;
    end else begin
      valid_s6 <= valid_s5;
      esp_sa_state_wr_valid <= valid_s5 && update;
      esp_sa_window_wr_valid <= valid_s5 && update && op.commit;
      irq_s6 <= valid_s5 && update && soft_reached && !checked_s5.state_old.soft_fired;
      history_valid <= {history_valid[FORWARDS-2:0], valid_s5 && update};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      record_s6 <= record;
      esp_sa_state_wr_entry <= op.hit.entry;
      esp_sa_state_wr <= state_new;
      esp_sa_window_wr <= replay_window;
    end
    history_entry  <= {history_entry[FORWARDS-2:0], op.hit.entry};
    history_state  <= {history_state[FORWARDS-2:0], state_new};
    history_window <= {history_window[FORWARDS-2:0], replay_window};
  end

  // Outer header lengths and checksum
  logic fixed_valid;
  logic [FRAME_BYTES*8-1:0] fixed_frame;
  esp_dispatched_t fixed_record;
  esp_dispatched_t finished;

  arr_esp_ip_fixup #(
      .T(esp_dispatched_t)
  ) header_fixup (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_s6),
      .in_frame    (record_s6.frame),
      .in_ipv6     (record_s6.ipv6),
      .in_ip_len   (record_s6.ip_len),
      .in_total_len(record_s6.out_len),
      .in_protocol (IP_PROTO_ESP),
      .in_side     (record_s6),
      .out_valid   (fixed_valid),
      .out_frame   (fixed_frame),
      .out_side    (fixed_record)
  );

  assign retire = fixed_valid;

  always_comb begin
    finished = fixed_record;
    if (!fixed_record.commit && !fixed_record.hit.inbound) begin
      finished.frame = fixed_frame;
    end
  end

  // Output queues. Issue reserved a place in each, so their ready outputs are only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic finish_in_ready;
  logic irq_in_ready;
  logic reject_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic to_lane;
  logic to_reject;
  logic fixed_inbound_job;
  esp_lane_done_t finish_record;

  // Inbound jobs that pass or are pre-rejected wait for their turn at the commit
  assign fixed_inbound_job = !fixed_record.commit && fixed_record.hit.inbound;
  assign to_lane = !fixed_record.commit && (fixed_record.status == ST_SUCCESS);
  assign to_reject = fixed_inbound_job && ((fixed_record.status == ST_REPLAY_REJECT) ||
                                           (fixed_record.status == ST_LIFETIME_EXPIRED));
  assign dispatch_commit_link_valid = fixed_valid && fixed_inbound_job && (to_lane || to_reject);
  assign dispatch_commit_link = '{job: fixed_record.hit.job, entry: fixed_record.hit.entry};

  always_comb begin
    finish_record = '0;
    finish_record.hit = fixed_record.hit;
    finish_record.ring = fixed_record.ring;
    finish_record.status = fixed_record.status;
    finish_record.soft_lifetime = fixed_record.soft_lifetime;
    finish_record.src_len = fixed_record.src_len;
    if (fixed_record.commit || to_reject) begin
      finish_record.info = fixed_record.seq[31:0];
      finish_record.seq_high = fixed_record.seq[63:32];
      finish_record.out_len = (fixed_record.status == ST_SUCCESS) ? 32'(fixed_record.out_len) :
          32'd0;
    end
  end

  // Class queues, one per lane group
  localparam int unsigned CLASS_DEPTH = 1 << $clog2(CLASS_CREDITS + 1);

  esp_class_e fixed_class;

  assign fixed_class = cipher_class(fixed_record.hit.cipher, CHACHA_EN);
  assign dispatch_release_valid = fixed_valid && !fixed_record.commit && !to_lane;
  assign dispatch_release_class = fixed_class;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    // Credits keep the RAM count below the depth
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(CLASS_DEPTH+1)-1:0] class_count;
    /* verilator lint_on UNUSEDSIGNAL */

    arr_ram_fifo #(
        .T    (esp_dispatched_t),
        .DEPTH(CLASS_DEPTH)
    ) class_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (fixed_valid && to_lane && fixed_class == esp_class_e'(class_index)),
        .in_data  (finished),
        .out_valid(dispatch_select_valid[class_index]),
        .out_ready(select_dispatch_ready[class_index]),
        .out_data (dispatch_select_job[class_index]),
        .ram_count(class_count)
    );
  end

  arr_fifo #(
      .T    (esp_lane_done_t),
      .DEPTH(FINISH_DEPTH)
  ) finish_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fixed_valid && !to_lane && !to_reject),
      .in_ready (finish_in_ready),
      .in_data  (finish_record),
      .out_valid(dispatch_finish_valid),
      .out_ready(finish_dispatch_ready),
      .out_data (dispatch_finish_job),
      .count    (finish_count)
  );

  arr_fifo #(
      .T    (esp_lane_done_t),
      .DEPTH(REJECT_DEPTH)
  ) reject_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fixed_valid && to_reject),
      .in_ready (reject_in_ready),
      .in_data  (finish_record),
      .out_valid(dispatch_reject_valid),
      .out_ready(reject_dispatch_ready),
      .out_data (dispatch_reject_job),
      .count    (reject_count)
  );

  // Soft-lifetime interrupts, once per SA
  arr_fifo #(
      .T    (logic [SA_IDX_W-1:0]),
      .DEPTH(IRQ_DEPTH)
  ) irq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (irq_s6),
      .in_ready (irq_in_ready),
      .in_data  (record_s6.hit.sa_index),
      .out_valid(esp_host_sa_irq_valid),
      .out_ready(host_esp_sa_irq_ready),
      .out_data (esp_host_sa_irq_sa),
      .count    (irq_count)
  );

endmodule
