// DRBG control and status registers
//
// A command write is passed to the DRBG as a one-cycle pulse together with the
// additional-input words, which are cleared once a command or zeroize has taken them.
// The extra words are write-only, so personalization strings never read back.
module arr_host_drbg
  import arr_pkg::*;
  import arr_host_pkg::*;
  import arr_drbg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   reg_write_valid,
    input  logic [AXIL_ADDR_W-1:2] reg_write_addr,
    input  logic [AXIL_DATA_W-1:0] reg_write_data,
    input  logic [AXIL_DATA_W-1:0] reg_write_bits,
    input  logic [AXIL_ADDR_W-1:2] reg_read_addr,
    output logic [AXIL_DATA_W-1:0] reg_read_data,

    input logic zeroize,

    output logic                              host_drbg_cmd_valid,
    output drbg_cmd_e                         host_drbg_cmd,
    output logic                              host_drbg_extra_valid,
    output logic      [    EXTRA_BYTES*8-1:0] host_drbg_extra,
    output logic      [     RCT_CUTOFF_W-1:0] host_drbg_rct_cutoff,
    output logic      [     APT_CUTOFF_W-1:0] host_drbg_apt_cutoff,
    output logic      [RESEED_INTERVAL_W-1:0] host_drbg_reseed_interval,
    input  logic                              drbg_host_instantiated,
    input  logic                              drbg_host_health_failed,
    input  logic                              drbg_host_busy
);

  localparam int unsigned WORD_INDEX_W = $clog2(DRBG_WINDOW_WORDS);
  localparam int unsigned EXTRA_INDEX_W = $clog2(DRBG_EXTRA_WORDS);
  localparam logic [AXIL_ADDR_W-1:2] WINDOW_TAG = REG_DRBG_BASE[AXIL_ADDR_W-1:2];
  localparam logic [WORD_INDEX_W-1:0] EXTRA_FIRST = WORD_INDEX_W'(REG_DRBG_EXTRA[AXIL_ADDR_W-1:2]);

  logic write_in_window;
  logic read_in_window;
  logic [WORD_INDEX_W-1:0] write_word;
  logic [WORD_INDEX_W-1:0] read_word;
  logic write_cmd;
  logic write_extra;
  logic [EXTRA_INDEX_W-1:0] extra_index;
  logic cmd_any;
  logic [DRBG_EXTRA_WORDS-1:0][31:0] extra_words_q;

  // Window decode
  assign write_in_window = reg_write_valid
      && (reg_write_addr[AXIL_ADDR_W-1:2+WORD_INDEX_W] == WINDOW_TAG[AXIL_ADDR_W-1:2+WORD_INDEX_W]);
  assign read_in_window =
      (reg_read_addr[AXIL_ADDR_W-1:2+WORD_INDEX_W] == WINDOW_TAG[AXIL_ADDR_W-1:2+WORD_INDEX_W]);
  assign write_word = reg_write_addr[2+:WORD_INDEX_W];
  assign read_word = reg_read_addr[2+:WORD_INDEX_W];

  assign write_cmd = write_in_window && (write_word == WORD_INDEX_W'(REG_DRBG_CMD[AXIL_ADDR_W-1:2]));
  assign write_extra = write_in_window && (write_word >= EXTRA_FIRST);
  assign extra_index = write_word[EXTRA_INDEX_W-1:0];
  assign cmd_any = reg_write_bits[DRBG_CMD_INSTANTIATE_BIT] || reg_write_bits[DRBG_CMD_RESEED_BIT]
      || reg_write_bits[DRBG_CMD_UNINSTANTIATE_BIT];

  // Command pulse. Uninstantiate wins over instantiate, and both over reseed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_drbg_cmd_valid <= 1'b0;
      host_drbg_cmd <= DRBG_CMD_UNINSTANTIATE;
      host_drbg_extra_valid <= 1'b0;
    end else begin
      host_drbg_cmd_valid <= write_cmd && cmd_any;
      if (write_cmd && cmd_any) begin
        host_drbg_extra_valid <= reg_write_bits[DRBG_CMD_EXTRA_BIT];
        if (reg_write_bits[DRBG_CMD_UNINSTANTIATE_BIT]) begin
          host_drbg_cmd <= DRBG_CMD_UNINSTANTIATE;
        end else if (reg_write_bits[DRBG_CMD_INSTANTIATE_BIT]) begin
          host_drbg_cmd <= DRBG_CMD_INSTANTIATE;
        end else begin
          host_drbg_cmd <= DRBG_CMD_RESEED;
        end
      end
    end
  end

  // Configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_drbg_rct_cutoff <= RCT_CUTOFF_DEFAULT;
      host_drbg_apt_cutoff <= APT_CUTOFF_DEFAULT;
      host_drbg_reseed_interval <= RESEED_INTERVAL_DEFAULT;
    end else begin
      if (write_in_window && (write_word == WORD_INDEX_W'(REG_DRBG_RCT_CUTOFF[AXIL_ADDR_W-1:2]))) begin
        host_drbg_rct_cutoff <= reg_write_data[RCT_CUTOFF_W-1:0];
      end
      if (write_in_window && (write_word == WORD_INDEX_W'(REG_DRBG_APT_CUTOFF[AXIL_ADDR_W-1:2]))) begin
        host_drbg_apt_cutoff <= reg_write_data[APT_CUTOFF_W-1:0];
      end
      if (write_in_window
          && (write_word == WORD_INDEX_W'(REG_DRBG_RESEED_INTERVAL[AXIL_ADDR_W-1:2]))) begin
        host_drbg_reseed_interval <= reg_write_data;
      end
    end
  end

  // Additional input. The DRBG samples it with the command pulse, so we clear it the
  // cycle after, and at once on zeroize.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra_words_q <= '0;
    end else if (zeroize || host_drbg_cmd_valid) begin
      extra_words_q <= '0;
    end else if (write_extra) begin
      extra_words_q[extra_index] <= reg_write_data;
    end
  end

  // Word i holds bytes 4i to 4i+3 of the string, the first in bits 7:0
  always_comb begin
    for (int i = 0; i < EXTRA_BYTES; i++) begin
      host_drbg_extra[EXTRA_BYTES*8-1-8*i-:8] = extra_words_q[i/4][8*(i%4)+:8];
    end
  end

  // Reads
  always_comb begin
    reg_read_data = '0;
    if (read_in_window) begin
      unique case (read_word)
        WORD_INDEX_W'(REG_DRBG_STATUS[AXIL_ADDR_W-1:2]): begin
          reg_read_data[DRBG_STATUS_INSTANTIATED] = drbg_host_instantiated;
          reg_read_data[DRBG_STATUS_HEALTH_FAILED] = drbg_host_health_failed;
          reg_read_data[DRBG_STATUS_BUSY] = drbg_host_busy;
        end
        WORD_INDEX_W'(REG_DRBG_RCT_CUTOFF[AXIL_ADDR_W-1:2]):
        reg_read_data[RCT_CUTOFF_W-1:0] = host_drbg_rct_cutoff;
        WORD_INDEX_W'(REG_DRBG_APT_CUTOFF[AXIL_ADDR_W-1:2]):
        reg_read_data[APT_CUTOFF_W-1:0] = host_drbg_apt_cutoff;
        WORD_INDEX_W'(REG_DRBG_RESEED_INTERVAL[AXIL_ADDR_W-1:2]):
        reg_read_data = host_drbg_reseed_interval;
        default: reg_read_data = '0;
      endcase
    end
  end

endmodule
