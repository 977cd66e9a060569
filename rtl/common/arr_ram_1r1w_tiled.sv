// Two-port RAM built from ASAP7 fakeregfile macros, tiled by width and depth. We pick the
// 32x46 macro up to 32 words, 64x64 up to 64 and 128x64 above, so a deep memory becomes
// several banks of 128 words. The write goes to one bank, the read enables one bank, and
// the bank of the last read steers the output mux, so read data holds between reads.
module arr_ram_1r1w_tiled #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // Macro shape
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  // Deep and wide memories gate the row address per bank. A shared row net would reach
  // every macro, and the flow adds no buffers to it before placement. A macro ignores its
  // row while its enable is low, so the gated rows change nothing.
  localparam bit BANK_ROWS = (BANKS > 1) && (BANKS * COLUMNS > 8);

  logic [MACRO_ADDR_W-1:0] write_row;
  logic [MACRO_ADDR_W-1:0] read_row;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] read_bank;
  logic [BANK_W-1:0] read_bank_q;
  logic [PADDED_W-1:0] write_word;
  logic [PADDED_W-1:0] bank_read_word[BANKS];

  assign write_word = PADDED_W'(write_data);

  // Row and bank split
  if (BANKS > 1) begin : gen_banked
    assign write_row  = write_addr[MACRO_ADDR_W-1:0];
    assign read_row   = read_addr[MACRO_ADDR_W-1:0];
    assign write_bank = write_addr[ADDR_W-1:MACRO_ADDR_W];
    assign read_bank  = read_addr[ADDR_W-1:MACRO_ADDR_W];
  end else begin : gen_single
    assign write_row  = MACRO_ADDR_W'(write_addr);
    assign read_row   = MACRO_ADDR_W'(read_addr);
    assign write_bank = '0;
    assign read_bank  = '0;
  end

  // Output bank select
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_data = WIDTH'(bank_read_word[read_bank_q]);

  // Macro array
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic bank_write;
    logic bank_read;
    logic [MACRO_ADDR_W-1:0] bank_write_row;
    logic [MACRO_ADDR_W-1:0] bank_read_row;

    assign bank_write = write_enable && (write_bank == BANK_W'(bank));
    assign bank_read  = read_enable && (read_bank == BANK_W'(bank));

    if (BANK_ROWS) begin : gen_bank_rows
      assign bank_write_row = write_row & {MACRO_ADDR_W{write_bank == BANK_W'(bank)}};
      assign bank_read_row  = read_row & {MACRO_ADDR_W{read_bank == BANK_W'(bank)}};
    end else begin : gen_shared_rows
      assign bank_write_row = write_row;
      assign bank_read_row  = read_row;
    end

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      localparam int unsigned LOW = column * MACRO_WIDTH;

      if (MACRO_DEPTH == 32) begin : gen_32x46
        fakeregfile_32x46 macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(bank_read_word[bank][LOW+:MACRO_WIDTH]),
            .wen_in   (bank_write),
            .ren_in   (bank_read),
            .raddr_in (bank_read_row),
            .waddr_in (bank_write_row),
            .wdata_in (write_word[LOW+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else if (MACRO_DEPTH == 64) begin : gen_64x64
        fakeregfile_64x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(bank_read_word[bank][LOW+:MACRO_WIDTH]),
            .wen_in   (bank_write),
            .ren_in   (bank_read),
            .raddr_in (bank_read_row),
            .waddr_in (bank_write_row),
            .wdata_in (write_word[LOW+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end else begin : gen_128x64
        fakeregfile_128x64 macro (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(bank_read_word[bank][LOW+:MACRO_WIDTH]),
            .wen_in   (bank_write),
            .ren_in   (bank_read),
            .raddr_in (bank_read_row),
            .waddr_in (bank_write_row),
            .wdata_in (write_word[LOW+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end

endmodule
