// ============================================================================
// sal_pkg.sv : home node opcodes, encodings and shared types
// ============================================================================

package sal_pkg;

  // ==========================================================================
  // Fixed widths
  // ==========================================================================

  localparam int ADDR_WIDTH          = 40;
  localparam int DATA_WIDTH          = 128;
  localparam int STRB_WIDTH          = 16;
  localparam int LINE_BYTES          = 64;
  localparam int BEATS_PER_LINE      = 4;
  localparam int BEAT_WIDTH          = 2;
  localparam int LINE_OFFSET_WIDTH   = 6;
  localparam int LINE_ADDR_WIDTH     = ADDR_WIDTH - LINE_OFFSET_WIDTH;
  localparam int LINE_DATA_WIDTH     = DATA_WIDTH * BEATS_PER_LINE;

  localparam int REQ_ID_WIDTH        = 8;
  localparam int MEM_ID_WIDTH        = 6;

  // Upper bounds of the configurable counts, so every shared type has one width
  localparam int MAX_CLUSTERS        = 4;
  localparam int MAX_PORTS           = 8;
  localparam int PORT_WIDTH          = 3;
  localparam int MAX_TRACKERS        = 64;
  localparam int TRACKER_WIDTH       = 6;

  localparam int APB_ADDR_WIDTH      = 12;
  localparam int APB_DATA_WIDTH      = 32;

  // ==========================================================================
  // Request opcodes
  // ==========================================================================

  // Bit 4 set marks the write channel; barriers are legal on both channels
  typedef enum logic [4:0] {
    OP_READ_NO_SNOOP         = 5'h00,
    OP_READ_ONCE             = 5'h01,
    OP_READ_CLEAN            = 5'h02,
    OP_READ_NOT_SHARED_DIRTY = 5'h03,
    OP_READ_SHARED           = 5'h04,
    OP_READ_UNIQUE           = 5'h05,
    OP_CLEAN_UNIQUE          = 5'h06,
    OP_MAKE_UNIQUE           = 5'h07,
    OP_CLEAN_SHARED          = 5'h08,
    OP_CLEAN_INVALID         = 5'h09,
    OP_MAKE_INVALID          = 5'h0A,
    OP_DVM_MESSAGE           = 5'h0C,
    OP_DVM_SYNC              = 5'h0D,
    OP_DVM_COMPLETE          = 5'h0E,
    OP_WRITE_NO_SNOOP        = 5'h10,
    OP_WRITE_UNIQUE          = 5'h11,
    OP_WRITE_LINE_UNIQUE     = 5'h12,
    OP_WRITE_BACK            = 5'h13,
    OP_WRITE_CLEAN           = 5'h14,
    OP_WRITE_EVICT           = 5'h15,
    OP_EVICT                 = 5'h16,
    OP_BARRIER_MEMORY        = 5'h18,
    OP_BARRIER_SYNC          = 5'h19
  } sal_opcode_e;

  // ==========================================================================
  // Snoop opcodes
  // ==========================================================================

  typedef enum logic [3:0] {
    SNP_READ_ONCE             = 4'h0,
    SNP_READ_CLEAN            = 4'h1,
    SNP_READ_NOT_SHARED_DIRTY = 4'h2,
    SNP_READ_SHARED           = 4'h3,
    SNP_READ_UNIQUE           = 4'h4,
    SNP_CLEAN_SHARED          = 4'h5,
    SNP_CLEAN_INVALID         = 4'h6,
    SNP_MAKE_INVALID          = 4'h7,
    SNP_DVM_MESSAGE           = 4'h8,
    SNP_DVM_SYNC              = 4'h9,
    SNP_DVM_COMPLETE          = 4'hA
  } sal_snoop_op_e;

  // ==========================================================================
  // Domains, bursts and responses
  // ==========================================================================

  typedef enum logic [1:0] {
    DOMAIN_NON_SHAREABLE = 2'd0,
    DOMAIN_INNER         = 2'd1,
    DOMAIN_OUTER         = 2'd2,
    DOMAIN_SYSTEM        = 2'd3
  } sal_domain_e;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR  = 2'd1;
  localparam logic [1:0] BURST_WRAP  = 2'd2;
  localparam logic [2:0] SIZE_16B    = 3'd4;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } sal_resp_e;

  // R response: ACE order, IsShared above PassDirty above the AXI response
  typedef struct packed {
    logic      is_shared;
    logic      pass_dirty;
    sal_resp_e resp;
  } sal_read_resp_t;

  // CR response: ACE order
  typedef struct packed {
    logic was_unique;
    logic is_shared;
    logic pass_dirty;
    logic error;
    logic data_transfer;
  } sal_snoop_resp_t;

  // ==========================================================================
  // Requester channels
  // ==========================================================================

  typedef struct packed {
    logic [REQ_ID_WIDTH-1:0] id;
    logic [ADDR_WIDTH-1:0]   addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    sal_opcode_e             opcode;
    sal_domain_e             domain;
  } sal_addr_chan_t;

  typedef sal_addr_chan_t sal_ar_t;
  typedef sal_addr_chan_t sal_aw_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_WIDTH-1:0] strb;
    logic                  last;
  } sal_w_t;

  typedef struct packed {
    logic [REQ_ID_WIDTH-1:0] id;
    logic [DATA_WIDTH-1:0]   data;
    sal_read_resp_t          resp;
    logic                    last;
  } sal_r_t;

  typedef struct packed {
    logic [REQ_ID_WIDTH-1:0] id;
    sal_resp_e               resp;
  } sal_b_t;

  typedef struct packed {
    logic [ADDR_WIDTH-1:0] addr;
    sal_snoop_op_e         snoop;
  } sal_ac_t;

  typedef struct packed {
    sal_snoop_resp_t resp;
  } sal_cr_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic                  last;
  } sal_cd_t;

  // ==========================================================================
  // Memory channels (AXI4)
  // ==========================================================================

  typedef struct packed {
    logic [MEM_ID_WIDTH-1:0] id;
    logic [ADDR_WIDTH-1:0]   addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
  } sal_mem_addr_t;

  typedef sal_mem_addr_t sal_mem_ar_t;
  typedef sal_mem_addr_t sal_mem_aw_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_WIDTH-1:0] strb;
    logic                  last;
  } sal_mem_w_t;

  typedef struct packed {
    logic [MEM_ID_WIDTH-1:0] id;
    logic [DATA_WIDTH-1:0]   data;
    sal_resp_e               resp;
    logic                    last;
  } sal_mem_r_t;

  typedef struct packed {
    logic [MEM_ID_WIDTH-1:0] id;
    sal_resp_e               resp;
  } sal_mem_b_t;

  // ==========================================================================
  // Error log
  // ==========================================================================

  typedef enum logic [3:0] {
    ERR_NONE               = 4'h0,
    ERR_UNKNOWN_OPCODE     = 4'h1,
    ERR_OPCODE_PORT        = 4'h2,
    ERR_DOMAIN             = 4'h3,
    ERR_BURST              = 4'h4,
    ERR_SIZE               = 4'h5,
    ERR_LINE_CROSS         = 4'h6,
    ERR_SECOND_OUTSTANDING = 4'h7,
    ERR_CLUSTER_DISABLED   = 4'h8,
    ERR_MEM_READ           = 4'h9,
    ERR_MEM_WRITE          = 4'hA,
    ERR_POSTED_WRITE       = 4'hB,
    ERR_SNOOP_RESPONSE     = 4'hC,
    ERR_UNEXPECTED_CR      = 4'hD,
    ERR_UNEXPECTED_CD      = 4'hE,
    ERR_UNEXPECTED_ACK     = 4'hF
  } sal_error_kind_e;

  typedef struct packed {
    sal_error_kind_e       kind;
    logic [PORT_WIDTH-1:0] port;
    sal_opcode_e           opcode;
    logic [ADDR_WIDTH-1:0] addr;
  } sal_error_t;

  // Error reporters into the register file
  localparam int ERROR_SOURCES   = 6;
  localparam int ERR_SRC_INGRESS = 0;
  localparam int ERR_SRC_TRACKER = 1;
  localparam int ERR_SRC_SNOOP   = 2;
  localparam int ERR_SRC_MEM0    = 3;
  localparam int ERR_SRC_MEM1    = 4;
  localparam int ERR_SRC_MBD     = 5;

  // Errors of one source in one cycle
  localparam int ERROR_COUNT_WIDTH = 4;

  // Snoop responses with Error for one request
  localparam int SNOOP_ERROR_WIDTH = 3;
  typedef logic [SNOOP_ERROR_WIDTH-1:0] sal_snoop_errors_t;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================

  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONFIG        = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MODE          = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CLUSTER_EN    = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DRAINED       = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_INFO    = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_ADDR_LO = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_ADDR_HI = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_COUNT   = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE    = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS    = 12'h034;

  // ID fields, release 1.0
  localparam logic [15:0]               SAL_ID_BLOCK      = 16'h5341;
  localparam logic [7:0]                SAL_ID_MAJOR      = 8'd1;
  localparam logic [7:0]                SAL_ID_MINOR      = 8'd0;
  localparam logic [APB_DATA_WIDTH-1:0] SAL_ID_VALUE      = {SAL_ID_BLOCK, SAL_ID_MAJOR, SAL_ID_MINOR};

  // ==========================================================================
  // Admission: ingress to tracker table
  // ==========================================================================

  typedef struct packed {
    logic [PORT_WIDTH-1:0]   port;
    logic                    is_write;
    logic [REQ_ID_WIDTH-1:0] id;
    sal_opcode_e             opcode;
    sal_domain_e             domain;
    logic [ADDR_WIDTH-1:0]   addr;
    logic [BEAT_WIDTH-1:0]   first_beat;
    logic [BEAT_WIDTH-1:0]   last_beat;
    logic [7:0]              len;
    sal_error_kind_e         error;
  } sal_request_t;

  // Barrier, DVM message, DVM Sync and DVM Complete: ingress to sal_mbd
  typedef struct packed {
    logic [PORT_WIDTH-1:0]   port;
    logic                    is_write;
    logic [REQ_ID_WIDTH-1:0] id;
    sal_opcode_e             opcode;
    logic [ADDR_WIDTH-1:0]   addr;
    logic [7:0]              len;
  } sal_mbd_request_t;

  // ==========================================================================
  // Snoop filter ops: tracker table to sal_snoop_filter
  // ==========================================================================

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0]   tracker;
    logic [LINE_ADDR_WIDTH-1:0] line;
    sal_opcode_e                opcode;
    logic [PORT_WIDTH-1:0]      port;
  } sal_sf_request_t;

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     retry;
    logic                     requester_present;
    logic [MAX_CLUSTERS-1:0]  holders;
    logic                     unique_hint;
    logic [MAX_CLUSTERS-1:0]  targets;
    logic [MAX_CLUSTERS-1:0]  second_targets;
    logic                     grant_shared;
  } sal_sf_response_t;

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0]   cause;
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic [MAX_CLUSTERS-1:0]    holders;
  } sal_victim_t;

  // ==========================================================================
  // Snoop jobs: tracker table and sal_mbd to sal_snoop_engine
  // ==========================================================================

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0]   tracker;
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic [BEAT_WIDTH-1:0]      first_beat;
    sal_snoop_op_e              snoop;
    logic [MAX_CLUSTERS-1:0]    targets;
  } sal_snoop_job_t;

  // dirty_dropped marks dirty data the requester may not take, because its
  // response was drained or had Error
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     data_seen;
    logic                     pass_dirty_seen;
    logic                     dirty_dropped;
    logic                     shared_seen;
    sal_snoop_errors_t        error_count;
    logic [PORT_WIDTH-1:0]    error_cluster;
  } sal_snoop_done_t;

  // DVM jobs carry the originating cluster instead of a tracker
  typedef struct packed {
    logic [PORT_WIDTH-1:0]   origin;
    sal_snoop_op_e           snoop;
    logic [ADDR_WIDTH-1:0]   addr;
    logic [MAX_CLUSTERS-1:0] targets;
  } sal_dvm_job_t;

  typedef struct packed {
    logic [PORT_WIDTH-1:0] origin;
    sal_snoop_op_e         snoop;
    logic                  error_seen;
  } sal_dvm_done_t;

  // ==========================================================================
  // Line data buffer traffic
  // ==========================================================================

  // One beat into a tracker's line, W or snoop or memory data
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]    beat;
    logic [DATA_WIDTH-1:0]    data;
    logic [STRB_WIDTH-1:0]    strb;
    logic                     last;
  } sal_buffer_write_t;

  // CD beat with the CR bits the R response needs
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]    beat;
    logic [DATA_WIDTH-1:0]    data;
    logic                     pass_dirty;
    logic                     error;
    logic                     last;
  } sal_snoop_data_t;

  // Memory R beat into a line
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]    beat;
    logic [DATA_WIDTH-1:0]    data;
    logic                     error;
    logic                     last;
  } sal_fill_data_t;

  // Memory W beat read back out of a line
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]    beat;
    logic                     full;
  } sal_drain_request_t;

  typedef struct packed {
    logic [DATA_WIDTH-1:0] data;
    logic [STRB_WIDTH-1:0] strb;
  } sal_drain_data_t;

  // R stream: one response on one requester port. A dataless response has
  // dataless_len + 1 beats, which is more than one only for a refused read.
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic [PORT_WIDTH-1:0]    port;
    logic [REQ_ID_WIDTH-1:0]  id;
    logic                     dataless;
    logic [7:0]               dataless_len;
    logic                     from_tracker;
    logic [BEAT_WIDTH-1:0]    first_beat;
    logic [BEAT_WIDTH-1:0]    last_beat;
    logic                     is_shared;
    logic                     dirty_allowed;
    sal_resp_e                resp;
  } sal_read_stream_t;

  // R last handshake, for the acknowledge FIFOs and the ID chains
  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     from_tracker;
  } sal_read_done_t;

  // B response from sal_mbd
  typedef struct packed {
    logic [REQ_ID_WIDTH-1:0] id;
    sal_resp_e               resp;
  } sal_write_response_t;

  // ==========================================================================
  // Memory requests: tracker table to sal_mem_port
  // ==========================================================================

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0]   tracker;
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic                       is_write;
    logic                       posted;
    logic                       full;
    logic [BEAT_WIDTH-1:0]      first_beat;
    logic [BEAT_WIDTH-1:0]      last_beat;
  } sal_mem_request_t;

  typedef struct packed {
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     error;
  } sal_mem_event_t;

  // ==========================================================================
  // Opcode classes
  // ==========================================================================

  function automatic logic is_writeback_op(sal_opcode_e op);
    return op inside {OP_WRITE_BACK, OP_WRITE_CLEAN, OP_WRITE_EVICT, OP_EVICT};
  endfunction

  function automatic logic is_non_snooping_op(sal_opcode_e op);
    return op inside {OP_READ_NO_SNOOP, OP_WRITE_NO_SNOOP};
  endfunction

  function automatic logic is_mbd_op(sal_opcode_e op);
    return op inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC, OP_DVM_MESSAGE, OP_DVM_SYNC,
                      OP_DVM_COMPLETE};
  endfunction

  function automatic logic is_dataless_op(sal_opcode_e op);
    return op inside {OP_CLEAN_UNIQUE, OP_MAKE_UNIQUE, OP_CLEAN_SHARED, OP_CLEAN_INVALID,
                      OP_MAKE_INVALID, OP_EVICT};
  endfunction

  function automatic logic has_write_data(sal_opcode_e op);
    return op inside {OP_WRITE_NO_SNOOP, OP_WRITE_UNIQUE, OP_WRITE_LINE_UNIQUE, OP_WRITE_BACK,
                      OP_WRITE_CLEAN, OP_WRITE_EVICT};
  endfunction

  // Every AW carries len + 1 W beats except Evict and the barriers, refused or not
  function automatic logic carries_w_beats(sal_opcode_e op);
    return !(op inside {OP_EVICT, OP_BARRIER_MEMORY, OP_BARRIER_SYNC});
  endfunction

  function automatic logic is_read_channel_op(sal_opcode_e op);
    return (op inside {[OP_READ_NO_SNOOP : OP_MAKE_INVALID]}) ||
           (op inside {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE}) ||
           (op inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC});
  endfunction

  function automatic logic is_write_channel_op(sal_opcode_e op);
    return (op inside {[OP_WRITE_NO_SNOOP : OP_EVICT]}) ||
           (op inside {OP_BARRIER_MEMORY, OP_BARRIER_SYNC});
  endfunction

endpackage
