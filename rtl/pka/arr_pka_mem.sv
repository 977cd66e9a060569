// Operand memory: eight 64-bit banks with a read and a write crossbar.
// Every requester names a physical bank and offset and gets its word a cycle later. The
// microcode places operands so that no two requesters use one bank port in the same cycle,
// and the checker holds it to that. A clear writes zero to one offset of every bank.
module arr_pka_mem
  import arr_pka_pkg::*;
(
    input  logic                         clk,
    input  mem_read_t                    read        [NUM_READERS],
    output logic       [     WORD_W-1:0] read_data   [NUM_READERS],
    input  mem_write_t                   write       [NUM_WRITERS],
    input  logic                         clear_valid,
    input  logic       [BANK_ADDR_W-1:0] clear_offset
);

  logic [NUM_BANKS-1:0] bank_read_enable;
  logic [BANK_ADDR_W-1:0] bank_read_addr[NUM_BANKS];
  logic [WORD_W-1:0] bank_read_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_write_enable;
  logic [BANK_ADDR_W-1:0] bank_write_addr[NUM_BANKS];
  logic [WORD_W-1:0] bank_write_data[NUM_BANKS];

  // Request crossbars
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_read_enable[b] = 1'b0;
      bank_read_addr[b] = '0;
      bank_write_enable[b] = 1'b0;
      bank_write_addr[b] = '0;
      bank_write_data[b] = '0;
      for (int r = 0; r < NUM_READERS; r++) begin
        if (read[r].valid && read[r].addr.bank == BANK_W'(b)) begin
          bank_read_enable[b] = 1'b1;
          bank_read_addr[b]   = read[r].addr.offset;
        end
      end
      for (int w = 0; w < NUM_WRITERS; w++) begin
        if (write[w].valid && write[w].addr.bank == BANK_W'(b)) begin
          bank_write_enable[b] = 1'b1;
          bank_write_addr[b]   = write[w].addr.offset;
          bank_write_data[b]   = write[w].data;
        end
      end
      if (clear_valid) begin
        bank_write_enable[b] = 1'b1;
        bank_write_addr[b]   = clear_offset;
        bank_write_data[b]   = '0;
      end
    end
  end

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    arr_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH)
    ) ram (
        .clk         (clk),
        .write_enable(bank_write_enable[b]),
        .write_addr  (bank_write_addr[b]),
        .write_data  (bank_write_data[b]),
        .read_enable (bank_read_enable[b]),
        .read_addr   (bank_read_addr[b]),
        .read_data   (bank_read_data[b])
    );
  end

  // Read data returns to the requester a cycle later
  logic [BANK_W-1:0] read_bank_q[NUM_READERS];

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_READERS; r++) begin
      if (read[r].valid) begin
        read_bank_q[r] <= read[r].addr.bank;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_READERS; r++) begin
      read_data[r] = bank_read_data[read_bank_q[r]];
    end
  end

endmodule
