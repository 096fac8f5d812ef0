// ============================================================================
// sal_formal_memory.sv : bounded-latency AXI4 memory port for the proofs
// ============================================================================

module sal_formal_memory
  import sal_pkg::*;
  import sal_formal_pkg::*;
#(
    parameter int READ_DEPTH  = 2,
    parameter int WRITE_DEPTH = 2,
    parameter int MAX_WAIT    = 2
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input memory_choice_t i_choice,

    input  logic        i_ar_valid,
    output logic        o_ar_ready,
    input  sal_mem_ar_t i_ar,
    output logic        o_r_valid,
    input  logic        i_r_ready,
    output sal_mem_r_t  o_r,
    input  logic        i_aw_valid,
    output logic        o_aw_ready,
    input  sal_mem_aw_t i_aw,
    input  logic        i_w_valid,
    output logic        o_w_ready,
    input  sal_mem_w_t  i_w,
    output logic        o_b_valid,
    input  logic        i_b_ready,
    output sal_mem_b_t  o_b
);

  localparam int READ_WIDTH = $clog2(READ_DEPTH + 1);
  localparam int WRITE_WIDTH = $clog2(WRITE_DEPTH + 1);
  localparam int WAIT_WIDTH = MAX_WAIT > 0 ? $clog2(MAX_WAIT + 1) : 1;

  typedef logic [MEM_ID_WIDTH-1:0] mem_id_t;

  // ==========================================================================
  // State
  // ==========================================================================

  // Reads are answered in order, four beats each
  mem_id_t [ READ_DEPTH-1:0] read_id_r;
  mem_id_t [ READ_DEPTH-1:0] read_id_nxt;
  logic    [ READ_WIDTH-1:0] read_count_r;
  logic    [ READ_WIDTH-1:0] read_count_nxt;
  logic                      streaming_r;
  logic    [            1:0] beat_r;

  // Writes complete in order once their last W beat is in
  mem_id_t [WRITE_DEPTH-1:0] write_id_r;
  mem_id_t [WRITE_DEPTH-1:0] write_id_nxt;
  logic    [WRITE_WIDTH-1:0] write_count_r;
  logic    [WRITE_WIDTH-1:0] write_count_nxt;
  logic    [  WRITE_WIDTH:0] bursts_r;
  logic                      b_valid_r;

  logic    [ WAIT_WIDTH-1:0] ar_wait_r;
  logic    [ WAIT_WIDTH-1:0] start_wait_r;
  logic    [ WAIT_WIDTH-1:0] r_wait_r;
  logic    [ WAIT_WIDTH-1:0] aw_wait_r;
  logic    [ WAIT_WIDTH-1:0] w_wait_r;
  logic    [ WAIT_WIDTH-1:0] done_wait_r;

  logic                      ar_handshake;
  logic                      r_handshake;
  logic                      aw_handshake;
  logic                      w_handshake;
  logic                      b_handshake;
  logic                      read_start;
  logic                      write_done;

  // ==========================================================================
  // Channels
  // ==========================================================================

  assign o_ar_ready = read_count_r < READ_WIDTH'(READ_DEPTH) &&
                      (!i_choice.ar_stall || ar_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_aw_ready = write_count_r < WRITE_WIDTH'(WRITE_DEPTH) &&
                      (!i_choice.aw_stall || aw_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_w_ready = !i_choice.w_stall || w_wait_r >= WAIT_WIDTH'(MAX_WAIT);

  assign o_r_valid = streaming_r && (!i_choice.r_stall || r_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_r.id = read_id_r[0];
  assign o_r.data = '0;
  assign o_r.resp = RESP_OKAY;
  assign o_r.last = beat_r == 2'd3;

  assign o_b_valid = b_valid_r;
  assign o_b.id = write_id_r[0];
  assign o_b.resp = RESP_OKAY;

  assign ar_handshake = i_ar_valid && o_ar_ready;
  assign r_handshake = o_r_valid && i_r_ready;
  assign aw_handshake = i_aw_valid && o_aw_ready;
  assign w_handshake = i_w_valid && o_w_ready;
  assign b_handshake = o_b_valid && i_b_ready;

  assign read_start = !streaming_r && read_count_r != '0 &&
                      (i_choice.read_start || start_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign write_done = !b_valid_r && write_count_r != '0 && bursts_r != '0 &&
                      (i_choice.write_done || done_wait_r >= WAIT_WIDTH'(MAX_WAIT));

  always_comb begin
    read_id_nxt    = read_id_r;
    read_count_nxt = read_count_r;
    if (r_handshake && o_r.last) begin
      for (int i = 0; i < READ_DEPTH - 1; i++) read_id_nxt[i] = read_id_r[i+1];
      read_count_nxt = read_count_r - 1'b1;
    end
    if (ar_handshake) begin
      read_id_nxt[read_count_nxt] = i_ar.id;
      read_count_nxt              = read_count_nxt + 1'b1;
    end

    write_id_nxt    = write_id_r;
    write_count_nxt = write_count_r;
    if (b_handshake) begin
      for (int i = 0; i < WRITE_DEPTH - 1; i++) write_id_nxt[i] = write_id_r[i+1];
      write_count_nxt = write_count_r - 1'b1;
    end
    if (aw_handshake) begin
      write_id_nxt[write_count_nxt] = i_aw.id;
      write_count_nxt               = write_count_nxt + 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_id_r     <= '0;
      read_count_r  <= '0;
      streaming_r   <= 1'b0;
      beat_r        <= '0;
      write_id_r    <= '0;
      write_count_r <= '0;
      bursts_r      <= '0;
      b_valid_r     <= 1'b0;
      ar_wait_r     <= '0;
      start_wait_r  <= '0;
      r_wait_r      <= '0;
      aw_wait_r     <= '0;
      w_wait_r      <= '0;
      done_wait_r   <= '0;
    end else begin
      read_id_r     <= read_id_nxt;
      read_count_r  <= read_count_nxt;
      write_id_r    <= write_id_nxt;
      write_count_r <= write_count_nxt;

      if (read_start) streaming_r <= 1'b1;
      else if (r_handshake && o_r.last) streaming_r <= 1'b0;
      if (r_handshake) beat_r <= beat_r + 2'd1;

      if (write_done) b_valid_r <= 1'b1;
      else if (b_handshake) b_valid_r <= 1'b0;
      bursts_r <= bursts_r + (WRITE_WIDTH + 1)'(w_handshake && i_w.last) -
                  (WRITE_WIDTH + 1)'(write_done);

      ar_wait_r    <= (i_ar_valid && !o_ar_ready && read_count_r < READ_WIDTH'(READ_DEPTH)) ? ar_wait_r + 1'b1 : '0;
      start_wait_r <= (!streaming_r && read_count_r != '0 && !read_start) ? start_wait_r + 1'b1 : '0;
      r_wait_r <= (streaming_r && !o_r_valid) ? r_wait_r + 1'b1 : '0;
      aw_wait_r    <= (i_aw_valid && !o_aw_ready && write_count_r < WRITE_WIDTH'(WRITE_DEPTH)) ? aw_wait_r + 1'b1 : '0;
      w_wait_r <= (i_w_valid && !o_w_ready) ? w_wait_r + 1'b1 : '0;
      done_wait_r  <= (write_done || b_valid_r || write_count_r == '0 || bursts_r == '0) ?
                      '0 : done_wait_r + 1'b1;
    end
  end

endmodule
