// RAM-backed dispatch queue that can hold every job slot, with a short flop stage
// ahead of the output so that it pops one entry per cycle.
module arr_sched_queue #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 256,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    input  T                   push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output T                   pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned STAGE_DEPTH = 4;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_pending;
  logic [WIDTH-1:0] read_data;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic stage_in_ready;

  // Read ahead while the output stage has room
  assign read_issue = (stored != '0) && ((32'(stage_count) + 32'(read_pending)) < STAGE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push_valid) begin
        write_addr <= (write_addr == ADDR_W'(DEPTH - 1)) ? '0 : write_addr + 1'b1;
      end
      if (read_issue) begin
        read_addr <= (read_addr == ADDR_W'(DEPTH - 1)) ? '0 : read_addr + 1'b1;
      end
      if (push_valid != read_issue) begin
        stored <= push_valid ? stored + 1'b1 : stored - 1'b1;
      end
      read_pending <= read_issue;
    end
  end

  arr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) storage (
      .clk         (clk),
      .write_enable(push_valid),
      .write_addr  (write_addr),
      .write_data  (push_data),
      .read_enable (read_issue),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  arr_fifo #(
      .T    (T),
      .DEPTH(STAGE_DEPTH)
  ) stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (stage_in_ready),
      .in_data  (T'(read_data)),
      .out_valid(pop_valid),
      .out_ready(pop_ready),
      .out_data (pop_data),
      .count    (stage_count)
  );

  assign count = stored + COUNT_W'(read_pending) + COUNT_W'(stage_count);

endmodule
