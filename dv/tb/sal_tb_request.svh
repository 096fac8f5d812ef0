// ============================================================================
// sal_tb_request.svh : requester transaction and its reference records
// ============================================================================

// ============================================================================
// Reference records
// ============================================================================

// Every value a line took while a relaxed read was outstanding
class sal_tb_read_window;
  line_t      line;
  line_data_t versions[$];
endclass

// Write data that must reach memory before the write is complete
class sal_tb_write_record;
  int          port;
  int unsigned serial;
  line_t       line;
  line_data_t  data;
  line_mask_t  strobe;
  bit          committed;
  longint      commit_edge = -1;
endclass

// ============================================================================
// Transaction
// ============================================================================

class sal_tb_request;
  static int unsigned       next_serial;

  int unsigned              serial;
  int                       port;
  sal_opcode_e              opcode;
  sal_domain_e              domain;
  bit                       is_write;
  line_t                    line;
  int                       first_beat;
  int                       last_beat;
  bit                 [7:0] id;
  line_data_t               write_data;
  line_mask_t               write_strobe;

  // Progress, in clock edges
  longint                   addr_valid_edge     = -1;
  longint                   issue_edge          = -1;
  longint                   first_r_valid_edge  = -1;
  longint                   first_b_valid_edge  = -1;
  longint                   first_response_edge = -1;
  longint                   done_edge           = -1;
  longint                   ack_edge            = -1;
  longint                   ack_due_edge        = -1;

  // Own requests of the port that can hold this one, counted at its first
  // VALID: earlier ones to its line, and the chain of the one in the address
  // register ahead of it (rule R6 of the interface specification)
  int                       line_ahead;
  int                       hold_rank;
  bit                       issued;
  bit                       w_sent;
  bit                       done;
  bit                       acked;

  // Response
  int                       beats_received;
  line_data_t               read_data;
  sal_read_resp_t           read_resp;
  sal_resp_e                write_resp;

  // Reference bookkeeping
  cache_state_e             state_at_issue;
  cache_state_e             granted_state;
  sal_tb_read_window        window;
  sal_tb_write_record       record;
  bit                       error_expected;
  bit                       rejected;
  bit                       response_free;
  sal_tb_request            follows;
  logic               [1:0] burst               = BURST_INCR;
  logic               [2:0] size                = SIZE_16B;
  bit                       w_early;

  // Error cases: address length, W timing and the last R beat
  int                       length              = -1;
  int                       w_delay;
  bit                       aw_after_w;
  longint                   submit_edge         = -1;
  longint                   w_done_edge         = -1;
  sal_resp_e                last_beat_resp;

  function new(int port, sal_opcode_e opcode, line_t line, int first_beat = 0,
               int last_beat = BEATS_PER_LINE - 1);
    this.serial       = next_serial++;
    this.port         = port;
    this.opcode       = opcode;
    this.domain       = default_domain(opcode);
    this.is_write     = opcode inside {[OP_WRITE_NO_SNOOP : OP_EVICT]};
    this.line         = line;
    this.first_beat   = first_beat;
    this.last_beat    = last_beat;
    this.write_strobe = '0;
    if (is_dataless_op(opcode) || is_mbd_op(opcode)) begin
      this.first_beat = 0;
      this.last_beat  = 0;
    end
  endfunction

  function bit is_barrier();
    return opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC};
  endfunction

  function int beat_count();
    return last_beat - first_beat + 1;
  endfunction

  // Beats named by AxLEN, which a refused request may set past the line
  function int address_beats();
    if (length > 0) return length;
    return beat_count();
  endfunction

  // Beats that carry data on R
  function int read_beats();
    if (rejected) return address_beats();
    if (is_dataless_op(opcode) || is_mbd_op(opcode)) return 1;
    return beat_count();
  endfunction

  // An AW opcode that is unknown on the write channel still carries len + 1 beats
  function int write_beats();
    if (!is_write || opcode inside {OP_EVICT, OP_BARRIER_MEMORY, OP_BARRIER_SYNC}) return 0;
    if (opcode == OP_WRITE_LINE_UNIQUE) return BEATS_PER_LINE;
    if (has_write_data(opcode) || !is_write_channel_op(opcode)) return address_beats();
    return 0;
  endfunction

  function bit has_w_data();
    return write_beats() != 0;
  endfunction

  function string describe();
    string where = port_name(port);
    return $sformatf(
        "%s #%0d %s line 0x%0h beats %0d..%0d id 0x%0h",
        where,
        serial,
        opcode.name(),
        line,
        first_beat,
        last_beat,
        id
    );
  endfunction
endclass
