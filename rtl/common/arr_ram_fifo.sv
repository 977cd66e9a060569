// FIFO on a 1R1W RAM with a registered head and one skid entry. The writer keeps ram_count
// below DEPTH.
module arr_ram_fifo #(
    parameter  type         T       = logic             [7:0],
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input  logic               clk,
    // The bound checker uses rst_n in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               in_valid,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] ram_count
);

  localparam int unsigned WIDTH = $bits(T);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic read_enable;
  logic read_pending;
  logic [WIDTH-1:0] read_data;
  logic skid_valid;
  T skid_data;
  logic pop;

  assign pop = out_valid && out_ready;

  // A read is issued only when the head and skid entries can take it next cycle
  assign read_enable = (ram_count != '0) &&
      ((2'(out_valid) + 2'(skid_valid) + 2'(read_pending) - 2'(pop)) < 2'd2);

  arr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) storage (
      .clk         (clk),
      .write_enable(in_valid),
      .write_addr  (write_ptr),
      .write_data  (in_data),
      .read_enable (read_enable),
      .read_addr   (read_ptr),
      .read_data   (read_data)
  );

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
    end else begin
      if (in_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_enable) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (in_valid != read_enable) begin
        ram_count <= in_valid ? ram_count + 1'b1 : ram_count - 1'b1;
      end
      read_pending <= read_enable;
    end
  end

  // Head and skid entries
  logic head_load;
  logic skid_load;
  logic skid_to_head;

  always_comb begin
    skid_to_head = pop && skid_valid;
    head_load = read_pending && (!out_valid || (pop && !skid_valid));
    skid_load = read_pending && !head_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (skid_to_head || head_load) begin
        out_valid <= 1'b1;
      end else if (pop) begin
        out_valid <= 1'b0;
      end
      if (skid_load) begin
        skid_valid <= 1'b1;
      end else if (skid_to_head) begin
        skid_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_to_head) begin
      out_data <= skid_data;
    end else if (head_load) begin
      out_data <= read_data;
    end
    if (skid_load) begin
      skid_data <= read_data;
    end
  end

endmodule
