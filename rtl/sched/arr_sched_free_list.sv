// Free list of job slots. After reset we write every slot number into the list RAM,
// one per cycle, and the list reports ready once all NUM_JOBS are in.
module arr_sched_free_list
  import arr_pkg::*;
#(
    parameter  int unsigned NUM_JOBS = 256,
    localparam int unsigned COUNT_W  = $clog2(NUM_JOBS + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               init_done,
    input  logic               alloc,
    output logic               head_valid,
    output logic [  JOB_W-1:0] head_job,
    output logic               head_valid_next,
    input  logic               free_valid,
    input  logic [  JOB_W-1:0] free_job,
    output logic [COUNT_W-1:0] free_count
);

  localparam int unsigned LIST_ADDR_W = (NUM_JOBS > 1) ? $clog2(NUM_JOBS) : 1;

  logic [LIST_ADDR_W-1:0] init_index;
  logic [LIST_ADDR_W-1:0] write_addr;
  logic [LIST_ADDR_W-1:0] read_addr;
  logic [COUNT_W-1:0] stored;
  logic read_issue;
  logic read_pending;
  logic held_valid;
  logic [JOB_W-1:0] held_job;
  logic [JOB_W-1:0] read_data;
  logic ram_write;
  logic [LIST_ADDR_W-1:0] ram_write_addr;
  logic [JOB_W-1:0] ram_write_data;

  // Head of the list: the held word, else the word being read
  assign head_valid = held_valid || read_pending;
  assign head_job = held_valid ? held_job : read_data;
  assign read_issue = init_done && (stored != '0) && (!head_valid || alloc);
  assign head_valid_next = (head_valid && !alloc) || read_issue;

  // Initial fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_index <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      init_index <= init_index + 1'b1;
      if (init_index == LIST_ADDR_W'(NUM_JOBS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  assign ram_write = !init_done || free_valid;
  assign ram_write_addr = init_done ? write_addr : init_index;
  assign ram_write_data = init_done ? free_job : JOB_W'(init_index);

  arr_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_JOBS)
  ) list_ram (
      .clk         (clk),
      .write_enable(ram_write),
      .write_addr  (ram_write_addr),
      .write_data  (ram_write_data),
      .read_enable (read_issue),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      if (!init_done) begin
        stored <= stored + 1'b1;
      end else begin
        if (free_valid) begin
          write_addr <= (write_addr == LIST_ADDR_W'(NUM_JOBS - 1)) ? '0 : write_addr + 1'b1;
        end
        if (read_issue) begin
          read_addr <= (read_addr == LIST_ADDR_W'(NUM_JOBS - 1)) ? '0 : read_addr + 1'b1;
        end
        if (free_valid != read_issue) begin
          stored <= free_valid ? stored + 1'b1 : stored - 1'b1;
        end
      end

      read_pending <= read_issue;

      if (alloc) begin
        held_valid <= 1'b0;
      end else if (read_pending) begin
        held_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending && !alloc && !held_valid) begin
      held_job <= read_data;
    end
  end

  assign free_count = stored + COUNT_W'(head_valid);

endmodule
