// ============================================================================
// sal_tracker_pkg.sv : tracker table internal types and opcode rules
// ============================================================================

package sal_tracker_pkg;
  import sal_pkg::*;

  localparam int NUM_BANKS = 2;

  // ==========================================================================
  // Tracker contents
  // ==========================================================================

  // Request fields, written at allocation and never changed
  typedef struct packed {
    logic [PORT_WIDTH-1:0]      port;
    logic                       is_write;
    logic [REQ_ID_WIDTH-1:0]    id;
    sal_opcode_e                opcode;
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic [BEAT_WIDTH-1:0]      first_beat;
    logic [BEAT_WIDTH-1:0]      last_beat;
    logic [7:0]                 len;
    logic [MAX_CLUSTERS-1:0]    victim_holders;
  } sal_tracker_info_t;

  // What a tracker is doing, as seen by the schedulers and the CAMs
  typedef struct packed {
    logic valid;
    logic victim;
    logic failed;
    logic in_queue;
    logic head;
    logic tail;
    logic id_tail;
    logic started;
    logic response_issued;
    logic response_done;
    logic claim;
    logic writeback;
    logic posted_owed;
  } sal_tracker_view_t;

  // B response with its source, for the WACK order
  typedef struct packed {
    sal_b_t                   b;
    logic                     from_tracker;
    logic [TRACKER_WIDTH-1:0] tracker;
  } sal_tracker_b_t;

  // Memory write planned after collation
  typedef enum logic [1:0] {
    WRITE_NONE   = 2'd0,
    WRITE_POSTED = 2'd1,
    WRITE_WAITED = 2'd2
  } sal_write_kind_e;

  typedef struct packed {
    sal_write_kind_e kind;
    logic            full;
  } sal_write_plan_t;

  // Follow-on work decided from a filter response
  typedef struct packed {
    logic                  as_unique;
    logic                  snoop;
    sal_snoop_op_e         snoop_op;
    logic [BEAT_WIDTH-1:0] snoop_beat;
    logic                  read_now;
  } sal_filter_plan_t;

  // ==========================================================================
  // Opcode rules
  // ==========================================================================

  function automatic logic needs_filter_op(sal_opcode_e opcode);
    return !is_non_snooping_op(opcode) && !is_mbd_op(opcode);
  endfunction

  function automatic logic is_data_read(sal_opcode_e opcode);
    return opcode inside {OP_READ_NO_SNOOP, OP_READ_ONCE, OP_READ_CLEAN,
                          OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED, OP_READ_UNIQUE};
  endfunction

  function automatic logic is_write_unique_op(sal_opcode_e opcode);
    return opcode inside {OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE};
  endfunction

  // A CleanUnique whose requester lost its copy is served as a ReadUnique
  function automatic logic returns_data(sal_opcode_e opcode, logic as_unique);
    return is_data_read(opcode) || as_unique;
  endfunction

  function automatic logic may_pass_dirty(sal_opcode_e opcode, logic as_unique);
    return opcode inside {OP_READ_SHARED, OP_READ_UNIQUE} || as_unique;
  endfunction

  function automatic logic grants_shared(sal_opcode_e opcode);
    return opcode inside {OP_READ_CLEAN, OP_READ_NOT_SHARED_DIRTY, OP_READ_SHARED};
  endfunction

  function automatic sal_snoop_op_e snoop_for(sal_opcode_e opcode, logic as_unique);
    sal_snoop_op_e snoop;
    unique case (opcode)
      OP_READ_ONCE:             snoop = SNP_READ_ONCE;
      OP_READ_CLEAN:            snoop = SNP_READ_CLEAN;
      OP_READ_NOT_SHARED_DIRTY: snoop = SNP_READ_NOT_SHARED_DIRTY;
      OP_READ_SHARED:           snoop = SNP_READ_SHARED;
      OP_READ_UNIQUE:           snoop = SNP_READ_UNIQUE;
      OP_CLEAN_UNIQUE:          snoop = as_unique ? SNP_READ_UNIQUE : SNP_CLEAN_INVALID;
      OP_MAKE_UNIQUE:           snoop = SNP_MAKE_INVALID;
      OP_CLEAN_SHARED:          snoop = SNP_CLEAN_SHARED;
      OP_CLEAN_INVALID:         snoop = SNP_CLEAN_INVALID;
      OP_MAKE_INVALID:          snoop = SNP_MAKE_INVALID;
      OP_WRITE_UNIQUE:          snoop = SNP_CLEAN_INVALID;
      OP_WRITE_LINE_UNIQUE:     snoop = SNP_MAKE_INVALID;
      default:                  snoop = SNP_CLEAN_INVALID;
    endcase
    return snoop;
  endfunction

  function automatic logic clean_unique_lost(sal_opcode_e opcode, logic requester_present);
    return opcode == OP_CLEAN_UNIQUE && !requester_present;
  endfunction

  // Snoops start at the beat the requester wants only when it takes data
  function automatic sal_filter_plan_t plan_filter(
      sal_opcode_e opcode, logic [BEAT_WIDTH-1:0] first_beat, logic retry, logic requester_present,
      logic [MAX_CLUSTERS-1:0] targets);
    sal_filter_plan_t plan;
    plan.as_unique  = clean_unique_lost(opcode, requester_present);
    plan.snoop      = !retry && targets != '0;
    plan.snoop_op   = snoop_for(opcode, plan.as_unique);
    plan.snoop_beat = is_data_read(opcode) ? first_beat : '0;
    plan.read_now   = !retry && targets == '0 && returns_data(opcode, plan.as_unique);
    return plan;
  endfunction

  // Dirty data the requester cannot take goes to memory. That includes dirty
  // data with Error and dirty data in a later response than the forwarded
  // one. The buffer holds the forwarded copy, which has the same value, or
  // else the erring data, which a WriteUnique merges under its W bytes.
  function automatic sal_write_plan_t plan_write(sal_opcode_e opcode, logic victim, logic as_unique,
                                                 logic present, logic data_seen, logic pass_dirty,
                                                 logic dirty_dropped);
    sal_write_plan_t plan;
    plan.kind = WRITE_NONE;
    plan.full = 1'b1;
    if (victim) begin
      plan.kind = pass_dirty ? WRITE_POSTED : WRITE_NONE;
    end else if (returns_data(opcode, as_unique)) begin
      if ((pass_dirty && !may_pass_dirty(opcode, as_unique)) || dirty_dropped) begin
        plan.kind = WRITE_POSTED;
      end
    end else begin
      unique case (opcode)
        OP_CLEAN_UNIQUE: begin
          plan.kind = pass_dirty ? WRITE_POSTED : WRITE_NONE;
        end
        OP_CLEAN_SHARED, OP_CLEAN_INVALID: begin
          plan.kind = pass_dirty ? WRITE_WAITED : WRITE_NONE;
        end
        OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE: begin
          plan.kind = WRITE_WAITED;
          plan.full = data_seen || dirty_dropped;
        end
        OP_WRITE_BACK, OP_WRITE_CLEAN: begin
          plan.kind = present ? WRITE_WAITED : WRITE_NONE;
          plan.full = 1'b0;
        end
        OP_WRITE_NO_SNOOP: begin
          plan.kind = WRITE_WAITED;
          plan.full = 1'b0;
        end
        default: begin
          plan.kind = WRITE_NONE;
        end
      endcase
    end
    return plan;
  endfunction

endpackage
