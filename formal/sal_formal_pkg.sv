// ============================================================================
// sal_formal_pkg.sv : types and helpers of the proof environment
// ============================================================================

package sal_formal_pkg;

  import sal_pkg::*;

  // ==========================================================================
  // Proof environment limits
  // ==========================================================================

  // The environment names at most four lines and uses IDs 0 and 1
  localparam int LINE_INDEX_WIDTH = 2;

  // Choice scripts of sal_formal_top
  localparam int SCRIPT_NONE = 0;
  localparam int SCRIPT_DR7 = 1;
  localparam int SCRIPT_DR3 = 2;

  // ==========================================================================
  // Cluster cache line states
  // ==========================================================================

  typedef enum logic [2:0] {
    CS_I  = 3'd0,
    CS_UC = 3'd1,
    CS_UD = 3'd2,
    CS_SC = 3'd3,
    CS_SD = 3'd4
  } cache_state_e;

  function automatic logic is_dirty(cache_state_e state);
    return state inside {CS_UD, CS_SD};
  endfunction

  function automatic logic is_unique(cache_state_e state);
    return state inside {CS_UC, CS_UD};
  endfunction

  // ==========================================================================
  // Free choices, new every cycle
  // ==========================================================================

  typedef struct packed {
    logic       issue_read;
    logic [3:0] read_op;
    logic [1:0] read_line;
    logic       read_id;
    logic [1:0] read_beat;
    logic [1:0] read_len;
    logic       issue_write;
    logic [2:0] write_op;
    logic [1:0] write_line;
    logic       write_id;
    logic [1:0] write_beat;
    logic [1:0] write_len;
    logic       silent;
    logic [1:0] silent_line;
    logic       answer;
    logic [2:0] answer_pick;
    logic       rack;
    logic       wack;
    logic       r_stall;
    logic       b_stall;
    logic       w_stall;
    logic       cd_stall;
  } cluster_choice_t;

  typedef struct packed {
    logic       issue_read;
    logic [2:0] read_op;
    logic [1:0] read_line;
    logic       read_id;
    logic [1:0] read_beat;
    logic [1:0] read_len;
    logic       issue_write;
    logic [1:0] write_op;
    logic [1:0] write_line;
    logic       write_id;
    logic [1:0] write_beat;
    logic [1:0] write_len;
    logic       r_stall;
    logic       b_stall;
    logic       w_stall;
  } io_choice_t;

  typedef struct packed {
    logic ar_stall;
    logic read_start;
    logic r_stall;
    logic aw_stall;
    logic w_stall;
    logic write_done;
  } memory_choice_t;

  // ==========================================================================
  // Snoop answers
  // ==========================================================================

  typedef struct packed {
    sal_snoop_resp_t resp;
    cache_state_e    next;
  } snoop_answer_t;

  // Legal answers to one line snoop. Choice bit 0 picks the optional data or
  // PassDirty, bits 2:1 pick the next state among those allowed. A cluster with
  // a CleanUnique outstanding keeps its copy on every snoop that does not
  // invalidate.
  function automatic snoop_answer_t answer_snoop(cache_state_e state, sal_snoop_op_e snoop,
                                                 logic keep_copy, logic [2:0] choice);
    snoop_answer_t answer;
    logic          line_snoop;
    logic          data;
    logic          pass_dirty;
    logic          to_shared;
    logic          to_invalid;
    cache_state_e  next;

    line_snoop = snoop inside {[SNP_READ_ONCE : SNP_MAKE_INVALID]};
    to_shared  = choice[2:1] == 2'd1;
    to_invalid = choice[2:1] == 2'd2 && !keep_copy;
    data       = 1'b0;
    pass_dirty = 1'b0;
    next       = state;

    if (state != CS_I && line_snoop) begin
      unique case (snoop)
        SNP_READ_ONCE: begin
          data = is_dirty(state) || choice[0];
          if (is_dirty(state) && choice[0]) begin
            pass_dirty = 1'b1;
            next       = to_invalid ? CS_I : CS_SC;
          end else if (is_dirty(state)) begin
            next = to_shared ? CS_SD : state;
          end else if (to_shared) begin
            next = CS_SC;
          end else if (to_invalid) begin
            next = CS_I;
          end
        end

        SNP_READ_CLEAN, SNP_READ_NOT_SHARED_DIRTY, SNP_READ_SHARED: begin
          data = is_dirty(state) || choice[0];
          if (is_dirty(state) && choice[0]) begin
            pass_dirty = 1'b1;
            next       = to_invalid ? CS_I : CS_SC;
          end else if (is_dirty(state)) begin
            next = CS_SD;
          end else begin
            next = to_invalid ? CS_I : CS_SC;
          end
        end

        SNP_READ_UNIQUE, SNP_CLEAN_INVALID: begin
          data       = is_dirty(state) || choice[0];
          pass_dirty = is_dirty(state);
          next       = CS_I;
        end

        SNP_CLEAN_SHARED: begin
          data       = is_dirty(state);
          pass_dirty = is_dirty(state);
          if (to_invalid) next = CS_I;
          else if (is_dirty(state)) next = (to_shared || state == CS_SD) ? CS_SC : CS_UC;
          else if (to_shared) next = CS_SC;
        end

        SNP_MAKE_INVALID: next = CS_I;

        default: next = state;
      endcase
    end

    answer.resp.was_unique    = is_unique(state) && line_snoop;
    answer.resp.is_shared     = next != CS_I && line_snoop;
    answer.resp.pass_dirty    = pass_dirty;
    answer.resp.error         = 1'b0;
    answer.resp.data_transfer = data;
    answer.next               = next;
    return answer;
  endfunction

  // ==========================================================================
  // Request legality
  // ==========================================================================

  // Issue states of a cluster request, with the maintenance requests limited
  // to lines the cluster does not hold dirty
  function automatic logic cluster_may_issue(cache_state_e state, sal_opcode_e opcode);
    unique case (opcode)
      OP_READ_NO_SNOOP, OP_READ_ONCE, OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED,
      OP_READ_UNIQUE, OP_WRITE_NO_SNOOP, OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE,
      OP_CLEAN_INVALID, OP_MAKE_INVALID:
      return state == CS_I;
      OP_CLEAN_UNIQUE: return state inside {CS_SC, CS_SD};
      OP_MAKE_UNIQUE: return state inside {CS_I, CS_SC};
      OP_CLEAN_SHARED: return state inside {CS_I, CS_SC, CS_UC};
      OP_WRITE_BACK, OP_WRITE_CLEAN: return is_dirty(state);
      OP_WRITE_EVICT: return state == CS_UC;
      OP_EVICT: return state inside {CS_UC, CS_SC};
      default: return 1'b0;
    endcase
  endfunction

  // Requests that ask for part of a line
  function automatic logic is_partial_op(sal_opcode_e opcode);
    return opcode inside {OP_READ_NO_SNOOP, OP_READ_ONCE, OP_WRITE_NO_SNOOP, OP_WRITE_UNIQUE};
  endfunction

  function automatic sal_domain_e domain_of(sal_opcode_e opcode);
    return is_non_snooping_op(opcode) ? DOMAIN_NON_SHAREABLE : DOMAIN_INNER;
  endfunction

  // ==========================================================================
  // Request payloads
  // ==========================================================================

  // A partial request may start at any beat, and its length is cut at the
  // end of the line
  function automatic sal_addr_chan_t make_request(sal_opcode_e opcode,
                                                  logic [LINE_ADDR_WIDTH-1:0] line, logic id,
                                                  logic [1:0] beat, logic [1:0] len);
    sal_addr_chan_t       request;
    logic           [1:0] first_beat;
    logic           [1:0] last_beat;

    if (is_partial_op(opcode)) begin
      first_beat = beat;
      last_beat  = (beat > 2'd3 - len) ? 2'd3 : beat + len;
    end else if (is_dataless_op(opcode)) begin
      first_beat = 2'd0;
      last_beat  = 2'd0;
    end else begin
      first_beat = 2'd0;
      last_beat  = 2'd3;
    end

    request.id     = REQ_ID_WIDTH'(id);
    request.addr   = {line, first_beat, 4'b0};
    request.len    = 8'(last_beat - first_beat);
    request.size   = SIZE_16B;
    request.burst  = BURST_INCR;
    request.opcode = opcode;
    request.domain = domain_of(opcode);
    return request;
  endfunction

  // ==========================================================================
  // Response states
  // ==========================================================================

  // Line state of a cluster after the last R beat of its request
  function automatic cache_state_e read_grant(cache_state_e state, sal_opcode_e opcode,
                                              sal_read_resp_t resp, logic with_data);
    if (resp.resp != RESP_OKAY) return state;
    unique case (opcode)
      OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED:
      if (resp.is_shared) return resp.pass_dirty ? CS_SD : CS_SC;
      else return resp.pass_dirty ? CS_UD : CS_UC;
      OP_READ_UNIQUE: return resp.pass_dirty ? CS_UD : CS_UC;
      OP_CLEAN_UNIQUE:
      if (with_data) return resp.pass_dirty ? CS_UD : CS_UC;
      else return is_dirty(state) ? CS_UD : CS_UC;
      OP_MAKE_UNIQUE: return CS_UD;
      default: return state;
    endcase
  endfunction

  // Line state of a cluster after the B of its request
  function automatic cache_state_e write_grant(cache_state_e state, sal_opcode_e opcode);
    unique case (opcode)
      OP_WRITE_BACK, OP_WRITE_EVICT, OP_EVICT: return CS_I;
      OP_WRITE_CLEAN: return state == CS_UD ? CS_UC : (state == CS_SD ? CS_SC : state);
      default: return state;
    endcase
  endfunction

endpackage
