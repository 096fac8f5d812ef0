// ============================================================================
// sal_tb_pkg.sv : testbench models, reference model and environment
// ============================================================================

package sal_tb_pkg;
  import sal_pkg::*;

  // ==========================================================================
  // Sizes of the testbench configuration
  // ==========================================================================

  localparam int NUM_CLUSTERS = 4;
  localparam int NUM_IO_PORTS = 3;
  localparam int NUM_PORTS = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int NUM_MEM_PORTS = 2;
  localparam int SNOOPS_IN_FLIGHT = 8;
  localparam int FILTER_CLEAR_MAX = 4096;
  localparam int FILTER_SETS = 2048;

  // ==========================================================================
  // Common types
  // ==========================================================================

  typedef bit [LINE_ADDR_WIDTH-1:0] line_t;
  typedef bit [LINE_DATA_WIDTH-1:0] line_data_t;
  typedef bit [LINE_BYTES-1:0] line_mask_t;

  // Base of the lines that ONE_SET moves
  localparam line_t ONE_SET_REGION = line_t'(1) << (LINE_ADDR_WIDTH - 2);

  typedef enum int {
    STATE_I,
    STATE_UC,
    STATE_UD,
    STATE_SC,
    STATE_SD
  } cache_state_e;

  typedef enum int {
    SNOOP_POLICY_RANDOM,
    SNOOP_POLICY_KEEP,
    SNOOP_POLICY_PASS,
    SNOOP_POLICY_QUIET
  } snoop_policy_e;

  // ==========================================================================
  // Shared handles
  // ==========================================================================

  virtual sal_tb_sys_if sys_vif;
  virtual sal_tb_port_if port_vif[NUM_PORTS];
  virtual sal_tb_mem_if mem_vif[NUM_MEM_PORTS];
  virtual sal_tb_apb_if apb_vif;

  longint current_edge;
  bit test_failed;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  import "DPI-C" function void sal_tb_exit(int code);

  bit trace;

  function automatic void tb_fail(string reason);
    test_failed = 1'b1;
    $display("[edge %0d] %s", current_edge, reason);
    $display("TEST FAILED: %s", reason);
    sal_tb_exit(1);
  endfunction

  function automatic void tb_pass();
    $display("TEST PASSED");
    sal_tb_exit(0);
  endfunction

  function automatic void tb_note(string text);
    $display("[edge %0d] %s", current_edge, text);
  endfunction

  function automatic void tb_trace(string text);
    if (trace) $display("[edge %0d] %s", current_edge, text);
  endfunction

  // ==========================================================================
  // Names and small functions
  // ==========================================================================

  function automatic string state_name(cache_state_e state);
    case (state)
      STATE_I:  return "I";
      STATE_UC: return "UC";
      STATE_UD: return "UD";
      STATE_SC: return "SC";
      STATE_SD: return "SD";
      default:  return "?";
    endcase
  endfunction

  function automatic string port_name(int port);
    if (port < NUM_CLUSTERS) return $sformatf("C%0d", port);
    return $sformatf("IO%0d", port - NUM_CLUSTERS);
  endfunction

  function automatic bit is_dirty_state(cache_state_e state);
    return state inside {STATE_UD, STATE_SD};
  endfunction

  function automatic bit is_unique_state(cache_state_e state);
    return state inside {STATE_UC, STATE_UD};
  endfunction

  function automatic line_t line_of(logic [ADDR_WIDTH-1:0] addr);
    return line_t'(addr >> LINE_OFFSET_WIDTH);
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] addr_of(line_t line, int beat);
    return {line, 6'(beat * STRB_WIDTH)};
  endfunction

  function automatic logic [DATA_WIDTH-1:0] beat_of(line_data_t data, int beat);
    return data[beat*DATA_WIDTH+:DATA_WIDTH];
  endfunction

  function automatic line_mask_t beat_mask(int first_beat, int last_beat);
    line_mask_t mask = '0;
    for (int beat = first_beat; beat <= last_beat; beat++) mask[beat*STRB_WIDTH+:STRB_WIDTH] = '1;
    return mask;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t data, line_mask_t mask);
    line_data_t merged = base;
    for (int index = 0; index < LINE_BYTES; index++)
    if (mask[index]) merged[index*8+:8] = data[index*8+:8];
    return merged;
  endfunction

  // Cold contents of every line, shared by the memory and reference models
  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    bit [63:0] word;
    for (int index = 0; index < LINE_DATA_WIDTH / 64; index++) begin
      word = {30'h0, line} * 64'h9E37_79B9_7F4A_7C15 + 64'(index) * 64'hC2B2_AE3D_27D4_EB4F;
      word ^= word >> 29;
      data[index*64+:64] = word;
    end
    return data;
  endfunction

  // Snoop opcode each request may cause at another cluster
  function automatic bit snoop_matches(sal_snoop_op_e snoop, sal_opcode_e opcode);
    case (snoop)
      SNP_READ_ONCE: return opcode == OP_READ_ONCE;
      SNP_READ_CLEAN: return opcode == OP_READ_CLEAN;
      SNP_READ_NOT_SHARED_DIRTY: return opcode == OP_READ_NOT_SHARED_DIRTY;
      SNP_READ_SHARED: return opcode == OP_READ_SHARED;
      SNP_READ_UNIQUE: return opcode inside {OP_READ_UNIQUE, OP_CLEAN_UNIQUE};
      SNP_CLEAN_SHARED: return opcode == OP_CLEAN_SHARED;
      SNP_CLEAN_INVALID: return opcode inside {OP_CLEAN_INVALID, OP_CLEAN_UNIQUE, OP_WRITE_UNIQUE};
      SNP_MAKE_INVALID:
      return opcode inside {OP_MAKE_INVALID, OP_MAKE_UNIQUE, OP_WRITE_LINE_UNIQUE};
      default: return 1'b0;
    endcase
  endfunction

  // AC names the requester's first beat only for the data-returning reads
  function automatic bit snoop_names_beat(sal_snoop_op_e snoop);
    return snoop inside {SNP_READ_ONCE, SNP_READ_CLEAN, SNP_READ_NOT_SHARED_DIRTY, SNP_READ_SHARED,
                         SNP_READ_UNIQUE};
  endfunction

  function automatic sal_domain_e default_domain(sal_opcode_e opcode);
    if (is_non_snooping_op(opcode)) return DOMAIN_NON_SHAREABLE;
    if (opcode inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC}) return DOMAIN_SYSTEM;
    return DOMAIN_INNER;
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64*, one stream per model so that adding a model moves no other
  class sal_tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed, int stream);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'(stream + 1) * 64'hBF58_476D_1CE4_E5B9;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'(next() >> 16) % bound;
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction

    function line_data_t line_data();
      line_data_t data;
      for (int index = 0; index < LINE_DATA_WIDTH / 64; index++) data[index*64+:64] = next();
      return data;
    endfunction
  endclass

  // ==========================================================================
  // Models
  // ==========================================================================

  typedef class sal_tb_env;

  `include "sal_tb_request.svh"
  `include "sal_tb_ref_model.svh"
  `include "sal_tb_memory.svh"
  `include "sal_tb_requester.svh"
  `include "sal_tb_cluster.svh"
  `include "sal_tb_io_master.svh"
  `include "sal_tb_apb.svh"
  `include "sal_tb_env.svh"

endpackage
