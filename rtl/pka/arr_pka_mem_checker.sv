// Operand memory: at most one reader and one writer per bank and cycle, clears alone
module arr_pka_mem_checker
  import arr_pka_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input mem_read_t  read       [NUM_READERS],
    input mem_write_t write      [NUM_WRITERS],
    input logic       clear_valid
);

  function automatic logic read_conflict(input mem_read_t requests[NUM_READERS]);
    for (int i = 0; i < NUM_READERS; i++) begin
      for (int j = i + 1; j < NUM_READERS; j++) begin
        if (requests[i].valid && requests[j].valid
            && requests[i].addr.bank == requests[j].addr.bank) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic write_conflict(input mem_write_t requests[NUM_WRITERS]);
    for (int i = 0; i < NUM_WRITERS; i++) begin
      for (int j = i + 1; j < NUM_WRITERS; j++) begin
        if (requests[i].valid && requests[j].valid
            && requests[i].addr.bank == requests[j].addr.bank) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  assert_one_reader_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !read_conflict(read));

  assert_one_writer_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !write_conflict(write));

  function automatic logic any_write(input mem_write_t requests[NUM_WRITERS]);
    for (int i = 0; i < NUM_WRITERS; i++) begin
      if (requests[i].valid) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  assert_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !any_write(write));

endmodule

// Bound to the core, whose reset the memory itself does not take
bind arr_pka_core arr_pka_mem_checker memory_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read(read),
    .write(write),
    .clear_valid(clear_valid)
);
