// ============================================================================
// sal_formal_io.sv : abstract I/O-coherent requester for the proofs
// ============================================================================

module sal_formal_io
  import sal_pkg::*;
  import sal_formal_pkg::*;
#(
    parameter int                                        NUM_LINES       = 4,
    parameter logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] LINES           = '0,
    parameter int                                        MAX_OUTSTANDING = 2,
    parameter int                                        MAX_WAIT        = 2,
    parameter logic [          7:0]                      READ_OPS        = 8'h3F,
    parameter logic [          3:0]                      WRITE_OPS       = 4'h7,
    parameter int                                        MAX_REQUESTS    = 0,
    parameter bit                                        FREE_IDS        = 1'b1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input io_choice_t i_choice,

    output logic    o_ar_valid,
    input  logic    i_ar_ready,
    output sal_ar_t o_ar,
    input  logic    i_r_valid,
    output logic    o_r_ready,
    input  sal_r_t  i_r,
    output logic    o_aw_valid,
    input  logic    i_aw_ready,
    output sal_aw_t o_aw,
    output logic    o_w_valid,
    input  logic    i_w_ready,
    output sal_w_t  o_w,
    input  logic    i_b_valid,
    output logic    o_b_ready,
    input  sal_b_t  i_b
);

  localparam int COUNT_WIDTH = $clog2(MAX_OUTSTANDING + 1);
  localparam int ISSUE_WIDTH = $clog2(MAX_REQUESTS + 2);
  localparam int WAIT_WIDTH = MAX_WAIT > 0 ? $clog2(MAX_WAIT + 1) : 1;

  // Opcode picks. The last entries are illegal on an I/O port and test the
  // error response.
  localparam sal_opcode_e READ_PICK[8] = '{
      OP_READ_NO_SNOOP,
      OP_READ_ONCE,
      OP_CLEAN_SHARED,
      OP_CLEAN_INVALID,
      OP_MAKE_INVALID,
      OP_READ_ONCE,
      OP_READ_SHARED,
      OP_READ_UNIQUE
  };
  localparam sal_opcode_e WRITE_PICK[4] = '{
      OP_WRITE_NO_SNOOP,
      OP_WRITE_UNIQUE,
      OP_WRITE_LINE_UNIQUE,
      OP_WRITE_BACK
  };

  // ==========================================================================
  // State
  // ==========================================================================

  logic                               ar_valid_r;
  sal_ar_t                            ar_r;
  logic                               aw_valid_r;
  sal_aw_t                            aw_r;
  logic    [    COUNT_WIDTH-1:0]      reads_r;
  logic    [    COUNT_WIDTH-1:0]      writes_r;
  logic    [MAX_OUTSTANDING-1:0][2:0] w_burst_r;
  logic    [MAX_OUTSTANDING-1:0][2:0] w_burst_nxt;
  logic    [    COUNT_WIDTH-1:0]      w_count_r;
  logic    [    COUNT_WIDTH-1:0]      w_count_nxt;
  logic    [                1:0]      w_beat_r;
  logic    [     WAIT_WIDTH-1:0]      r_wait_r;
  logic    [     WAIT_WIDTH-1:0]      b_wait_r;
  logic    [     WAIT_WIDTH-1:0]      w_wait_r;
  logic    [    ISSUE_WIDTH-1:0]      issued_r;
  logic                               budget_left;

  logic                               ar_handshake;
  logic                               aw_handshake;
  logic                               w_handshake;
  logic                               r_done;
  logic                               b_done;
  logic                               issue_read;
  logic                               issue_write;
  sal_ar_t                            read_request;
  sal_aw_t                            write_request;

  // ==========================================================================
  // Requests
  // ==========================================================================

  assign read_request = make_request(
      READ_PICK[i_choice.read_op],
      LINES[i_choice.read_line],
      FREE_IDS && i_choice.read_id,
      i_choice.read_beat,
      i_choice.read_len
  );
  assign write_request = make_request(
      WRITE_PICK[i_choice.write_op],
      LINES[i_choice.write_line],
      FREE_IDS && i_choice.write_id,
      i_choice.write_beat,
      i_choice.write_len
  );

  assign budget_left = MAX_REQUESTS == 0 || 32'(issued_r) < MAX_REQUESTS;
  assign issue_read  = !ar_valid_r && i_choice.issue_read && budget_left &&
                       READ_OPS[i_choice.read_op] && 32'(i_choice.read_line) < NUM_LINES &&
                       reads_r < COUNT_WIDTH'(MAX_OUTSTANDING);
  assign issue_write = !aw_valid_r && i_choice.issue_write && budget_left && !issue_read &&
                       WRITE_OPS[i_choice.write_op] && 32'(i_choice.write_line) < NUM_LINES &&
                       writes_r < COUNT_WIDTH'(MAX_OUTSTANDING);

  // ==========================================================================
  // Channels
  // ==========================================================================

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;
  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;
  assign o_r_ready = !i_choice.r_stall || r_wait_r >= WAIT_WIDTH'(MAX_WAIT);
  assign o_b_ready = !i_choice.b_stall || b_wait_r >= WAIT_WIDTH'(MAX_WAIT);
  assign o_w_valid = w_count_r != '0 && (!i_choice.w_stall || w_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_w.data = '0;
  assign o_w.strb = '1;
  assign o_w.last = {1'b0, w_beat_r} == w_burst_r[0] - 3'd1;

  assign ar_handshake = o_ar_valid && i_ar_ready;
  assign aw_handshake = o_aw_valid && i_aw_ready;
  assign w_handshake = o_w_valid && i_w_ready;
  assign r_done = i_r_valid && o_r_ready && i_r.last && reads_r != '0;
  assign b_done = i_b_valid && o_b_ready && writes_r != '0;

  always_comb begin
    w_burst_nxt = w_burst_r;
    w_count_nxt = w_count_r;
    if (w_handshake && o_w.last) begin
      for (int i = 0; i < MAX_OUTSTANDING - 1; i++) w_burst_nxt[i] = w_burst_r[i+1];
      w_count_nxt = w_count_r - 1'b1;
    end
    if (aw_handshake && has_write_data(aw_r.opcode)) begin
      w_burst_nxt[w_count_nxt] = 3'(aw_r.len) + 3'd1;
      w_count_nxt              = w_count_nxt + 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_r       <= '0;
      aw_valid_r <= 1'b0;
      aw_r       <= '0;
      reads_r    <= '0;
      writes_r   <= '0;
      w_burst_r  <= '0;
      w_count_r  <= '0;
      w_beat_r   <= '0;
      r_wait_r   <= '0;
      b_wait_r   <= '0;
      w_wait_r   <= '0;
      issued_r   <= '0;
    end else begin
      if (issue_read) begin
        ar_valid_r <= 1'b1;
        ar_r       <= read_request;
      end else if (ar_handshake) begin
        ar_valid_r <= 1'b0;
      end
      if (issue_write) begin
        aw_valid_r <= 1'b1;
        aw_r       <= write_request;
      end else if (aw_handshake) begin
        aw_valid_r <= 1'b0;
      end

      reads_r   <= reads_r + COUNT_WIDTH'(issue_read) - COUNT_WIDTH'(r_done);
      writes_r  <= writes_r + COUNT_WIDTH'(issue_write) - COUNT_WIDTH'(b_done);
      w_burst_r <= w_burst_nxt;
      w_count_r <= w_count_nxt;
      if (w_handshake) w_beat_r <= o_w.last ? 2'd0 : w_beat_r + 2'd1;

      r_wait_r <= (i_r_valid && !o_r_ready) ? r_wait_r + 1'b1 : '0;
      b_wait_r <= (i_b_valid && !o_b_ready) ? b_wait_r + 1'b1 : '0;
      w_wait_r <= (w_count_r != '0 && !o_w_valid) ? w_wait_r + 1'b1 : '0;
      if (issue_read || issue_write) issued_r <= issued_r + 1'b1;
    end
  end

endmodule
