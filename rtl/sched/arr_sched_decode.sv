// Descriptor decode and validation. We register the fetched descriptor, check it
// against the rules of its opcode, pick its dispatch class and build the SA request,
// ESP job and job table word. The last CQ address of every ring is kept here so that
// each job knows whether its record follows its predecessor's in the queue.
module arr_sched_decode
  import arr_pkg::*;
  import arr_sched_pkg::*;
#(
    parameter int unsigned NUM_RINGS = 64,
    parameter bit PKA_EN = 1'b1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  fetch_desc_t             in_desc,
    input  logic        [JOB_W-1:0] in_job,
    output logic                    out_valid,
    output decoded_t                out_decoded,
    output logic                    out_contiguous
);

  localparam int unsigned RING_INDEX_W = (NUM_RINGS > 1) ? $clog2(NUM_RINGS) : 1;

  // Engines built into this configuration
  localparam bit DRBG_PRESENT = 1'b1;

  localparam logic [31:0] SG_LIMIT = 32'(SG_MAX);

  logic s1_valid;
  fetch_desc_t s1_desc;
  logic [JOB_W-1:0] s1_job;
  logic [ADDR_W-1:0] s1_expected_cq_addr;
  logic [ADDR_W-1:0] s1_next_cq_addr;

  desc_t desc;
  desc_esp_t esp;
  desc_sa_t sa;
  desc_pk_t pk;
  desc_drbg_t drbg;
  logic flush_all;
  logic header_ok;
  logic esp_ok;
  logic sa_index_ok;
  logic sa_reserved_ok;
  logic pk_ok;
  logic drbg_ok;
  route_e route;
  status_e status;
  sa_op_e sa_op;
  logic [LEN_W-1:0] dst_len_clamped;
  logic [1:0] pka_class;
  decoded_t decoded;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_desc <= in_desc;
      s1_job  <= in_job;
    end
  end

  // Expected next CQ address per ring
  assign s1_next_cq_addr = s1_desc.cq_addr + ADDR_W'(CQ_RECORD_BYTES);

  arr_ram_1r1w #(
      .WIDTH(ADDR_W),
      .DEPTH(NUM_RINGS)
  ) expected_cq_ram (
      .clk         (clk),
      .write_enable(s1_valid),
      .write_addr  (s1_desc.ring[RING_INDEX_W-1:0]),
      .write_data  (s1_next_cq_addr),
      .read_enable (in_valid),
      .read_addr   (in_desc.ring[RING_INDEX_W-1:0]),
      .read_data   (s1_expected_cq_addr)
  );

  // Field views
  assign desc = s1_desc.desc;
  assign esp = desc_esp_t'(desc.body);
  assign sa = desc_sa_t'(desc.body);
  assign pk = desc_pk_t'(desc.body);
  assign drbg = desc_drbg_t'(desc.body);
  assign flush_all = desc.flags[DESC_FLAG_FLUSH_ALL];

  // Validation rules
  localparam logic [31:0] DRBG_BYTES_LIMIT = 32'd65536;

  assign header_ok = (desc.flags[7:2] == '0) && (desc.reserved_2 == '0);

  assign esp_ok = (esp.sa_index[31:SA_IDX_W] == '0)
      && (esp.src_len != '0)
      && (esp.src_len[31:16] == '0)
      && (esp.dst_len != '0)
      && (32'(esp.src_sg_count) <= SG_LIMIT)
      && (32'(esp.dst_sg_count) <= SG_LIMIT)
      && (esp.reserved_38 == '0)
      && (esp.reserved_56 == '0);

  assign sa_index_ok = (sa.sa_index[31:SA_IDX_W] == '0);
  assign sa_reserved_ok = (sa.reserved_12 == '0) && (sa.reserved_24 == '0);

  // The top two bits of the operation byte name the opcode's class
  assign pk_ok = (pk.reserved_12 == '0) && (pk.reserved_40 == '0) && (pk.operation[7:6] == pka_class);
  assign drbg_ok = (drbg.reserved_12 == '0) && (drbg.reserved_24 == '0)
      && (drbg.byte_count != '0) && (drbg.byte_count <= DRBG_BYTES_LIMIT);

  // Dispatch class
  always_comb begin
    route  = ROUTE_IMMEDIATE;
    status = ST_MALFORMED;
    sa_op  = SA_OP_ESP_OUT;
    unique case (desc.opcode)
      OP_ESP_OUT: begin
        sa_op = SA_OP_ESP_OUT;
        if (header_ok && esp_ok) route = ROUTE_LOOKUP;
      end
      OP_ESP_IN: begin
        sa_op = SA_OP_ESP_IN;
        if (header_ok && esp_ok) route = ROUTE_LOOKUP;
      end
      OP_SA_ADD: begin
        sa_op = SA_OP_ADD;
        if (header_ok && sa_reserved_ok && sa_index_ok) route = ROUTE_LOOKUP;
      end
      OP_SA_DELETE: begin
        sa_op = SA_OP_DELETE;
        if (header_ok && sa_reserved_ok && sa_index_ok && (sa.record_addr == '0)) begin
          route = ROUTE_LOOKUP;
        end
      end
      OP_SA_FLUSH: begin
        sa_op = flush_all ? SA_OP_FLUSH_ALL : SA_OP_FLUSH;
        if (header_ok && sa_reserved_ok && (flush_all || sa_index_ok) && (sa.record_addr == '0)) begin
          route = ROUTE_LOOKUP;
        end
      end
      OP_PK_RSA, OP_PK_ECDSA, OP_PK_ECDH: begin
        if (PKA_EN && header_ok && pk_ok) route = ROUTE_PKA;
      end
      OP_DRBG: begin
        if (DRBG_PRESENT && header_ok && drbg_ok) route = ROUTE_DRBG;
      end
      default: begin
      end
    endcase

    // A descriptor whose fetch failed completes with bus error, whatever its bytes
    if (s1_desc.fetch_error) begin
      route  = ROUTE_IMMEDIATE;
      status = ST_BUS_ERROR;
    end
  end

  // Outputs of the decode
  always_comb begin
    unique case (desc.opcode)
      OP_PK_ECDSA: pka_class = PKA_CLASS_ECDSA;
      OP_PK_ECDH: pka_class = PKA_CLASS_ECDH;
      default: pka_class = PKA_CLASS_RSA;
    endcase
  end

  assign dst_len_clamped = (esp.dst_len[31:LEN_W] != '0) ? '1 : esp.dst_len[LEN_W-1:0];

  always_comb begin
    decoded = '0;
    decoded.job = s1_job;
    decoded.ring = s1_desc.ring;
    decoded.route = route;
    decoded.status = status;

    decoded.sa_req.job = s1_job;
    decoded.sa_req.op = sa_op;
    decoded.sa_req.sa_index = sa.sa_index[SA_IDX_W-1:0];
    if (desc.opcode inside {OP_SA_ADD, OP_SA_DELETE, OP_SA_FLUSH}) begin
      decoded.sa_req.record_addr = sa.record_addr;
    end

    decoded.esp_job.src_addr = esp.src_addr;
    decoded.esp_job.src_len = esp.src_len[LEN_W-1:0];
    decoded.esp_job.src_sg_count = esp.src_sg_count[SG_COUNT_W-1:0];
    decoded.esp_job.dst_addr = esp.dst_addr;
    decoded.esp_job.dst_len = dst_len_clamped;
    decoded.esp_job.dst_sg_count = esp.dst_sg_count[SG_COUNT_W-1:0];
    decoded.esp_job.iv = esp.iv;
    decoded.esp_job.iv_drbg = desc.flags[DESC_FLAG_IV_DRBG];
    decoded.esp_job.ring = s1_desc.ring;

    decoded.pka_job.job = s1_job;
    decoded.pka_job.ring = s1_desc.ring;
    decoded.pka_job.operation = pk.operation;
    decoded.pka_job.curve = pk.curve;
    decoded.pka_job.size_bits = pk.size_bits;
    decoded.pka_job.key_addr = pk.key_addr;
    decoded.pka_job.src_addr = pk.src_addr;
    decoded.pka_job.dst_addr = pk.dst_addr;

    decoded.drbg_job.job = s1_job;
    decoded.drbg_job.ring = s1_desc.ring;
    decoded.drbg_job.byte_count = drbg.byte_count[LEN_W-1:0];
    decoded.drbg_job.dst_addr = drbg.dst_addr;

    decoded.info.desc_index = s1_desc.desc_index;
    decoded.info.cookie = desc.cookie;
    decoded.info.cq_addr = s1_desc.cq_addr;
    decoded.info.cq_phase = s1_desc.cq_phase;
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      out_decoded <= decoded;
      out_contiguous <= (s1_desc.cq_addr == s1_expected_cq_addr);
    end
  end

endmodule
