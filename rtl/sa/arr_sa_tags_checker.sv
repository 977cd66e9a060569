// Scrub port use of the tag RAMs
module arr_sa_tags_checker (
    input logic clk,
    input logic rst_n,
    input logic scrub_valid,
    input logic scrub_ready,
    input logic read_enable,
    input logic fix_valid_q,
    input logic write_valid,
    input logic ram_write_enable
);

  // The lookup scrubs only in a cycle without a read of its own and with no write-back waiting
  assert_scrub_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid |-> scrub_ready && !read_enable);

  // A waiting write-back takes the first cycle the engine leaves free
  assert_write_back_taken :
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid_q && !write_valid |-> ram_write_enable);

endmodule

bind arr_sa_tags arr_sa_tags_checker checker_inst (
    .clk             (clk),
    .rst_n           (rst_n),
    .scrub_valid     (scrub_valid),
    .scrub_ready     (scrub_ready),
    .read_enable     (read_enable),
    .fix_valid_q     (fix_valid_q),
    .write_valid     (write_valid),
    .ram_write_enable(ram_write_enable)
);
