// ============================================================================
// sal_formal_cluster.sv : abstract cluster cache for the proofs
// ============================================================================

module sal_formal_cluster
  import sal_pkg::*;
  import sal_formal_pkg::*;
#(
    parameter int                                        NUM_LINES        = 4,
    parameter logic [NUM_LINES-1:0][LINE_ADDR_WIDTH-1:0] LINES            = '0,
    parameter int                                        SNOOPS_IN_FLIGHT = 2,
    parameter int                                        MAX_WAIT         = 2,
    parameter logic [         15:0]                      READ_OPS         = 16'h07FF,
    parameter logic [          7:0]                      WRITE_OPS        = 8'h7F,
    parameter int                                        MAX_REQUESTS     = 0,
    parameter bit                                        FREE_IDS         = 1'b1
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input cluster_choice_t i_choice,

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
    input  sal_b_t  i_b,
    input  logic    i_ac_valid,
    output logic    o_ac_ready,
    input  sal_ac_t i_ac,
    output logic    o_cr_valid,
    input  logic    i_cr_ready,
    output sal_cr_t o_cr,
    output logic    o_cd_valid,
    input  logic    i_cd_ready,
    output sal_cd_t o_cd,
    output logic    o_rack,
    output logic    o_wack,

    output cache_state_e [NUM_LINES-1:0] o_state
);

  localparam int INDEX_WIDTH = LINE_INDEX_WIDTH;
  localparam int WAIT_WIDTH = MAX_WAIT > 0 ? $clog2(MAX_WAIT + 1) : 1;
  localparam int SNOOP_DEPTH = SNOOPS_IN_FLIGHT;
  localparam int SNOOP_WIDTH = $clog2(SNOOP_DEPTH + 1);
  localparam int ISSUE_WIDTH = $clog2(MAX_REQUESTS + 2);

  typedef logic [INDEX_WIDTH-1:0] index_t;

  typedef struct packed {
    logic          known;
    index_t        line;
    sal_snoop_op_e snoop;
  } snoop_entry_t;

  // ==========================================================================
  // Line records
  // ==========================================================================

  cache_state_e [  NUM_LINES-1:0]                state_r;
  cache_state_e [  NUM_LINES-1:0]                state_nxt;
  logic         [  NUM_LINES-1:0]                busy_r;
  logic         [  NUM_LINES-1:0]                busy_nxt;
  logic         [  NUM_LINES-1:0]                accepted_r;
  logic         [  NUM_LINES-1:0]                accepted_nxt;
  logic         [  NUM_LINES-1:0]                responded_r;
  logic         [  NUM_LINES-1:0]                responded_nxt;
  logic         [  NUM_LINES-1:0]                is_write_r;
  logic         [  NUM_LINES-1:0]                is_write_nxt;
  logic         [  NUM_LINES-1:0]                id_r;
  logic         [  NUM_LINES-1:0]                id_nxt;
  sal_opcode_e  [  NUM_LINES-1:0]                opcode_r;
  sal_opcode_e  [  NUM_LINES-1:0]                opcode_nxt;

  // older_r[j][k] is set when the request on line j was issued before the one on k
  logic         [  NUM_LINES-1:0][NUM_LINES-1:0] older_r;
  logic         [  NUM_LINES-1:0][NUM_LINES-1:0] older_nxt;

  // ==========================================================================
  // Channel state
  // ==========================================================================

  logic                                          ar_valid_r;
  logic                                          ar_valid_nxt;
  sal_ar_t                                       ar_r;
  sal_ar_t                                       ar_nxt;
  logic                                          aw_valid_r;
  logic                                          aw_valid_nxt;
  sal_aw_t                                       aw_r;
  sal_aw_t                                       aw_nxt;

  // W beats owed, one burst per accepted AW
  logic         [  NUM_LINES-1:0][          2:0] w_burst_r;
  logic         [  NUM_LINES-1:0][          2:0] w_burst_nxt;
  logic         [  INDEX_WIDTH:0]                w_count_r;
  logic         [  INDEX_WIDTH:0]                w_count_nxt;
  logic         [            1:0]                w_beat_r;
  logic         [            1:0]                w_beat_nxt;

  logic         [            2:0]                r_beats_r;
  logic         [            2:0]                r_beats_nxt;

  // Acknowledges owed, in handshake order
  index_t       [  NUM_LINES-1:0]                rack_line_r;
  index_t       [  NUM_LINES-1:0]                rack_line_nxt;
  logic         [  INDEX_WIDTH:0]                rack_count_r;
  logic         [  INDEX_WIDTH:0]                rack_count_nxt;
  index_t       [  NUM_LINES-1:0]                wack_line_r;
  index_t       [  NUM_LINES-1:0]                wack_line_nxt;
  logic         [  INDEX_WIDTH:0]                wack_count_r;
  logic         [  INDEX_WIDTH:0]                wack_count_nxt;

  // Snoops accepted and not yet answered
  snoop_entry_t [SNOOP_DEPTH-1:0]                snoop_r;
  snoop_entry_t [SNOOP_DEPTH-1:0]                snoop_nxt;
  logic         [SNOOP_WIDTH-1:0]                snoop_count_r;
  logic         [SNOOP_WIDTH-1:0]                snoop_count_nxt;
  logic                                          cr_valid_r;
  logic                                          cr_valid_nxt;
  sal_cr_t                                       cr_r;
  sal_cr_t                                       cr_nxt;
  cache_state_e                                  cr_state_r;
  cache_state_e                                  cr_state_nxt;
  logic         [SNOOP_WIDTH-1:0]                cd_bursts_r;
  logic         [SNOOP_WIDTH-1:0]                cd_bursts_nxt;
  logic         [            1:0]                cd_beat_r;
  logic         [            1:0]                cd_beat_nxt;

  // Requests issued, for the request budget
  logic         [ISSUE_WIDTH-1:0]                issued_r;
  logic                                          budget_left;

  // Bounded waits
  logic         [ WAIT_WIDTH-1:0]                r_wait_r;
  logic         [ WAIT_WIDTH-1:0]                b_wait_r;
  logic         [ WAIT_WIDTH-1:0]                rack_wait_r;
  logic         [ WAIT_WIDTH-1:0]                wack_wait_r;
  logic         [ WAIT_WIDTH-1:0]                answer_wait_r;
  logic         [ WAIT_WIDTH-1:0]                cd_wait_r;
  logic         [ WAIT_WIDTH-1:0]                w_wait_r;

  // ==========================================================================
  // Handshakes and forced events
  // ==========================================================================

  logic                                          ar_handshake;
  logic                                          aw_handshake;
  logic                                          w_handshake;
  logic                                          r_handshake;
  logic                                          b_handshake;
  logic                                          ac_handshake;
  logic                                          cr_handshake;
  logic                                          cd_handshake;
  logic                                          rack_fire;
  logic                                          wack_fire;
  logic                                          answer_fire;

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;
  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;

  assign o_r_ready = !i_choice.r_stall || r_wait_r >= WAIT_WIDTH'(MAX_WAIT);
  assign o_b_ready = !i_choice.b_stall || b_wait_r >= WAIT_WIDTH'(MAX_WAIT);
  assign o_ac_ready = snoop_count_r < SNOOP_WIDTH'(SNOOP_DEPTH);

  assign o_w_valid = w_count_r != '0 && (!i_choice.w_stall || w_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_w.data = '0;
  assign o_w.strb = '1;
  assign o_w.last = {1'b0, w_beat_r} == w_burst_r[0] - 3'd1;

  assign o_cr_valid = cr_valid_r;
  assign o_cr = cr_r;

  assign o_cd_valid = cd_bursts_r != '0 && (!i_choice.cd_stall || cd_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_cd.data = '0;
  assign o_cd.last = cd_beat_r == 2'd3;

  assign rack_fire = rack_count_r != '0 && (i_choice.rack || rack_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign wack_fire = wack_count_r != '0 && (i_choice.wack || wack_wait_r >= WAIT_WIDTH'(MAX_WAIT));
  assign o_rack = rack_fire;
  assign o_wack = wack_fire;

  assign ar_handshake = o_ar_valid && i_ar_ready;
  assign aw_handshake = o_aw_valid && i_aw_ready;
  assign w_handshake = o_w_valid && i_w_ready;
  assign r_handshake = i_r_valid && o_r_ready;
  assign b_handshake = i_b_valid && o_b_ready;
  assign ac_handshake = i_ac_valid && o_ac_ready;
  assign cr_handshake = o_cr_valid && i_cr_ready;
  assign cd_handshake = o_cd_valid && i_cd_ready;

  assign answer_fire  = !cr_valid_r && snoop_count_r != '0 &&
                        (i_choice.answer || answer_wait_r >= WAIT_WIDTH'(MAX_WAIT));

  assign o_state = state_r;

  // ==========================================================================
  // Response matching
  // ==========================================================================

  // A response belongs to the oldest accepted request with its channel and ID
  function automatic logic [NUM_LINES-1:0] oldest_match(logic [NUM_LINES-1:0] candidates,
                                                        logic [NUM_LINES-1:0][NUM_LINES-1:0] older);
    logic [NUM_LINES-1:0] match;
    for (int k = 0; k < NUM_LINES; k++) begin
      match[k] = candidates[k];
      for (int j = 0; j < NUM_LINES; j++) begin
        if (candidates[j] && older[j][k]) match[k] = 1'b0;
      end
    end
    return match;
  endfunction

  logic [NUM_LINES-1:0] r_candidates;
  logic [NUM_LINES-1:0] b_candidates;
  logic [NUM_LINES-1:0] r_match;
  logic [NUM_LINES-1:0] b_match;

  always_comb begin
    for (int k = 0; k < NUM_LINES; k++) begin
      r_candidates[k] = accepted_r[k] && !responded_r[k] && !is_write_r[k] && id_r[k] == i_r.id[0];
      b_candidates[k] = accepted_r[k] && !responded_r[k] && is_write_r[k] && id_r[k] == i_b.id[0];
    end
    r_match = oldest_match(r_candidates, older_r);
    b_match = oldest_match(b_candidates, older_r);
  end

  // ==========================================================================
  // Request choice
  // ==========================================================================

  sal_opcode_e read_opcode;
  sal_opcode_e write_opcode;
  logic        read_legal;
  logic        write_legal;
  logic        read_issue;
  logic        write_issue;
  sal_ar_t     read_request;
  sal_aw_t     write_request;

  assign budget_left = MAX_REQUESTS == 0 || 32'(issued_r) < MAX_REQUESTS;

  always_comb begin
    read_opcode = sal_opcode_e'({1'b0, i_choice.read_op});
    write_opcode = sal_opcode_e'({2'b10, i_choice.write_op});
    read_legal    = budget_left && READ_OPS[i_choice.read_op] && 32'(i_choice.read_line) < NUM_LINES &&
                    !busy_r[i_choice.read_line] &&
                    cluster_may_issue(state_r[i_choice.read_line], read_opcode);
    write_legal   = budget_left && WRITE_OPS[i_choice.write_op] && 32'(i_choice.write_line) < NUM_LINES &&
                    !busy_r[i_choice.write_line] &&
                    cluster_may_issue(state_r[i_choice.write_line], write_opcode);
    // One request per cycle keeps the budget and the age order simple
    read_issue = !ar_valid_r && i_choice.issue_read && read_legal;
    write_issue = !aw_valid_r && i_choice.issue_write && write_legal && !read_issue;
    read_request = make_request(
      read_opcode,
      LINES[i_choice.read_line],
      FREE_IDS && i_choice.read_id,
      i_choice.read_beat,
      i_choice.read_len
    );
    write_request = make_request(
      write_opcode,
      LINES[i_choice.write_line],
      FREE_IDS && i_choice.write_id,
      i_choice.write_beat,
      i_choice.write_len
    );
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  logic          snoop_known;
  index_t        snoop_line;
  index_t        head_line;
  logic          keep_copy;
  snoop_answer_t answer;

  always_comb begin
    snoop_known = 1'b0;
    snoop_line  = '0;
    for (int k = 0; k < NUM_LINES; k++) begin
      if (i_ac.addr[ADDR_WIDTH-1:LINE_OFFSET_WIDTH] == LINES[k]) begin
        snoop_known = 1'b1;
        snoop_line  = index_t'(k);
      end
    end

    head_line = snoop_r[0].line;
    keep_copy = busy_r[head_line] && !is_write_r[head_line] && !responded_r[head_line] &&
                opcode_r[head_line] == OP_CLEAN_UNIQUE;
    answer = answer_snoop(
      snoop_r[0].known ? state_r[head_line] : CS_I,
      snoop_r[0].snoop,
      keep_copy,
      i_choice.answer_pick
    );
  end

  always_comb begin
    state_nxt       = state_r;
    busy_nxt        = busy_r;
    accepted_nxt    = accepted_r;
    responded_nxt   = responded_r;
    is_write_nxt    = is_write_r;
    id_nxt          = id_r;
    opcode_nxt      = opcode_r;
    older_nxt       = older_r;
    ar_valid_nxt    = ar_valid_r;
    ar_nxt          = ar_r;
    aw_valid_nxt    = aw_valid_r;
    aw_nxt          = aw_r;
    w_burst_nxt     = w_burst_r;
    w_count_nxt     = w_count_r;
    w_beat_nxt      = w_beat_r;
    r_beats_nxt     = r_beats_r;
    rack_line_nxt   = rack_line_r;
    rack_count_nxt  = rack_count_r;
    wack_line_nxt   = wack_line_r;
    wack_count_nxt  = wack_count_r;
    snoop_nxt       = snoop_r;
    snoop_count_nxt = snoop_count_r;
    cr_valid_nxt    = cr_valid_r;
    cr_nxt          = cr_r;
    cr_state_nxt    = cr_state_r;
    cd_bursts_nxt   = cd_bursts_r;
    cd_beat_nxt     = cd_beat_r;

    // Silent store or drop
    if (i_choice.silent && 32'(i_choice.silent_line) < NUM_LINES &&
        !busy_r[i_choice.silent_line] &&
        !(cr_valid_r && snoop_r[0].known && head_line == i_choice.silent_line)) begin
      if (state_r[i_choice.silent_line] == CS_UC) state_nxt[i_choice.silent_line] = CS_UD;
      else if (state_r[i_choice.silent_line] == CS_SC) state_nxt[i_choice.silent_line] = CS_I;
    end

    // Issue
    if (read_issue) begin
      ar_valid_nxt                     = 1'b1;
      ar_nxt                           = read_request;
      busy_nxt[i_choice.read_line]     = 1'b1;
      is_write_nxt[i_choice.read_line] = 1'b0;
      id_nxt[i_choice.read_line]       = read_request.id[0];
      opcode_nxt[i_choice.read_line]   = read_opcode;
      for (int j = 0; j < NUM_LINES; j++) begin
        older_nxt[j][i_choice.read_line] = busy_r[j];
        older_nxt[i_choice.read_line][j] = 1'b0;
      end
    end
    if (write_issue) begin
      aw_valid_nxt                      = 1'b1;
      aw_nxt                            = write_request;
      busy_nxt[i_choice.write_line]     = 1'b1;
      is_write_nxt[i_choice.write_line] = 1'b1;
      id_nxt[i_choice.write_line]       = write_request.id[0];
      opcode_nxt[i_choice.write_line]   = write_opcode;
      for (int j = 0; j < NUM_LINES; j++) begin
        older_nxt[j][i_choice.write_line] = busy_r[j];
        older_nxt[i_choice.write_line][j] = 1'b0;
      end
    end

    // Address handshakes
    if (ar_handshake) begin
      ar_valid_nxt = 1'b0;
      for (int k = 0; k < NUM_LINES; k++) begin
        if (busy_r[k] && !is_write_r[k] && !accepted_r[k]) accepted_nxt[k] = 1'b1;
      end
    end
    if (aw_handshake) begin
      aw_valid_nxt = 1'b0;
      for (int k = 0; k < NUM_LINES; k++) begin
        if (busy_r[k] && is_write_r[k] && !accepted_r[k]) accepted_nxt[k] = 1'b1;
      end
    end

    // W beats
    if (w_handshake) begin
      w_beat_nxt = w_beat_r + 2'd1;
      if (o_w.last) begin
        w_beat_nxt = '0;
        for (int i = 0; i < NUM_LINES - 1; i++) w_burst_nxt[i] = w_burst_r[i+1];
        w_count_nxt = w_count_r - 1'b1;
      end
    end
    if (aw_handshake && has_write_data(aw_r.opcode)) begin
      w_burst_nxt[w_count_nxt] = 3'(aw_r.len) + 3'd1;
      w_count_nxt              = w_count_nxt + 1'b1;
    end

    // Snoop answer
    if (cr_handshake) begin
      if (snoop_r[0].known) state_nxt[head_line] = cr_state_r;
      if (cr_r.resp.data_transfer) cd_bursts_nxt = cd_bursts_nxt + 1'b1;
      cr_valid_nxt = 1'b0;
      for (int i = 0; i < SNOOP_DEPTH - 1; i++) snoop_nxt[i] = snoop_r[i+1];
      snoop_count_nxt = snoop_count_nxt - 1'b1;
    end
    if (answer_fire) begin
      cr_valid_nxt = 1'b1;
      cr_nxt.resp  = answer.resp;
      cr_state_nxt = answer.next;
    end
    if (ac_handshake) begin
      snoop_nxt[snoop_count_nxt].known = snoop_known;
      snoop_nxt[snoop_count_nxt].line  = snoop_line;
      snoop_nxt[snoop_count_nxt].snoop = i_ac.snoop;
      snoop_count_nxt                  = snoop_count_nxt + 1'b1;
    end

    // Snoop data
    if (cd_handshake) begin
      cd_beat_nxt = cd_beat_r + 2'd1;
      if (o_cd.last) cd_bursts_nxt = cd_bursts_nxt - 1'b1;
    end

    // Read responses
    if (r_handshake) begin
      r_beats_nxt = r_beats_r + 3'd1;
      if (i_r.last) begin
        r_beats_nxt = '0;
        for (int k = 0; k < NUM_LINES; k++) begin
          if (r_match[k]) begin
            state_nxt[k] = read_grant(state_r[k], opcode_r[k], i_r.resp, r_beats_r != '0);
            responded_nxt[k] = 1'b1;
            rack_line_nxt[rack_count_r] = index_t'(k);
          end
        end
        if (r_match != '0) rack_count_nxt = rack_count_r + 1'b1;
      end
    end

    // Write responses
    if (b_handshake) begin
      for (int k = 0; k < NUM_LINES; k++) begin
        if (b_match[k]) begin
          state_nxt[k]                = write_grant(state_r[k], opcode_r[k]);
          responded_nxt[k]            = 1'b1;
          wack_line_nxt[wack_count_r] = index_t'(k);
        end
      end
      if (b_match != '0) wack_count_nxt = wack_count_r + 1'b1;
    end

    // Acknowledges release the line
    if (rack_fire) begin
      busy_nxt[rack_line_r[0]]      = 1'b0;
      accepted_nxt[rack_line_r[0]]  = 1'b0;
      responded_nxt[rack_line_r[0]] = 1'b0;
      for (int i = 0; i < NUM_LINES - 1; i++) rack_line_nxt[i] = rack_line_nxt[i+1];
      rack_count_nxt = rack_count_nxt - 1'b1;
    end
    if (wack_fire) begin
      busy_nxt[wack_line_r[0]]      = 1'b0;
      accepted_nxt[wack_line_r[0]]  = 1'b0;
      responded_nxt[wack_line_r[0]] = 1'b0;
      for (int i = 0; i < NUM_LINES - 1; i++) wack_line_nxt[i] = wack_line_nxt[i+1];
      wack_count_nxt = wack_count_nxt - 1'b1;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  function automatic logic [WAIT_WIDTH-1:0] next_wait(logic [WAIT_WIDTH-1:0] count, logic waiting);
    return waiting ? count + 1'b1 : '0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= {NUM_LINES{CS_I}};
      busy_r        <= '0;
      accepted_r    <= '0;
      responded_r   <= '0;
      is_write_r    <= '0;
      id_r          <= '0;
      opcode_r      <= {NUM_LINES{OP_READ_NO_SNOOP}};
      older_r       <= '0;
      ar_valid_r    <= 1'b0;
      ar_r          <= '0;
      aw_valid_r    <= 1'b0;
      aw_r          <= '0;
      w_burst_r     <= '0;
      w_count_r     <= '0;
      w_beat_r      <= '0;
      r_beats_r     <= '0;
      rack_line_r   <= '0;
      rack_count_r  <= '0;
      wack_line_r   <= '0;
      wack_count_r  <= '0;
      snoop_r       <= '0;
      snoop_count_r <= '0;
      cr_valid_r    <= 1'b0;
      cr_r          <= '0;
      cr_state_r    <= CS_I;
      cd_bursts_r   <= '0;
      cd_beat_r     <= '0;
      r_wait_r      <= '0;
      b_wait_r      <= '0;
      rack_wait_r   <= '0;
      wack_wait_r   <= '0;
      answer_wait_r <= '0;
      cd_wait_r     <= '0;
      w_wait_r      <= '0;
      issued_r      <= '0;
    end else begin
      state_r <= state_nxt;
      busy_r <= busy_nxt;
      accepted_r <= accepted_nxt;
      responded_r <= responded_nxt;
      is_write_r <= is_write_nxt;
      id_r <= id_nxt;
      opcode_r <= opcode_nxt;
      older_r <= older_nxt;
      ar_valid_r <= ar_valid_nxt;
      ar_r <= ar_nxt;
      aw_valid_r <= aw_valid_nxt;
      aw_r <= aw_nxt;
      w_burst_r <= w_burst_nxt;
      w_count_r <= w_count_nxt;
      w_beat_r <= w_beat_nxt;
      r_beats_r <= r_beats_nxt;
      rack_line_r <= rack_line_nxt;
      rack_count_r <= rack_count_nxt;
      wack_line_r <= wack_line_nxt;
      wack_count_r <= wack_count_nxt;
      snoop_r <= snoop_nxt;
      snoop_count_r <= snoop_count_nxt;
      cr_valid_r <= cr_valid_nxt;
      cr_r <= cr_nxt;
      cr_state_r <= cr_state_nxt;
      cd_bursts_r <= cd_bursts_nxt;
      cd_beat_r <= cd_beat_nxt;
      r_wait_r <= next_wait(r_wait_r, i_r_valid && !o_r_ready);
      b_wait_r <= next_wait(b_wait_r, i_b_valid && !o_b_ready);
      rack_wait_r <= next_wait(rack_wait_r, rack_count_r != '0 && !rack_fire);
      wack_wait_r <= next_wait(wack_wait_r, wack_count_r != '0 && !wack_fire);
      answer_wait_r <= next_wait(answer_wait_r, snoop_count_r != '0 && !cr_valid_r && !answer_fire);
      cd_wait_r <= next_wait(cd_wait_r, cd_bursts_r != '0 && !o_cd_valid);
      w_wait_r <= next_wait(w_wait_r, w_count_r != '0 && !o_w_valid);
      if (read_issue || write_issue) issued_r <= issued_r + 1'b1;
    end
  end

endmodule
