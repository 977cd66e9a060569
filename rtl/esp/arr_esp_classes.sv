// Class queues in front of the shared header fetch, parse and dispatch. Every pinned hit is
// queued by the cipher of its SA, and a class is let into the shared stages only while it holds
// a credit for a place in its own dispatched-job queue. A job therefore never stops in a shared
// stage for want of room, and a class whose lanes are busy only holds up its own hits.
module arr_esp_classes
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter int unsigned NUM_JOBS  = NUM_JOBS_MAX,
    parameter int unsigned CREDITS   = 24,
    parameter bit          CHACHA_EN = 1'b1
) (
    input  logic                         clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         sa_esp_hit_valid,
    output logic                         esp_sa_hit_ready,
    input  sa_hit_t                      sa_esp_hit,
    output logic                         classes_fetch_valid,
    input  logic                         fetch_classes_ready,
    output sa_hit_t                      classes_fetch_hit,
    input  logic                         dispatch_release_valid,
    input  esp_class_e                   dispatch_release_class,
    input  logic       [NUM_CLASSES-1:0] select_release_valid
);

  // A queue holds every pinned job of its class at worst
  localparam int unsigned QUEUE_DEPTH = 1 << $clog2(NUM_JOBS);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  // Hit queues
  esp_class_e hit_class;
  logic [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [NUM_CLASSES-1:0] queue_room;
  logic [NUM_CLASSES-1:0] head_valid;
  logic [NUM_CLASSES-1:0] head_pop;
  sa_hit_t [NUM_CLASSES-1:0] head;

  assign hit_class = cipher_class(sa_esp_hit.cipher, CHACHA_EN);

  // Ready is the same for every class, so it never depends on the offered hit, and it stays
  // low while the block is in reset
  logic intake_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_enable <= 1'b0;
    end else begin
      intake_enable <= 1'b1;
    end
  end

  assign esp_sa_hit_ready = intake_enable && (&queue_room);

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_queue
    assign queue_room[class_index] = (queue_count[class_index] < QUEUE_COUNT_W'(QUEUE_DEPTH - 1));

    arr_ram_fifo #(
        .T    (sa_hit_t),
        .DEPTH(QUEUE_DEPTH)
    ) hit_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (sa_esp_hit_valid && esp_sa_hit_ready && hit_class == esp_class_e'(class_index)),
        .in_data  (sa_esp_hit),
        .out_valid(head_valid[class_index]),
        .out_ready(head_pop[class_index]),
        .out_data (head[class_index]),
        .ram_count(queue_count[class_index])
    );
  end

  // Admission
  logic [NUM_CLASSES-1:0][CREDIT_W-1:0] credits_used;
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0] grant;
  logic [CLASS_W-1:0] grant_index;
  logic grant_valid;
  logic load;

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      eligible[class_index] = head_valid[class_index] &&
          (credits_used[class_index] < CREDIT_W'(CREDITS));
    end
  end

  assign load = !classes_fetch_valid || fetch_classes_ready;
  assign head_pop = (load && grant_valid) ? grant : '0;

  arr_rr_arb #(
      .N(NUM_CLASSES)
  ) class_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (load && grant_valid),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      classes_fetch_valid <= 1'b0;
    end else if (load) begin
      classes_fetch_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load && grant_valid) begin
      classes_fetch_hit <= head[grant_index];
    end
  end

  // Credits come back when a job leaves its class queue for a lane, or leaves dispatch
  // without one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        credits_used[class_index] <= credits_used[class_index] + CREDIT_W'(head_pop[class_index]) -
            CREDIT_W'(select_release_valid[class_index]) -
            CREDIT_W'(dispatch_release_valid &&
                      dispatch_release_class == esp_class_e'(class_index));
      end
    end
  end

endmodule
