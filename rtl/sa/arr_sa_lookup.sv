// SA lookup pipeline, pin counts, miss table and parked jobs
//
// Requests read the four tags of their hashed set and a poison bitmap word in one cycle
// and are decided in the next. A hit pins its entry and goes to the ESP, a miss takes a
// miss entry and reserves an unpinned victim way at once, and a request whose SA already
// has a miss or command in flight is parked on that entry. When the engine completes an
// entry its parked requests are replayed through the pipeline ahead of new requests, so
// each SA keeps request order while other SAs pass.
module arr_sa_lookup
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              req_valid,
    output logic                              req_ready,
    input  sa_req_t                           req,
    input  logic                              stop,
    output logic                              hit_valid,
    input  logic                              hit_ready,
    output sa_hit_t                           hit,
    output logic                              done_valid,
    input  logic                              done_ready,
    output job_done_t                         done,
    input  logic                              unpin_valid,
    input  logic          [   SA_ENTRY_W-1:0] unpin_entry,
    output logic                              miss_valid,
    output sa_miss_t                          miss,
    input  logic                              complete_valid,
    input  logic          [       MISS_W-1:0] complete_id,
    input  logic                              complete_replay,
    input  logic                              tag_write_valid,
    input  logic          [   SA_ENTRY_W-1:0] tag_write_entry,
    input  sa_tag_t                           tag_write_tag,
    input  logic          [CIPHER_CODE_W-1:0] tag_cipher,
    input  logic                              poison_valid,
    output logic                              poison_ready,
    input  logic          [     SA_IDX_W-1:0] poison_index,
    input  logic                              poison_value,
    input  logic          [   SA_ENTRY_W-1:0] pin_query_entry,
    output logic                              pin_query_zero,
    output logic                              pins_all_zero,
    output logic                              idle,
    output logic                              poison_busy,
    output logic                              repair_valid,
    output logic          [   SA_ENTRY_W-1:0] repair_entry,
    input  logic                              repair_done,
    output logic                              error_valid,
    output logic          [     SA_IDX_W-1:0] error_sa,
    output logic                              scrub_ready,
    input  logic                              scrub_valid,
    input  logic          [   SA_ENTRY_W-1:0] scrub_entry,
    output logic                              scrub_done,
    input  logic                              scrub_taken,
    output scrub_result_t                     scrub_result,
    input  logic                              inject_valid,
    input  ecc_memory_e                       inject_memory,
    input  ecc_inject_t                       inject,
    output logic                              inject_applied
);

  // FIFO occupancy and single-bit correction flags are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  // Each way's tag word also keeps the entry's cipher, so a hit is classed from this read
  typedef struct packed {
    logic [CIPHER_CODE_W-1:0] cipher;
    sa_tag_t                  tag;
  } tag_word_t;

  localparam int unsigned TAG_W = $bits(tag_word_t);
  localparam int unsigned PIN_W = JOB_W + 1;
  localparam int unsigned POISON_BIT_W = SA_IDX_W - POISON_WORD_ADDR_W;

  // Miss table
  logic [MISS_ENTRIES-1:0] entry_active_q;
  logic [MISS_ENTRIES-1:0] entry_filling_q;
  logic [MISS_ENTRIES-1:0] entry_youngest_q;
  logic [MISS_ENTRIES-1:0] entry_self_q;
  logic [MISS_ENTRIES-1:0] entry_has_way_q;
  logic [MISS_ENTRIES-1:0] entry_reserved_q;
  sa_req_t [MISS_ENTRIES-1:0] entry_req_q;
  logic [MISS_ENTRIES-1:0][SA_ENTRY_W-1:0] entry_way_q;

  // Stage B
  logic b_valid_q;
  logic b_fresh_q;
  sa_lookup_req_t b_q;
  logic b_complete;

  // Stage A
  sa_lookup_req_t a_req;
  logic a_valid;
  logic a_take;
  logic replay_valid;
  logic [MISS_W-1:0] replay_id;
  logic replay_candidate;
  logic replay_end;
  logic replay_pop;
  logic b_yield;
  logic b_stay;
  logic hold_valid_q;
  sa_req_t hold_q;

  // Tags and poison bitmap
  logic read_set_valid;
  logic [SA_SET_W-1:0] read_set;
  tag_word_t tag_write_word;
  tag_word_t [SA_WAYS-1:0] tag_decoded;
  logic [SA_WAYS-1:0] tag_double;
  tag_word_t [SA_WAYS-1:0] tag_view;
  logic [SA_WAYS-1:0] tag_error;
  logic tag_write_prev_q;
  logic [SA_ENTRY_W-1:0] tag_write_prev_entry_q;
  tag_word_t tag_write_prev_word_q;

  logic [POISON_WORD_ADDR_W-1:0] poison_read_addr;
  logic [POISON_WORD_ADDR_W-1:0] b_poison_word;
  logic poison_steal;
  logic poison_init;
  logic poison_pending;
  logic [POISON_WORD_W-1:0] poison_view;
  logic poison_double;

  // Scrub and injection
  logic scrub_held_q;
  logic [SA_ENTRY_W-1:0] scrub_entry_q;
  logic scrub_issue;
  logic tags_scrub_ready;
  logic tags_scrub_done;
  logic tags_scrub_single;
  logic tags_scrub_double;
  logic poison_scrub_ready;
  logic poison_scrub_done;
  logic poison_scrub_single;
  logic poison_scrub_double;
  logic tag_report_q;
  logic poison_report_q;
  scrub_result_t tag_report_result_q;
  scrub_result_t poison_report_result_q;
  logic scrub_repair_q;
  logic [SA_ENTRY_W-1:0] scrub_repair_entry_q;
  logic tags_inject_applied;
  logic poison_inject_applied;

  // Decision
  logic [SA_SET_W-1:0] b_set;
  logic [MISS_ENTRIES-1:0] lock_match;
  logic locked;
  logic [MISS_W-1:0] lock_id;
  logic [SA_WAYS-1:0] way_reserved_other;
  logic [SA_WAYS-1:0] way_filling;
  logic [SA_WAYS-1:0] way_match;
  logic [SA_WAYS-1:0] way_hit;
  logic [SA_WAYS-1:0] way_candidate;
  logic hit_any;
  logic [WAY_W-1:0] hit_way;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [WAY_W-1:0] victim_pointer_q;
  logic free_found;
  logic [MISS_W-1:0] free_id;
  logic poisoned;
  logic is_command;
  logic is_flush_all;

  logic do_park;
  logic do_done;
  logic do_hit;
  logic do_allocate;
  logic rearm;
  logic rearm_early;
  logic b_decide;
  logic b_allocates;
  logic job_ready;
  logic [MISS_W-1:0] allocate_id;
  logic allocate_has_way;
  logic [WAY_W-1:0] allocate_way;
  logic [WAY_W-1:0] reserve_way;
  logic [MISS_ENTRIES-1:0] park_push;
  logic [MISS_ENTRIES-1:0] park_pop;
  logic [MISS_ENTRIES-1:0] park_in_ready;
  logic [MISS_ENTRIES-1:0] park_out_valid;
  sa_req_t [MISS_ENTRIES-1:0] park_out;
  logic hit_fifo_ready;
  logic done_fifo_ready;
  sa_hit_t hit_next;
  job_done_t done_next;
  logic repair_valid_q;
  logic [SA_ENTRY_W-1:0] repair_entry_q;
  logic lookup_repair;
  logic [SA_ENTRY_W-1:0] lookup_repair_entry;
  logic lookup_repair_live;
  logic scrub_repair_live;
  logic repair_cancel;

  // Pins
  logic [PIN_W-1:0] pins_q[SA_ENTRIES];
  logic [PIN_W-1:0] total_pins_q;
  logic unpin_valid_q;
  logic [SA_ENTRY_W-1:0] unpin_entry_q;
  logic [SA_ENTRY_W-1:0] hit_entry;


  // Stage A: replays of a completed entry go ahead of new requests
  assign replay_candidate = replay_valid && (entry_self_q[replay_id] || park_out_valid[replay_id]) &&
                            !(rearm_early && replay_id == b_q.replay_id);

  always_comb begin
    a_req   = '{is_replay: 1'b0, replay_id: '0, req: req};
    a_valid = req_valid && !stop;
    if (hold_valid_q) begin
      a_valid   = 1'b1;
      a_req.req = hold_q;
    end
    if (replay_candidate) begin
      a_valid = 1'b1;
      a_req.is_replay = 1'b1;
      a_req.replay_id = replay_id;
      a_req.req = entry_self_q[replay_id] ? entry_req_q[replay_id] : park_out[replay_id];
    end
  end

  // A new request stalled in stage B steps aside into the hold register while replays
  // run, because the victim ways it waits for are held by the entries being replayed.
  // Its SA has no miss in flight, so no replay can be of the same SA.
  assign b_yield = b_valid_q && !b_complete && !b_q.is_replay && replay_candidate && !hold_valid_q;
  assign a_take = a_valid && (!b_valid_q || b_complete || b_yield) && !poison_steal && !poison_init;
  assign b_stay = b_valid_q && !b_complete && !(b_yield && a_take);
  assign req_ready = a_take && !replay_candidate && !hold_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (b_yield && a_take) begin
      hold_valid_q <= 1'b1;
    end else if (a_take && !replay_candidate) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_yield && a_take) begin
      hold_q <= b_q.req;
    end
  end

  always_comb begin
    park_pop = '0;
    if (a_take && replay_candidate && !entry_self_q[replay_id]) begin
      park_pop[replay_id] = 1'b1;
    end
  end

  // RAM reads: a stalled request reads again, so its view is never older than a cycle
  assign read_set_valid = b_stay || a_take;
  assign read_set = b_stay ? set_of(b_q.req.sa_index) : set_of(a_req.req.sa_index);

  assign tag_write_word = '{cipher: tag_cipher, tag: tag_write_tag};

  arr_sa_tags #(
      .DATA_W(TAG_W)
  ) tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_enable        (read_set_valid),
      .read_set           (read_set),
      .read_data          (tag_decoded),
      .read_double        (tag_double),
      .write_valid        (tag_write_valid),
      .write_entry        (tag_write_entry),
      .write_data         (tag_write_word),
      .scrub_ready        (tags_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_entry        (scrub_entry_q),
      .scrub_result_valid (tags_scrub_done),
      .scrub_result_single(tags_scrub_single),
      .scrub_result_double(tags_scrub_double),
      .inject_valid       (inject_valid && inject_memory == MEM_SA_TAGS),
      .inject             (inject),
      .inject_applied     (tags_inject_applied)
  );

  // Poison bitmap, 64 SAs per word
  assign b_poison_word = b_q.req.sa_index[SA_IDX_W-1:POISON_BIT_W];
  assign poison_read_addr = b_stay ? b_poison_word : a_req.req.sa_index[SA_IDX_W-1:POISON_BIT_W];

  arr_sa_poison poison (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_enable        (read_set_valid),
      .read_addr          (poison_read_addr),
      .view_addr          (b_poison_word),
      .view_word          (poison_view),
      .view_double        (poison_double),
      .update_valid       (poison_valid),
      .update_ready       (poison_ready),
      .update_index       (poison_index),
      .update_value       (poison_value),
      .steal              (poison_steal),
      .init               (poison_init),
      .busy               (poison_pending),
      .scrub_ready        (poison_scrub_ready),
      .scrub_valid        (scrub_issue),
      .scrub_addr         (POISON_WORD_ADDR_W'(scrub_entry_q)),
      .scrub_result_valid (poison_scrub_done),
      .scrub_result_single(poison_scrub_single),
      .scrub_result_double(poison_scrub_double),
      .inject_valid       (inject_valid && inject_memory == MEM_SA_POISON),
      .inject             (inject),
      .inject_applied     (poison_inject_applied)
  );

  // Stage B views with last cycle's writes folded in
  assign b_set = set_of(b_q.req.sa_index);

  always_comb begin
    for (int way = 0; way < SA_WAYS; way++) begin
      tag_view[way]  = tag_decoded[way];
      tag_error[way] = tag_double[way];
      if (tag_write_prev_q && tag_write_prev_entry_q == {b_set, WAY_W'(way)}) begin
        tag_view[way]  = tag_write_prev_word_q;
        tag_error[way] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_write_prev_q <= 1'b0;
    end else begin
      tag_write_prev_q <= tag_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_write_valid) begin
      tag_write_prev_entry_q <= tag_write_entry;
      tag_write_prev_word_q  <= tag_write_word;
    end
  end

  // Locks: the youngest active entry of the SA, skipping the entry being replayed
  always_comb begin
    locked  = 1'b0;
    lock_id = '0;
    for (int m = 0; m < MISS_ENTRIES; m++) begin
      lock_match[m] = entry_active_q[m] && entry_youngest_q[m] &&
                      (entry_req_q[m].op != SA_OP_FLUSH_ALL) &&
                      (entry_req_q[m].sa_index == b_q.req.sa_index) &&
                      !(b_q.is_replay && b_q.replay_id == MISS_W'(m));
      if (lock_match[m]) begin
        locked  = 1'b1;
        lock_id = MISS_W'(m);
      end
    end
  end

  // Way status
  always_comb begin
    for (int way = 0; way < SA_WAYS; way++) begin
      way_filling[way] = 1'b0;
      way_reserved_other[way] = 1'b0;
      for (int m = 0; m < MISS_ENTRIES; m++) begin
        if (entry_active_q[m] && entry_reserved_q[m] && entry_way_q[m] == {b_set, WAY_W'(way)}) begin
          way_filling[way] = way_filling[way] || (entry_filling_q[m] && entry_has_way_q[m]);
          if (!(b_q.is_replay && b_q.replay_id == MISS_W'(m))) begin
            way_reserved_other[way] = 1'b1;
          end
        end
      end
      way_match[way] = !tag_error[way] && tag_view[way].tag.valid &&
                       (tag_view[way].tag.sa_index == b_q.req.sa_index);
      way_hit[way] = way_match[way] && !way_filling[way];
      way_candidate[way] = !way_reserved_other[way] && !tag_error[way] &&
                           (pins_q[{b_set, WAY_W'(way)}] == '0);
    end
  end

  always_comb begin
    hit_any = 1'b0;
    hit_way = '0;
    for (int way = SA_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        hit_any = 1'b1;
        hit_way = WAY_W'(way);
      end
    end
  end

  // Victim: an empty way first, else the next candidate from a rotating start
  always_comb begin
    logic [WAY_W-1:0] way_index;
    victim_found = 1'b0;
    victim_way   = '0;
    for (int step = SA_WAYS - 1; step >= 0; step--) begin
      way_index = victim_pointer_q + WAY_W'(step);
      if (way_candidate[way_index]) begin
        victim_found = 1'b1;
        victim_way   = way_index;
      end
    end
    for (int way = SA_WAYS - 1; way >= 0; way--) begin
      if (way_candidate[way] && !tag_view[way].tag.valid) begin
        victim_way = WAY_W'(way);
      end
    end
  end

  // A replay that misses again takes back its own entry, with the requests behind it
  // still parked there. A new entry could be unavailable when every entry waits in the
  // replay queue, and its own way is always a victim candidate once unpinned.
  assign allocate_id = b_q.is_replay ? b_q.replay_id : free_id;

  always_comb begin
    free_found = 1'b0;
    free_id = '0;
    for (int m = MISS_ENTRIES - 1; m >= 0; m--) begin
      if (!entry_active_q[m]) begin
        free_found = 1'b1;
        free_id = MISS_W'(m);
      end
    end
  end

  assign is_flush_all = (b_q.req.op == SA_OP_FLUSH_ALL);
  assign is_command = (b_q.req.op == SA_OP_ADD) || (b_q.req.op == SA_OP_DELETE) ||
                      (b_q.req.op == SA_OP_FLUSH);
  assign poisoned = poison_view[b_q.req.sa_index[POISON_BIT_W-1:0]] || poison_double;

  // Decision. The poison bit comes out of the deepest decode, so whether the request
  // completes must not wait for it: a job completes once the done queue and its hit or
  // miss path can both take it, and the bit only picks which of them does.
  assign b_decide = b_valid_q && b_fresh_q && (tag_error == '0);
  assign job_ready = done_fifo_ready &&
                     (hit_any ? hit_fifo_ready : ((free_found || b_q.is_replay) && victim_found));

  always_comb begin
    do_park = 1'b0;
    do_done = 1'b0;
    do_hit = 1'b0;
    do_allocate = 1'b0;
    allocate_has_way = 1'b0;
    allocate_way = victim_way;
    b_complete = 1'b0;
    b_allocates = 1'b0;
    if (b_decide) begin
      if (is_flush_all) begin
        b_complete  = free_found || b_q.is_replay;
        b_allocates = 1'b1;
        do_allocate = b_complete;
      end else if (locked) begin
        b_complete = park_in_ready[lock_id];
        do_park = b_complete;
      end else if (is_command) begin
        b_complete = (free_found || b_q.is_replay) && (hit_any || victim_found);
        b_allocates = 1'b1;
        do_allocate = b_complete;
        allocate_has_way = hit_any;
        allocate_way = hit_way;
      end else begin
        b_complete = job_ready;
        b_allocates = !hit_any;
        do_done = job_ready && poisoned;
        do_hit = job_ready && !poisoned && hit_any;
        do_allocate = job_ready && !poisoned && !hit_any;
        allocate_has_way = 1'b1;
      end
    end
  end

  // Stage A holds back the entry that may be re-armed. A replayed miss that turns out
  // poisoned is not re-armed after all, which costs that entry one replay cycle.
  assign rearm_early = b_complete && b_allocates && b_q.is_replay;
  assign rearm = do_allocate && b_q.is_replay;

  // A command on an SA that is not cached still reserves a victim way, which the engine
  // never sees. Jobs parked behind it replay into that way, because every other way of
  // the set can be held by entries waiting behind it in the replay queue.
  assign reserve_way = (is_command && !hit_any) ? victim_way : allocate_way;

  always_comb begin
    park_push = '0;
    if (do_park) begin
      park_push[lock_id] = 1'b1;
    end
  end

  assign hit_entry = {b_set, hit_way};
  assign hit_next = '{
          job: b_q.req.job,
          inbound: (b_q.req.op == SA_OP_ESP_IN),
          sa_index: b_q.req.sa_index,
          entry: hit_entry,
          cipher: cipher_e'(8'(tag_view[hit_way].cipher))
      };
  assign done_next = '{
          job: b_q.req.job,
          status: ST_UNCORRECTABLE,
          soft_lifetime: 1'b0,
          out_len: '0,
          info: '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_fresh_q <= 1'b0;
    end else begin
      if (a_take) begin
        b_valid_q <= 1'b1;
      end else if (b_complete) begin
        b_valid_q <= 1'b0;
      end
      b_fresh_q <= !poison_steal;
    end
  end

  always_ff @(posedge clk) begin
    if (a_take) begin
      b_q <= a_req;
    end
  end

  // Parked requests, one queue per miss entry
  for (genvar m = 0; m < MISS_ENTRIES; m++) begin : g_park
    arr_fifo #(
        .T    (sa_req_t),
        .DEPTH(PARK_DEPTH)
    ) park_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (park_push[m]),
        .in_ready (park_in_ready[m]),
        .in_data  (b_q.req),
        .out_valid(park_out_valid[m]),
        .out_ready(park_pop[m]),
        .out_data (park_out[m]),
        .count    ()
    );
  end

  // Completed entries wait here for their replay turn
  arr_fifo #(
      .T    (logic [MISS_W-1:0]),
      .DEPTH(MISS_ENTRIES)
  ) replay_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (complete_valid),
      .in_ready (),
      .in_data  (complete_id),
      .out_valid(replay_valid),
      .out_ready(replay_pop),
      .out_data (replay_id),
      .count    ()
  );

  assign replay_end = replay_valid && !entry_self_q[replay_id] && !park_out_valid[replay_id] &&
                      !park_push[replay_id];

  // A re-armed entry leaves the queue and comes back when its new fill completes. If the
  // entry already ended, the queue head is another entry and stays.
  assign replay_pop = replay_end || (rearm && replay_valid && replay_id == b_q.replay_id);

  // Miss table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_active_q <= '0;
      entry_filling_q <= '0;
      entry_youngest_q <= '0;
      entry_self_q <= '0;
      entry_has_way_q <= '0;
      entry_reserved_q <= '0;
      victim_pointer_q <= '0;
      miss_valid <= 1'b0;
    end else begin
      miss_valid <= do_allocate;
      if (replay_end) begin
        entry_active_q[replay_id]   <= 1'b0;
        entry_youngest_q[replay_id] <= 1'b0;
      end
      if (a_take && replay_candidate && entry_self_q[replay_id]) begin
        entry_self_q[replay_id] <= 1'b0;
      end
      if (complete_valid) begin
        entry_filling_q[complete_id] <= 1'b0;
        entry_self_q[complete_id] <= complete_replay;
      end
      if (do_allocate) begin
        for (int m = 0; m < MISS_ENTRIES; m++) begin
          if (entry_req_q[m].sa_index == b_q.req.sa_index && !is_flush_all) begin
            entry_youngest_q[m] <= 1'b0;
          end
        end
        entry_active_q[allocate_id]   <= 1'b1;
        entry_filling_q[allocate_id]  <= 1'b1;
        entry_youngest_q[allocate_id] <= !is_flush_all;
        entry_has_way_q[allocate_id]  <= allocate_has_way;
        entry_reserved_q[allocate_id] <= !is_flush_all;
        if (allocate_has_way && !is_command) begin
          victim_pointer_q <= victim_pointer_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_allocate) begin
      entry_req_q[allocate_id] <= b_q.req;
      entry_way_q[allocate_id] <= {b_set, reserve_way};
      miss <= '{
          id: allocate_id,
          op: b_q.req.op,
          job: b_q.req.job,
          sa_index: b_q.req.sa_index,
          record_addr: b_q.req.record_addr,
          has_way: allocate_has_way,
          entry: {b_set, allocate_way},
          victim_valid: !is_command && tag_view[allocate_way].tag.valid,
          victim_sa: tag_view[allocate_way].tag.sa_index
      };
    end
  end

  // Pin counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_valid_q <= 1'b0;
      total_pins_q  <= '0;
      for (int e = 0; e < SA_ENTRIES; e++) begin
        pins_q[e] <= '0;
      end
    end else begin
      unpin_valid_q <= unpin_valid;
      if (do_hit != unpin_valid_q) begin
        total_pins_q <= do_hit ? total_pins_q + 1'b1 : total_pins_q - 1'b1;
      end
      if (do_hit && !(unpin_valid_q && unpin_entry_q == hit_entry)) begin
        pins_q[hit_entry] <= pins_q[hit_entry] + 1'b1;
      end
      if (unpin_valid_q && !(do_hit && hit_entry == unpin_entry_q)) begin
        pins_q[unpin_entry_q] <= pins_q[unpin_entry_q] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unpin_valid) begin
      unpin_entry_q <= unpin_entry;
    end
  end

  // The engine's pin query is answered from a flop, a cycle late. It asks only about a way
  // its own entry has reserved, which takes no new pin, so a late zero is still true.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_query_zero <= 1'b0;
    end else begin
      pin_query_zero <= (pins_q[pin_query_entry] == '0);
    end
  end

  assign pins_all_zero = (total_pins_q == '0);

  // Outputs
  arr_fifo #(
      .T    (sa_hit_t),
      .DEPTH(2)
  ) hit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (do_hit),
      .in_ready (hit_fifo_ready),
      .in_data  (hit_next),
      .out_valid(hit_valid),
      .out_ready(hit_ready),
      .out_data (hit),
      .count    ()
  );

  arr_fifo #(
      .T    (job_done_t),
      .DEPTH(2)
  ) done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (do_done),
      .in_ready (done_fifo_ready),
      .in_data  (done_next),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      .count    ()
  );

  // A tag that cannot be decoded holds the pipeline until the engine has named and
  // poisoned its SA from the state word and cleared the way. A repair that waits while the
  // engine writes that way is dropped, because the new tag replaces the damaged one and the
  // state word then names the new SA, which must not be poisoned.
  assign lookup_repair = b_valid_q && b_fresh_q && (tag_error != '0);
  assign repair_cancel = repair_valid_q && !repair_done && tag_write_valid &&
                         tag_write_entry == repair_entry_q;

  always_comb begin
    lookup_repair_entry = {b_set, WAY_W'(0)};
    for (int way = SA_WAYS - 1; way >= 0; way--) begin
      if (tag_error[way]) begin
        lookup_repair_entry = {b_set, WAY_W'(way)};
      end
    end
  end

  assign lookup_repair_live = lookup_repair &&
                              !(tag_write_valid && tag_write_entry == lookup_repair_entry);
  assign scrub_repair_live = scrub_repair_q &&
                             !(tag_write_valid && tag_write_entry == scrub_repair_entry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_valid_q <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      error_valid <= (do_done && poison_double) || (poison_scrub_done && poison_scrub_double);
      if (repair_done || repair_cancel) begin
        repair_valid_q <= 1'b0;
      end else if (!repair_valid_q && (lookup_repair_live || scrub_repair_live)) begin
        repair_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!repair_valid_q && lookup_repair_live) begin
      repair_entry_q <= lookup_repair_entry;
    end else if (!repair_valid_q && scrub_repair_live) begin
      repair_entry_q <= scrub_repair_entry_q;
    end
    if (do_done) begin
      error_sa <= b_q.req.sa_index;
    end else if (poison_scrub_done) begin
      error_sa <= {scrub_entry_q, POISON_BIT_W'(0)};
    end
  end

  // Scrub: the tag of one way and one poison word per request, read in a cycle without a
  // lookup. Only words with an error are reported, the tag first.
  assign scrub_ready = !scrub_held_q;
  assign scrub_issue = scrub_held_q && !stop && !b_valid_q && !hold_valid_q && !replay_valid &&
                       !req_valid && !poison_steal && !poison_init && tags_scrub_ready &&
                       poison_scrub_ready && !tag_report_q && !poison_report_q && !scrub_repair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_held_q <= 1'b0;
      tag_report_q <= 1'b0;
      poison_report_q <= 1'b0;
      scrub_repair_q <= 1'b0;
      inject_applied <= 1'b0;
    end else begin
      if (scrub_valid && scrub_ready) begin
        scrub_held_q <= 1'b1;
      end else if (scrub_issue) begin
        scrub_held_q <= 1'b0;
      end

      if (tags_scrub_done) begin
        tag_report_q <= tags_scrub_single || tags_scrub_double;
      end else if (scrub_done && scrub_taken && tag_report_q) begin
        tag_report_q <= 1'b0;
      end
      if (poison_scrub_done) begin
        poison_report_q <= poison_scrub_single || poison_scrub_double;
      end else if (scrub_done && scrub_taken && !tag_report_q) begin
        poison_report_q <= 1'b0;
      end

      if (tags_scrub_done && tags_scrub_double) begin
        scrub_repair_q <= 1'b1;
      end else if (!scrub_repair_live || (!repair_valid_q && !lookup_repair_live)) begin
        scrub_repair_q <= 1'b0;
      end

      inject_applied <= tags_inject_applied || poison_inject_applied;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_valid && scrub_ready) begin
      scrub_entry_q <= scrub_entry;
    end
    if (tags_scrub_done) begin
      tag_report_result_q <= '{
          memory: MEM_SA_TAGS,
          addr: SCRUB_ADDR_W'(scrub_entry_q),
          corrected: scrub_count_t'(tags_scrub_single),
          uncorrectable: tags_scrub_double
      };
      scrub_repair_entry_q <= scrub_entry_q;
    end
    if (poison_scrub_done) begin
      poison_report_result_q <= '{
          memory: MEM_SA_POISON,
          addr: SCRUB_ADDR_W'({1'b1, scrub_entry_q}),
          corrected: scrub_count_t'(poison_scrub_single),
          uncorrectable: poison_scrub_double
      };
    end
  end

  assign scrub_done = tag_report_q || poison_report_q;
  assign scrub_result = tag_report_q ? tag_report_result_q : poison_report_result_q;

  assign poison_busy = poison_pending;
  assign repair_valid = repair_valid_q;
  assign repair_entry = repair_entry_q;
  assign idle = !b_valid_q && !poison_init && (entry_active_q == '0) && !replay_valid && !poison_pending;

endmodule
