// Credit and queue invariants of the ESP class queues
module arr_esp_classes_checker
  import arr_pkg::*;
  import arr_esp_pkg::*;
#(
    parameter int unsigned CREDITS       = 24,
    parameter int unsigned QUEUE_DEPTH   = 256,
    parameter int unsigned CREDIT_W      = 5,
    parameter int unsigned QUEUE_COUNT_W = 9
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            esp_sa_hit_ready,
    input logic                                            classes_fetch_valid,
    input logic                                            fetch_classes_ready,
    input sa_hit_t                                         classes_fetch_hit,
    input logic                                            dispatch_release_valid,
    input esp_class_e                                      dispatch_release_class,
    input logic       [NUM_CLASSES-1:0]                    select_release_valid,
    input logic       [NUM_CLASSES-1:0][     CREDIT_W-1:0] credits_used,
    input logic       [NUM_CLASSES-1:0][QUEUE_COUNT_W-1:0] queue_count
);

  assert_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      classes_fetch_valid && !fetch_classes_ready |=>
      classes_fetch_valid && $stable(
      classes_fetch_hit
  ));

  assert_no_hit_in_reset :
  assert property (@(posedge clk) !rst_n |-> !esp_sa_hit_ready);

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : gen_class
    // A class never holds more jobs in the shared stages than its queue at dispatch takes
    assert_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        credits_used[class_index] <= CREDIT_W'(CREDITS));

    // Every release belongs to a job that took a credit
    assert_release_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        CREDIT_W'(select_release_valid[class_index]) +
        CREDIT_W'(dispatch_release_valid && dispatch_release_class == esp_class_e'(class_index)) <=
        credits_used[class_index]);

    assert_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count[class_index] < QUEUE_COUNT_W'(QUEUE_DEPTH));
  end

endmodule

bind arr_esp_classes arr_esp_classes_checker #(
    .CREDITS      (CREDITS),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .CREDIT_W     (CREDIT_W),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) checker_inst (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .esp_sa_hit_ready      (esp_sa_hit_ready),
    .classes_fetch_valid   (classes_fetch_valid),
    .fetch_classes_ready   (fetch_classes_ready),
    .classes_fetch_hit     (classes_fetch_hit),
    .dispatch_release_valid(dispatch_release_valid),
    .dispatch_release_class(dispatch_release_class),
    .select_release_valid  (select_release_valid),
    .credits_used          (credits_used),
    .queue_count           (queue_count)
);
