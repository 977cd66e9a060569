// Miss queue and record reads for the SA engine
//
// Misses wait here in allocation order, and the engine works the head until it hands it
// on. Record reads are issued in the same order, a fill further back as soon as nothing
// in front of it can change its record (its SA has no write-back in the victim buffer
// and no miss in front evicts it). Every fill first reads the record up to the end of an
// AES-GCM blob. When the engine sees from the head's first beat that the SA uses HMAC,
// we send the tail read for the rest of the blob next and read again every fill behind
// it, whose first reads are dropped as they return, because the SA stream answers in
// issue order.
module arr_sa_fill_reads
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic     [  ADDR_W-1:0] table_base,
    input  logic                    miss_valid,
    input  sa_miss_t                miss,
    output logic                    head_valid,
    output sa_miss_t                head,
    input  logic                    head_pop,
    output logic                    head_issued,
    output logic                    head_offered,
    input  logic                    head_read,
    output logic     [SA_IDX_W-1:0] ahead_sa,
    input  logic                    ahead_pending,
    input  logic                    tail_request,
    output logic                    tail_wait,
    output logic                    drop_pending,
    input  logic                    drop_taken,
    output logic                    rd_cmd_valid,
    input  logic                    rd_cmd_ready,
    output dma_cmd_t                rd_cmd
);

  localparam int unsigned COUNT_W = MISS_W + 1;

  sa_miss_t [MISS_ENTRIES-1:0] entry_q;
  logic [MISS_W-1:0] head_q;
  logic [MISS_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] issued_q;

  logic [MISS_W-1:0] candidate_slot;
  // Miss id, entry and victim fields of the candidate are not needed for its read
  /* verilator lint_off UNUSEDSIGNAL */
  sa_miss_t candidate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic candidate_valid;
  logic candidate_fill;
  logic candidate_conflict;
  logic issue;
  logic offer_q;
  logic offer_tail_q;
  logic tail_pending_q;
  logic tail_select;
  logic [COUNT_W-1:0] drop_q;

  assign head_valid = (count_q != '0);
  assign head = entry_q[head_q];
  assign head_issued = (issued_q != '0);
  assign head_offered = offer_q && (issued_q == '0);

  // The next entry to read is the first one not yet issued
  assign candidate_slot = head_q + MISS_W'(issued_q);
  assign candidate = entry_q[candidate_slot];
  assign candidate_valid = (issued_q < count_q) && !(head_pop && issued_q == '0) &&
                           !(tail_pending_q && !offer_q);
  assign candidate_fill = candidate.has_way &&
                          (candidate.op == SA_OP_ESP_OUT || candidate.op == SA_OP_ESP_IN);
  assign ahead_sa = candidate.sa_index;

  // A miss in front that evicts the candidate's SA will write its state back later
  always_comb begin
    candidate_conflict = 1'b0;
    for (int offset = 0; offset < MISS_ENTRIES; offset++) begin
      if (COUNT_W'(offset) < issued_q) begin
        candidate_conflict = candidate_conflict ||
                             (entry_q[head_q + MISS_W'(offset)].victim_valid &&
                              entry_q[head_q + MISS_W'(offset)].victim_sa == candidate.sa_index);
      end
    end
  end

  // The head is read when the engine asks, a fill behind it when it is safe. An offered
  // read stays valid until taken, and it stays safe because the misses in front of it
  // do not change. The tail read waits for an offered read to go first.
  assign tail_select = offer_q ? offer_tail_q : tail_pending_q;
  assign tail_wait = tail_pending_q;
  assign drop_pending = (drop_q != '0);
  assign issue = rd_cmd_valid && rd_cmd_ready;
  assign rd_cmd_valid = tail_select ||
                        (candidate_valid &&
                         (offer_q || (issued_q == '0 && head_read) ||
                          (candidate_fill && !ahead_pending && !candidate_conflict)));

  always_comb begin
    rd_cmd = '{
        job: candidate.job,
        slot: '0,
        sg_count: '0,
        addr: table_base + ADDR_W'({candidate.sa_index, 9'h0}),
        offset: '0,
        length: LEN_W'(FILL_READ_BYTES)
    };
    if (tail_select) begin
      rd_cmd.job = head.job;
      rd_cmd.addr = table_base + ADDR_W'({head.sa_index, 9'h0});
      rd_cmd.offset = LEN_W'(FILL_TAIL_OFFSET);
      rd_cmd.length = LEN_W'(FILL_TAIL_BYTES);
    end else if (candidate.op == SA_OP_ADD) begin
      rd_cmd.addr   = candidate.record_addr;
      rd_cmd.length = LEN_W'(STAGED_READ_BYTES);
    end else if (candidate.op == SA_OP_DELETE) begin
      rd_cmd.length = LEN_W'(BEAT_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      issued_q <= '0;
      offer_q <= 1'b0;
      offer_tail_q <= 1'b0;
      tail_pending_q <= 1'b0;
      drop_q <= '0;
    end else begin
      offer_q <= rd_cmd_valid && !rd_cmd_ready;
      offer_tail_q <= tail_select && !rd_cmd_ready;
      if (tail_request) begin
        tail_pending_q <= 1'b1;
      end else if (issue && tail_select) begin
        tail_pending_q <= 1'b0;
      end
      if (miss_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(miss_valid) - COUNT_W'(head_pop);
      // Reads behind the head that go out before its tail are dropped and sent again
      if (tail_request) begin
        drop_q <= issued_q + COUNT_W'(issue) - COUNT_W'(1);
      end else begin
        drop_q <= drop_q + COUNT_W'(issue && !tail_select && tail_pending_q) - COUNT_W'(drop_taken);
      end
      if (issue && tail_select) begin
        issued_q <= COUNT_W'(1);
      end else begin
        issued_q <= issued_q + COUNT_W'(issue) - COUNT_W'(head_pop && issued_q != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (miss_valid) begin
      entry_q[tail_q] <= miss;
    end
  end

endmodule
