// Scrub port use of the SECDED RAM
module arr_ecc_ram_1r1w_checker (
    input logic clk,
    input logic rst_n,
    input logic scrub_valid,
    input logic scrub_ready,
    input logic read_enable,
    input logic fix_valid_q,
    input logic write_enable,
    input logic ram_write_enable
);

  // The owner issues a scrub only when the port is free and no write-back waits
  assert_scrub_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_valid |-> scrub_ready && !read_enable);

  // A waiting write-back takes the first cycle the owner leaves free
  assert_write_back_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_valid_q && !write_enable |-> ram_write_enable);

endmodule

bind arr_ecc_ram_1r1w arr_ecc_ram_1r1w_checker checker_inst (
    .clk             (clk),
    .rst_n           (rst_n),
    .scrub_valid     (scrub_valid),
    .scrub_ready     (scrub_ready),
    .read_enable     (read_enable),
    .fix_valid_q     (fix_valid_q),
    .write_enable    (write_enable),
    .ram_write_enable(ram_write_enable)
);
