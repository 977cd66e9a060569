// AXI4 manager rules on the DMA port
module arr_axi_checker
  import arr_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    // Payloads are checked only in the fields these rules use
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    m_aw_valid,
    input logic    m_aw_ready,
    input axi_ax_t m_aw,
    input logic    m_w_valid,
    input logic    m_w_ready,
    input axi_w_t  m_w,
    input logic    m_b_valid,
    input logic    m_b_ready,
    input axi_b_t  m_b,
    input logic    m_ar_valid,
    input logic    m_ar_ready,
    input axi_ax_t m_ar,
    input logic    m_r_valid,
    input logic    m_r_ready,
    input axi_r_t  m_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LEN_QUEUE = 64;

  // Burst shape
  assert_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid |->
      m_ar.len < 8'd16 && m_ar.size == AXI_SIZE_32B && m_ar.burst == AXI_BURST_INCR
      && m_ar.addr[4:0] == 5'd0 && m_ar.cache == 4'b0011 && m_ar.prot == 3'b000);

  assert_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_aw_valid |->
      m_aw.len < 8'd16 && m_aw.size == AXI_SIZE_32B && m_aw.burst == AXI_BURST_INCR
      && m_aw.addr[4:0] == 5'd0 && m_aw.cache == 4'b0011 && m_aw.prot == 3'b000);

  assert_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_ar_valid |->
      {1'b0, m_ar.addr[11:5]} + {4'd0, m_ar.len[3:0]} < 8'd128);

  assert_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_aw_valid |->
      {1'b0, m_aw.addr[11:5]} + {4'd0, m_aw.len[3:0]} < 8'd128);

  // Outstanding bursts per ID, W beats per AW
  logic [6:0] rd_outstanding[IDS];
  logic [6:0] wr_outstanding[IDS];
  logic [6:0] rd_total;
  logic [6:0] wr_total;
  logic [7:0] aw_len[LEN_QUEUE];
  logic [7:0] w_len[LEN_QUEUE];
  logic [5:0] aw_count;
  logic [5:0] w_burst;
  logic [7:0] w_beat;
  logic [5:0] aw_lead;
  logic [5:0] w_lead;

  assign aw_lead = aw_count - w_burst;
  assign w_lead  = w_burst - aw_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        rd_outstanding[id] <= '0;
        wr_outstanding[id] <= '0;
      end
      rd_total <= '0;
      wr_total <= '0;
      aw_count <= '0;
      w_burst  <= '0;
      w_beat   <= '0;
    end else begin
      if (m_ar_valid && m_ar_ready) begin
        rd_outstanding[m_ar.id] <= rd_outstanding[m_ar.id] + 1'b1;
      end
      if (m_r_valid && m_r_ready) begin
        assert (rd_outstanding[m_r.id] != '0 || (m_ar_valid && m_ar_ready && m_ar.id == m_r.id))
        else $error("R for ID %0d with no read outstanding", m_r.id);
        if (m_r.last) begin
          rd_outstanding[m_r.id] <= rd_outstanding[m_r.id] - 1'b1
              + 7'(m_ar_valid && m_ar_ready && m_ar.id == m_r.id);
        end
      end
      rd_total <= rd_total + 7'(m_ar_valid && m_ar_ready) - 7'(m_r_valid && m_r_ready && m_r.last);
      assert (rd_total <= 7'd32)
      else $error("more than 32 reads outstanding");

      if (m_aw_valid && m_aw_ready) begin
        wr_outstanding[m_aw.id] <= wr_outstanding[m_aw.id] + 1'b1;
        aw_len[aw_count] <= m_aw.len;
        aw_count <= aw_count + 1'b1;
      end
      if (m_b_valid && m_b_ready) begin
        assert (wr_outstanding[m_b.id] != '0)
        else $error("B for ID %0d with no write", m_b.id);
        wr_outstanding[m_b.id] <= wr_outstanding[m_b.id] - 1'b1
            + 7'(m_aw_valid && m_aw_ready && m_aw.id == m_b.id);
      end
      wr_total <= wr_total + 7'(m_aw_valid && m_aw_ready) - 7'(m_b_valid && m_b_ready);
      assert (wr_total <= 7'd32)
      else $error("more than 32 writes outstanding");

      // WLAST exactly on beat len of the matching AW, checked once both are known
      if (m_w_valid && m_w_ready) begin
        if (m_w.last) begin
          w_len[w_burst] <= w_beat;
          w_burst <= w_burst + 1'b1;
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 1'b1;
          assert (w_beat < 8'd15)
          else $error("W burst longer than 16 beats");
        end
        if (aw_lead != '0 && aw_lead <= 6'd32) begin
          assert (m_w.last == (w_beat == aw_len[w_burst]))
          else $error("WLAST wrong on beat %0d of burst with len %0d", w_beat, aw_len[w_burst]);
        end
      end
    end
  end

  // W bursts that ran ahead of their AW are compared when the AW is accepted
  always_ff @(posedge clk) begin
    if (rst_n && m_aw_valid && m_aw_ready && w_lead != '0 && w_lead <= 6'd32) begin
      assert (w_len[aw_count] == m_aw.len)
      else $error("W burst of %0d beats for AW len %0d", w_len[aw_count] + 1, m_aw.len);
    end
  end

endmodule

bind arr_dma arr_axi_checker axi_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .m_aw_valid(m_aw_valid),
    .m_aw_ready(m_aw_ready),
    .m_aw      (m_aw),
    .m_w_valid (m_w_valid),
    .m_w_ready (m_w_ready),
    .m_w       (m_w),
    .m_b_valid (m_b_valid),
    .m_b_ready (m_b_ready),
    .m_b       (m_b),
    .m_ar_valid(m_ar_valid),
    .m_ar_ready(m_ar_ready),
    .m_ar      (m_ar),
    .m_r_valid (m_r_valid),
    .m_r_ready (m_r_ready),
    .m_r       (m_r)
);

// Manager port, quiet in reset
bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(axi_ax_t)),
    .CHANNELS       (2),
    .RESET_VALID_LOW(2'b11)
) axi_address_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({m_ar_valid, m_aw_valid}),
    .ready  ({m_ar_ready, m_aw_ready}),
    .payload({m_ar, m_aw})
);

bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(axi_w_t)),
    .RESET_VALID_LOW(1'b1)
) axi_w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (m_w_valid),
    .ready  (m_w_ready),
    .payload(m_w)
);

bind arr_dma arr_handshake_checker #(
    .WIDTH          ($bits(axi_r_t)),
    .CHANNELS       (2),
    .RESET_READY_LOW(2'b11)
) axi_response_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  ({m_r_valid, m_b_valid}),
    .ready  ({m_r_ready, m_b_ready}),
    .payload({m_r, $bits(axi_r_t)'(m_b)})
);
