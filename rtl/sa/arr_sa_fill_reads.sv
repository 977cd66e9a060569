// Miss queue and record reads for the SA engine
//
// Misses wait here in allocation order, and the engine works the head until it finishes
// it. Record reads are issued in the same order. A fill further back is read ahead of
// the engine when nothing in front of it can change its record, which means its SA has
// no write-back in the victim buffer and no miss in front evicts it. Reads return in
// issue order on the SA stream, so the engine takes each record's beats as it reaches
// the miss, and the memory latency of queued fills overlaps.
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
    input  logic                    ahead_enable,
    output logic     [SA_IDX_W-1:0] ahead_sa,
    input  logic                    ahead_pending,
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

  assign head_valid = (count_q != '0);
  assign head = entry_q[head_q];
  assign head_issued = (issued_q != '0);
  assign head_offered = offer_q && (issued_q == '0);

  // The next entry to read is the first one not yet issued
  assign candidate_slot = head_q + MISS_W'(issued_q);
  assign candidate = entry_q[candidate_slot];
  assign candidate_valid = (issued_q < count_q) && !(head_pop && issued_q == '0);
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
  // do not change.
  assign issue = rd_cmd_valid && rd_cmd_ready;
  assign rd_cmd_valid = candidate_valid &&
                        (offer_q || (issued_q == '0 && head_read) ||
                         (candidate_fill && ahead_enable && !ahead_pending && !candidate_conflict));

  always_comb begin
    rd_cmd = '{
        job: candidate.job,
        slot: '0,
        sg_count: '0,
        addr: table_base + ADDR_W'({candidate.sa_index, 9'h0}),
        offset: '0,
        length: LEN_W'(FILL_READ_BYTES)
    };
    if (candidate.op == SA_OP_ADD) begin
      rd_cmd.addr   = candidate.record_addr;
      rd_cmd.length = LEN_W'(STAGED_READ_BYTES);
    end else if (candidate.op == SA_OP_DELETE) begin
      rd_cmd.length = LEN_W'(BEAT_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      issued_q <= '0;
      offer_q  <= 1'b0;
    end else begin
      offer_q <= rd_cmd_valid && !rd_cmd_ready;
      if (miss_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (head_pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q  <= count_q + COUNT_W'(miss_valid) - COUNT_W'(head_pop);
      issued_q <= issued_q + COUNT_W'(issue) - COUNT_W'(head_pop && issued_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (miss_valid) begin
      entry_q[tail_q] <= miss;
    end
  end

endmodule
