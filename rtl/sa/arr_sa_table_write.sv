// Engine writes to the host SA table: open mark, delete and the sa_add copy
//
// The engine parks in its write step and names the kind of write. We issue the command,
// send its beats (the sa_add copy streams the staging RAM one read ahead of the write
// port) and wait for the response. An open mark is done once its beat is sent, because
// its response returns behind any held write-back on the same AXI ID. The victim buffer
// reports a failed mark like a failed write-back, which poisons the SA.
module arr_sa_table_write
  import arr_pkg::*;
  import arr_sa_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            active,
    input  table_write_e                    kind,
    input  logic                            long_record,
    input  logic         [       JOB_W-1:0] job,
    input  logic         [      ADDR_W-1:0] record_addr,
    output logic                            done,
    output logic                            error,
    input  logic         [  AXI_DATA_W-1:0] mark_beat,
    input  logic         [  AXI_DATA_W-1:0] delete_beat,
    input  logic         [  AXI_DATA_W-1:0] table_beat_data,
    input  logic         [BEAT_COUNT_W-1:0] table_beat_bytes,
    output logic                            stage_read,
    output logic         [             3:0] stage_read_addr,
    output logic         [             3:0] table_beat,
    output logic                            eng_cmd_valid,
    input  logic                            eng_cmd_ready,
    output dma_cmd_t                        eng_cmd,
    output logic                            eng_beat_valid,
    input  logic                            eng_beat_ready,
    output dma_wr_beat_t                    eng_beat,
    input  logic                            eng_resp_valid,
    input  logic                            eng_resp_error
);

  typedef enum logic [2:0] {
    WRITE_CMD,
    WRITE_BEAT,
    WRITE_TABLE_READ,
    WRITE_TABLE_BEAT,
    WRITE_RESP
  } write_step_e;

  localparam logic [3:0] STAGE_LAST_READ = 4'd8;

  write_step_e step_q;
  logic [3:0] table_read_q;
  logic table_beat_valid_q;
  logic [3:0] table_last_beat;

  // The sealed blob of an HMAC SA ends in beat 14, that of an AEAD SA in beat 10
  assign table_last_beat = long_record ? 4'd14 : 4'd10;

  assign table_beat = table_read_q;
  assign done = ((step_q == WRITE_RESP) && eng_resp_valid) ||
                ((step_q == WRITE_BEAT) && (kind == WRITE_MARK) && eng_beat_ready);
  assign error = (step_q == WRITE_RESP) && eng_resp_error;

  // Command
  assign eng_cmd_valid = active && (step_q == WRITE_CMD);
  always_comb begin
    eng_cmd = '{
        job: job,
        slot: '0,
        sg_count: '0,
        addr: record_addr,
        offset: LEN_W'(SA_STATE_OFFSET),
        length: LEN_W'(BEAT_BYTES)
    };
    if (kind == WRITE_TABLE) begin
      eng_cmd.offset = '0;
      eng_cmd.length = long_record ? LEN_W'(TABLE_BYTES_HMAC) : LEN_W'(TABLE_BYTES_AEAD);
    end else if (kind == WRITE_DELETE) begin
      eng_cmd.offset = '0;
      eng_cmd.length = LEN_W'(2);
    end
  end

  // Beats
  always_comb begin
    eng_beat_valid = 1'b0;
    eng_beat = '{data: mark_beat, bytes: BEAT_COUNT_W'(32), last: 1'b1};
    if (step_q == WRITE_BEAT) begin
      eng_beat_valid = 1'b1;
      if (kind == WRITE_DELETE) begin
        eng_beat.bytes = BEAT_COUNT_W'(2);
        eng_beat.data  = delete_beat;
      end
    end else if (step_q == WRITE_TABLE_BEAT) begin
      eng_beat_valid = table_beat_valid_q || (table_read_q > STAGE_LAST_READ);
      eng_beat.last  = (table_read_q == table_last_beat);
      eng_beat.data  = table_beat_data;
      eng_beat.bytes = table_beat_bytes;
    end
  end

  // Staging RAM reads run one beat ahead of the write port
  assign stage_read = (step_q == WRITE_TABLE_READ) ||
                      ((step_q == WRITE_TABLE_BEAT) && eng_beat_ready && eng_beat_valid &&
                       table_read_q < STAGE_LAST_READ);
  assign stage_read_addr = (step_q == WRITE_TABLE_READ) ? 4'd0 : table_read_q + 4'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= WRITE_CMD;
      table_read_q <= '0;
      table_beat_valid_q <= 1'b0;
    end else begin
      unique case (step_q)
        WRITE_CMD: begin
          if (eng_cmd_valid && eng_cmd_ready) begin
            step_q <= (kind == WRITE_TABLE) ? WRITE_TABLE_READ : WRITE_BEAT;
          end
        end

        WRITE_BEAT: begin
          if (eng_beat_ready) begin
            step_q <= (kind == WRITE_MARK) ? WRITE_CMD : WRITE_RESP;
          end
        end

        WRITE_TABLE_READ: begin
          table_read_q <= '0;
          table_beat_valid_q <= 1'b1;
          step_q <= WRITE_TABLE_BEAT;
        end

        WRITE_TABLE_BEAT: begin
          if (eng_beat_valid && eng_beat_ready) begin
            table_read_q <= table_read_q + 4'd1;
            if (eng_beat.last) begin
              table_beat_valid_q <= 1'b0;
              step_q <= WRITE_RESP;
            end
          end
        end

        WRITE_RESP: begin
          if (eng_resp_valid) begin
            step_q <= WRITE_CMD;
          end
        end

        default: step_q <= WRITE_CMD;
      endcase
    end
  end

endmodule
