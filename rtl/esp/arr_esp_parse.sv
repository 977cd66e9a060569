// Header parse of fetched ESP jobs. The first stage reads the IP version and header length
// and picks out the ESP header behind it, the second works out the output lengths of every
// mode the SA might select, since the SA parameters only arrive at dispatch.
module arr_esp_parse
  import arr_pkg::*;
  import arr_esp_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         fetch_parse_valid,
    output logic         parse_fetch_ready,
    input  esp_fetched_t fetch_parse_job,
    output logic         parse_dispatch_valid,
    input  logic         dispatch_parse_ready,
    output esp_parsed_t  parse_dispatch_job
);

  localparam int unsigned IPV6_HDR_BYTES = 40;

  // Padded ESP payload: payload, padding and the two trailer bytes, a multiple of four
  function automatic logic [LEN_W-1:0] padded_len(input logic [LEN_W-1:0] payload);
    logic [1:0] pad;
    pad = 2'd2 - payload[1:0];
    return payload + LEN_W'(pad) + LEN_W'(2);
  endfunction

  logic advance_s1;
  logic advance_s2;
  logic valid_s1;
  esp_parsed_t job_s1;

  assign advance_s2 = !parse_dispatch_valid || dispatch_parse_ready;
  assign advance_s1 = !valid_s1 || advance_s2;
  assign parse_fetch_ready = advance_s1;

  // Stage 1: IP header and ESP header fields
  logic [3:0] version;
  logic [3:0] ihl;
  logic is_ipv4;
  logic is_ipv6;
  logic [FRAME_LEN_W-1:0] ip_len;
  logic [LEN_W-1:0] src_len;
  logic [127:0] esp_fields;
  esp_parsed_t parsed;

  always_comb begin
    src_len = fetch_parse_job.params.src_len;
    version = fetch_parse_job.header[7:4];
    ihl = fetch_parse_job.header[3:0];
    is_ipv4 = (version == 4'd4) && (ihl >= 4'd5);
    is_ipv6 = (version == 4'd6);
    ip_len = is_ipv6 ? FRAME_LEN_W'(IPV6_HDR_BYTES) : FRAME_LEN_W'({ihl, 2'b00});

    // ESP header and IV sit right behind the IP header (20 to 60 bytes)
    esp_fields = '0;
    for (int words = 5; words <= 15; words++) begin
      if (ip_len == FRAME_LEN_W'(4 * words)) begin
        esp_fields = fetch_parse_job.header[32*words+:128];
      end
    end

    parsed = '0;
    parsed.hit = fetch_parse_job.hit;
    parsed.ring = fetch_parse_job.params.ring;
    parsed.src_addr = fetch_parse_job.params.src_addr;
    parsed.src_sg_count = fetch_parse_job.params.src_sg_count;
    parsed.dst_addr = fetch_parse_job.params.dst_addr;
    parsed.dst_sg_count = fetch_parse_job.params.dst_sg_count;
    parsed.src_len = src_len;
    parsed.dst_len = fetch_parse_job.params.dst_len;
    parsed.bus_error = fetch_parse_job.bus_error;
    parsed.ip_header = fetch_parse_job.header[IP_MAX_BYTES*8-1:0];
    parsed.ipv6 = is_ipv6;
    parsed.ip_len = ip_len;
    parsed.protocol = is_ipv6 ? fetch_parse_job.header[6*8+:8] : fetch_parse_job.header[9*8+:8];
    parsed.spi = swap_word(esp_fields[31:0]);
    parsed.seq_lo = swap_word(esp_fields[63:32]);
    // Inbound the IV is the packet's, outbound the descriptor's (CBC only)
    parsed.iv = fetch_parse_job.hit.inbound ?
        {64'd0, swap_word(esp_fields[95:64]), swap_word(esp_fields[127:96])} :
        fetch_parse_job.params.iv;
    parsed.iv_drbg = fetch_parse_job.params.iv_drbg;

    // Outbound tunnel needs only a known inner version, transport a whole IP header
    parsed.tunnel_bad = !is_ipv4 && !is_ipv6;
    parsed.transport_bad = (!is_ipv4 && !is_ipv6) || (LEN_W'(ip_len) > src_len);
    // HMAC packets take the shortest framing here, and dispatch checks the SA's own
    if (fetch_parse_job.hit.inbound) begin
      if (cipher_hmac(fetch_parse_job.hit.cipher)) begin
        parsed.transport_bad = (!is_ipv4 && !is_ipv6) ||
            (src_len < LEN_W'(ip_len) + LEN_W'(ESP_HDR_BYTES + MIN_CIPHERTEXT + HMAC_ICV_MIN));
      end else begin
        parsed.transport_bad = (!is_ipv4 && !is_ipv6) ||
            (src_len < LEN_W'(ip_len) + LEN_W'(ESP_HDR_IV_BYTES + MIN_CIPHERTEXT + ICV_BYTES));
      end
      parsed.tunnel_bad = parsed.transport_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance_s1) begin
      valid_s1 <= fetch_parse_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s1 && fetch_parse_valid) begin
      job_s1 <= parsed;
    end
  end

  // Stage 2: output lengths and capacity checks
  esp_parsed_t sized;
  logic [LEN_W-1:0] body_len;

  always_comb begin
    sized = job_s1;
    body_len = job_s1.src_len - LEN_W'(job_s1.ip_len);
    sized.body_len_transport = body_len;
    sized.cipher_len = body_len - LEN_W'(ESP_HDR_IV_BYTES + ICV_BYTES);
    sized.out_len_tunnel4 = padded_len(job_s1.src_len) + LEN_W'(20 + ESP_HDR_IV_BYTES + ICV_BYTES);
    sized.out_len_tunnel6 = padded_len(job_s1.src_len) + LEN_W'(40 + ESP_HDR_IV_BYTES + ICV_BYTES);
    sized.out_len_transport = padded_len(body_len) + LEN_W'(job_s1.ip_len) +
        LEN_W'(ESP_HDR_IV_BYTES + ICV_BYTES);
    if (job_s1.hit.inbound) begin
      sized.out_len_tunnel4   = sized.cipher_len;
      sized.out_len_tunnel6   = sized.cipher_len;
      sized.out_len_transport = sized.cipher_len + LEN_W'(job_s1.ip_len);
    end
    // An output of 64 KB or more has no valid IP length, so it never fits
    sized.fit_tunnel4 = (sized.out_len_tunnel4 <= job_s1.dst_len) && !sized.out_len_tunnel4[LEN_W-1];
    sized.fit_tunnel6 = (sized.out_len_tunnel6 <= job_s1.dst_len) && !sized.out_len_tunnel6[LEN_W-1];
    sized.fit_transport = (sized.out_len_transport <= job_s1.dst_len) &&
        !sized.out_len_transport[LEN_W-1];
  end

  esp_parsed_t job_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_dispatch_valid <= 1'b0;
    end else if (advance_s2) begin
      parse_dispatch_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_s2 && valid_s1) begin
      job_s2 <= sized;
    end
  end

  assign parse_dispatch_job = job_s2;

endmodule
