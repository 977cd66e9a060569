// Interrupt message writer on the MSG stream
//
// Error and SA interrupts go ahead of ring interrupts, and rings take turns.
// Every message is a 4-byte write. We keep up to MAX_OUTSTANDING writes open
// with their addresses and retire each one on its write response.
module arr_host_msg
  import arr_pkg::*;
  import arr_host_pkg::*;
#(
    parameter  int unsigned NUM_RINGS  = 64,
    localparam int unsigned RING_IDX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_RINGS-1:0] irq_pending,
    output logic                 irq_take_valid,
    output logic [   RING_W-1:0] irq_take_ring,
    output logic                 msg_read_valid,
    output logic [   RING_W-1:0] msg_ring,
    input  logic [   ADDR_W-1:0] msg_irq_addr,
    input  logic [         31:0] msg_irq_data,

    input  logic              err_irq_pending,
    output logic              err_irq_take,
    input  logic [ADDR_W-1:0] err_irq_addr,
    input  logic [      31:0] err_irq_data,
    input  logic [ADDR_W-1:0] sa_irq_addr,
    input  logic [      15:0] sa_irq_data_high,

    input  logic                esp_host_sa_irq_valid,
    output logic                host_esp_sa_irq_ready,
    input  logic [SA_IDX_W-1:0] esp_host_sa_irq_sa,

    output logic         host_dma_wr_cmd_valid,
    input  logic         dma_host_wr_cmd_ready,
    output dma_cmd_t     host_dma_wr_cmd,
    output logic         host_dma_wr_data_valid,
    input  logic         dma_host_wr_data_ready,
    output dma_wr_beat_t host_dma_wr_data,
    input  logic         dma_host_wr_resp_valid,
    output logic         host_dma_wr_resp_ready,
    // Message writes carry no job or slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_resp_t dma_host_wr_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       msg_error_valid,
    output err_event_t msg_error_event
);

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned MESSAGE_BYTES = 4;

  typedef enum logic [1:0] {
    SOURCE_ERROR,
    SOURCE_SA,
    SOURCE_RING
  } source_e;

  logic sa_held;
  logic [SA_IDX_W-1:0] sa_index;
  logic sa_take;

  logic [RING_IDX_W-1:0] ring_index;
  logic ring_valid;

  logic select_valid;
  source_e select_source;
  logic load_valid;
  source_e load_source;
  logic [ADDR_W-1:0] load_addr;
  logic [31:0] load_data;
  logic outputs_free;
  logic send;
  logic send_write;
  logic [ADDR_W-1:0] send_addr;
  logic room;
  logic start;
  logic resp_fire;
  logic [ADDR_W-1:0] open_addr;

  // SA interrupt holding register
  assign sa_take = start && !err_irq_pending && sa_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_held <= 1'b0;
      host_esp_sa_irq_ready <= 1'b0;
    end else begin
      if (esp_host_sa_irq_valid && host_esp_sa_irq_ready) begin
        sa_held <= 1'b1;
      end else if (sa_take) begin
        sa_held <= 1'b0;
      end
      host_esp_sa_irq_ready <= !(sa_held && !sa_take) &&
                               !(esp_host_sa_irq_valid && host_esp_sa_irq_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (esp_host_sa_irq_valid && host_esp_sa_irq_ready) begin
      sa_index <= esp_host_sa_irq_sa;
    end
  end

  // Source selection, one message at a time
  arr_rr_arb #(
      .N(NUM_RINGS)
  ) ring_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (irq_pending),
      .advance    (start && !err_irq_pending && !sa_held),
      // The index is enough, the one-hot grant is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .grant      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(ring_index),
      .grant_valid(ring_valid)
  );

  assign start = !select_valid && !load_valid && room && (err_irq_pending || sa_held || ring_valid);
  assign err_irq_take = start && err_irq_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid   <= 1'b0;
      irq_take_valid <= 1'b0;
    end else begin
      select_valid   <= start;
      irq_take_valid <= start && !err_irq_pending && !sa_held;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      select_source <= err_irq_pending ? SOURCE_ERROR : (sa_held ? SOURCE_SA : SOURCE_RING);
      msg_ring <= RING_W'(ring_index);
      irq_take_ring <= RING_W'(ring_index);
    end
  end

  assign msg_read_valid = select_valid && (select_source == SOURCE_RING);

  // Message parameters, ring values arrive one cycle after the select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else if (select_valid) begin
      load_valid <= 1'b1;
    end else if (send) begin
      load_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      load_source <= select_source;
      unique case (select_source)
        SOURCE_ERROR: begin
          load_addr <= err_irq_addr;
          load_data <= err_irq_data;
        end
        SOURCE_SA: begin
          load_addr <= sa_irq_addr;
          load_data <= {sa_irq_data_high, sa_index};
        end
        default: begin
          load_addr <= '0;
          load_data <= '0;
        end
      endcase
    end
  end

  // SA messages with no address are dropped here
  assign outputs_free = !host_dma_wr_cmd_valid && !host_dma_wr_data_valid;
  assign send = load_valid && outputs_free;
  assign send_write = send && !(load_source == SOURCE_SA && load_addr == '0);
  assign send_addr = (load_source == SOURCE_RING) ? msg_irq_addr : load_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_dma_wr_cmd_valid  <= 1'b0;
      host_dma_wr_data_valid <= 1'b0;
    end else begin
      if (send_write) begin
        host_dma_wr_cmd_valid  <= 1'b1;
        host_dma_wr_data_valid <= 1'b1;
      end else begin
        if (dma_host_wr_cmd_ready) begin
          host_dma_wr_cmd_valid <= 1'b0;
        end
        if (dma_host_wr_data_ready) begin
          host_dma_wr_data_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      host_dma_wr_cmd.job <= '0;
      host_dma_wr_cmd.slot <= '0;
      host_dma_wr_cmd.sg_count <= '0;
      host_dma_wr_cmd.offset <= '0;
      host_dma_wr_cmd.length <= LEN_W'(MESSAGE_BYTES);
      host_dma_wr_data.bytes <= BEAT_COUNT_W'(MESSAGE_BYTES);
      host_dma_wr_data.last <= 1'b1;
      host_dma_wr_cmd.addr <= send_addr;
      if (load_source == SOURCE_RING) begin
        host_dma_wr_data.data <= {(AXI_DATA_W - 32)'(0), msg_irq_data};
      end else begin
        host_dma_wr_data.data <= {(AXI_DATA_W - 32)'(0), load_data};
      end
    end
  end

  // Open writes, answered in the order they were sent
  assign resp_fire = dma_host_wr_resp_valid && host_dma_wr_resp_ready;

  arr_fifo #(
      .T    (logic [ADDR_W-1:0]),
      .DEPTH(MAX_OUTSTANDING)
  ) open_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_write),
      .in_ready (room),
      .in_data  (send_addr),
      // Every response has an open write, and in_ready gives the room
      /* verilator lint_off PINCONNECTEMPTY */
      .out_valid(),
      .out_ready(resp_fire),
      .out_data (open_addr),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_dma_wr_resp_ready <= 1'b0;
      msg_error_valid <= 1'b0;
    end else begin
      host_dma_wr_resp_ready <= 1'b1;
      msg_error_valid <= resp_fire && dma_host_wr_resp.error;
    end
  end

  always_ff @(posedge clk) begin
    if (resp_fire) begin
      msg_error_event.unit <= UNIT_HOST;
      msg_error_event.code <= ST_BUS_ERROR;
      msg_error_event.ring <= '0;
      msg_error_event.job  <= '0;
      msg_error_event.addr <= open_addr;
    end
  end

endmodule
