// ============================================================================
// sal_home_node.sv : Salado-HN coherent home node top level
// ============================================================================

module sal_home_node
  import sal_pkg::*;
#(
  parameter int NUM_CLUSTERS        = 4,
  parameter int NUM_IO_PORTS        = 3,
  parameter int NUM_TRACKERS        = 64,
  parameter int NUM_RESERVED        = 8,
  parameter int NUM_VICTIM_RESERVED = 2,
  parameter int SF_SETS             = 2048,
  parameter int SF_WAYS             = 16,
  parameter int SNOOPS_IN_FLIGHT    = 8,
  parameter int MEM_READ_IDS        = 32,
  parameter int MEM_WRITE_IDS       = 16,
  parameter int WRITEBACK_LIMIT     = 6,
  parameter int IO_LINE_LIMIT       = 1
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,

  // ==========================================================================
  // Cluster ports
  // ==========================================================================

  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_ar_valid,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_ar_ready,
  input  sal_ar_t         [NUM_CLUSTERS-1:0]        i_cluster_ar,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_r_valid,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_r_ready,
  output sal_r_t          [NUM_CLUSTERS-1:0]        o_cluster_r,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_aw_valid,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_aw_ready,
  input  sal_aw_t         [NUM_CLUSTERS-1:0]        i_cluster_aw,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_w_valid,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_w_ready,
  input  sal_w_t          [NUM_CLUSTERS-1:0]        i_cluster_w,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_b_valid,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_b_ready,
  output sal_b_t          [NUM_CLUSTERS-1:0]        o_cluster_b,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_ac_valid,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_ac_ready,
  output sal_ac_t         [NUM_CLUSTERS-1:0]        o_cluster_ac,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_cr_valid,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_cr_ready,
  input  sal_cr_t         [NUM_CLUSTERS-1:0]        i_cluster_cr,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_cd_valid,
  output logic            [NUM_CLUSTERS-1:0]        o_cluster_cd_ready,
  input  sal_cd_t         [NUM_CLUSTERS-1:0]        i_cluster_cd,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_rack,
  input  logic            [NUM_CLUSTERS-1:0]        i_cluster_wack,

  // ==========================================================================
  // I/O-coherent ports
  // ==========================================================================

  input  logic            [NUM_IO_PORTS-1:0]        i_io_ar_valid,
  output logic            [NUM_IO_PORTS-1:0]        o_io_ar_ready,
  input  sal_ar_t         [NUM_IO_PORTS-1:0]        i_io_ar,
  output logic            [NUM_IO_PORTS-1:0]        o_io_r_valid,
  input  logic            [NUM_IO_PORTS-1:0]        i_io_r_ready,
  output sal_r_t          [NUM_IO_PORTS-1:0]        o_io_r,
  input  logic            [NUM_IO_PORTS-1:0]        i_io_aw_valid,
  output logic            [NUM_IO_PORTS-1:0]        o_io_aw_ready,
  input  sal_aw_t         [NUM_IO_PORTS-1:0]        i_io_aw,
  input  logic            [NUM_IO_PORTS-1:0]        i_io_w_valid,
  output logic            [NUM_IO_PORTS-1:0]        o_io_w_ready,
  input  sal_w_t          [NUM_IO_PORTS-1:0]        i_io_w,
  output logic            [NUM_IO_PORTS-1:0]        o_io_b_valid,
  input  logic            [NUM_IO_PORTS-1:0]        i_io_b_ready,
  output sal_b_t          [NUM_IO_PORTS-1:0]        o_io_b,

  // ==========================================================================
  // Memory ports, interleaved by line address bit 0
  // ==========================================================================

  output logic            [1:0]                     o_mem_ar_valid,
  input  logic            [1:0]                     i_mem_ar_ready,
  output sal_mem_ar_t     [1:0]                     o_mem_ar,
  input  logic            [1:0]                     i_mem_r_valid,
  output logic            [1:0]                     o_mem_r_ready,
  input  sal_mem_r_t      [1:0]                     i_mem_r,
  output logic            [1:0]                     o_mem_aw_valid,
  input  logic            [1:0]                     i_mem_aw_ready,
  output sal_mem_aw_t     [1:0]                     o_mem_aw,
  output logic            [1:0]                     o_mem_w_valid,
  input  logic            [1:0]                     i_mem_w_ready,
  output sal_mem_w_t      [1:0]                     o_mem_w,
  input  logic            [1:0]                     i_mem_b_valid,
  output logic            [1:0]                     o_mem_b_ready,
  input  sal_mem_b_t      [1:0]                     i_mem_b,

  // ==========================================================================
  // APB register slave and interrupt
  // ==========================================================================

  input  logic                                      i_apb_psel,
  input  logic                                      i_apb_penable,
  input  logic                                      i_apb_pwrite,
  input  logic            [APB_ADDR_WIDTH-1:0]      i_apb_paddr,
  input  logic            [APB_DATA_WIDTH-1:0]      i_apb_pwdata,
  output logic            [APB_DATA_WIDTH-1:0]      o_apb_prdata,
  output logic                                      o_apb_pready,
  output logic                                      o_apb_pslverr,
  output logic                                      o_interrupt
);

  localparam int NUM_PORTS = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int NUM_BANKS = 2;

  // ==========================================================================
  // Requester ports as one array, clusters first
  // ==========================================================================

  logic              [NUM_PORTS-1:0] port_ar_valid;
  logic              [NUM_PORTS-1:0] port_ar_ready;
  sal_ar_t           [NUM_PORTS-1:0] port_ar;
  logic              [NUM_PORTS-1:0] port_aw_valid;
  logic              [NUM_PORTS-1:0] port_aw_ready;
  sal_aw_t           [NUM_PORTS-1:0] port_aw;
  logic              [NUM_PORTS-1:0] port_w_valid;
  logic              [NUM_PORTS-1:0] port_w_ready;
  sal_w_t            [NUM_PORTS-1:0] port_w;
  logic              [NUM_PORTS-1:0] port_r_valid;
  logic              [NUM_PORTS-1:0] port_r_ready;
  sal_r_t            [NUM_PORTS-1:0] port_r;
  logic              [NUM_PORTS-1:0] port_b_valid;
  logic              [NUM_PORTS-1:0] port_b_ready;
  sal_b_t            [NUM_PORTS-1:0] port_b;

  assign port_ar_valid = {i_io_ar_valid, i_cluster_ar_valid};
  assign port_ar       = {i_io_ar, i_cluster_ar};
  assign port_aw_valid = {i_io_aw_valid, i_cluster_aw_valid};
  assign port_aw       = {i_io_aw, i_cluster_aw};
  assign port_w_valid  = {i_io_w_valid, i_cluster_w_valid};
  assign port_w        = {i_io_w, i_cluster_w};
  assign port_r_ready  = {i_io_r_ready, i_cluster_r_ready};
  assign port_b_ready  = {i_io_b_ready, i_cluster_b_ready};

  assign o_cluster_ar_ready = port_ar_ready[NUM_CLUSTERS-1:0];
  assign o_cluster_aw_ready = port_aw_ready[NUM_CLUSTERS-1:0];
  assign o_cluster_w_ready  = port_w_ready[NUM_CLUSTERS-1:0];
  assign o_cluster_r_valid  = port_r_valid[NUM_CLUSTERS-1:0];
  assign o_cluster_r        = port_r[NUM_CLUSTERS-1:0];
  assign o_cluster_b_valid  = port_b_valid[NUM_CLUSTERS-1:0];
  assign o_cluster_b        = port_b[NUM_CLUSTERS-1:0];

  assign o_io_ar_ready = port_ar_ready[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_aw_ready = port_aw_ready[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_w_ready  = port_w_ready[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_r_valid  = port_r_valid[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_r        = port_r[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_b_valid  = port_b_valid[NUM_PORTS-1:NUM_CLUSTERS];
  assign o_io_b        = port_b[NUM_PORTS-1:NUM_CLUSTERS];

  // ==========================================================================
  // Internal nets
  // ==========================================================================

  // Run-time modes and drain
  logic                                       filter_clear_done;
  logic                                       broadcast_mode;
  logic              [NUM_CLUSTERS-1:0]       coherence_enable;
  logic              [NUM_CLUSTERS-1:0]       in_domain;
  logic              [NUM_PORTS-1:0]          ingress_port_idle;
  logic              [NUM_CLUSTERS-1:0]       tracker_cluster_busy;
  logic              [NUM_CLUSTERS-1:0]       snoop_cluster_idle;
  logic              [NUM_CLUSTERS-1:0]       mbd_cluster_busy;

  // Errors
  logic              [ERROR_SOURCES-1:0]      error_valid;
  logic              [ERROR_SOURCES-1:0][ERROR_COUNT_WIDTH-1:0] error_count;
  sal_error_t        [ERROR_SOURCES-1:0]      error;

  // Admission
  logic                                       admit_valid;
  logic                                       admit_ready;
  logic                                       admit_line_full;
  sal_request_t                               admit;
  logic              [TRACKER_WIDTH-1:0]      admit_tracker;
  logic              [TRACKER_WIDTH:0]        free_count;
  logic              [TRACKER_WIDTH:0]        writeback_count;
  logic              [NUM_PORTS-1:0]          port_release;

  // Barrier and DVM requests
  logic                                       mbd_request_valid;
  logic                                       mbd_request_ready;
  sal_mbd_request_t                           mbd_request;
  logic              [NUM_PORTS-1:0]          mbd_port_ready;

  // W beats into the line buffer
  logic              [NUM_PORTS-1:0]          w_write_valid;
  logic              [NUM_PORTS-1:0]          w_write_ready;
  sal_buffer_write_t [NUM_PORTS-1:0]          w_write;
  logic              [NUM_PORTS-1:0]          write_done_valid;
  logic              [NUM_PORTS-1:0][TRACKER_WIDTH-1:0] write_done_tracker;

  // Filter ops
  logic              [NUM_BANKS-1:0]          sf_request_valid;
  logic              [NUM_BANKS-1:0]          sf_request_ready;
  sal_sf_request_t   [NUM_BANKS-1:0]          sf_request;
  logic              [NUM_BANKS-1:0]          sf_cancel;
  logic              [NUM_BANKS-1:0]          sf_lookup_valid;
  logic              [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] sf_lookup_tracker;
  logic              [NUM_BANKS-1:0]          sf_response_valid;
  sal_sf_response_t  [NUM_BANKS-1:0]          sf_response;
  logic              [NUM_BANKS-1:0]          victim_valid;
  sal_victim_t       [NUM_BANKS-1:0]          victim;
  logic              [NUM_BANKS-1:0]          victim_grant;
  logic              [NUM_BANKS-1:0]          victim_placed;

  // Snoop jobs
  logic                                       snoop_job_valid;
  logic              [NUM_CLUSTERS-1:0]       snoop_room;
  logic              [NUM_CLUSTERS-1:0]       snoop_room_2;
  sal_snoop_job_t                             snoop_job;
  logic                                       snoop_done_valid;
  sal_snoop_done_t                            snoop_done;
  logic              [NUM_TRACKERS-1:0]       snoop_data_pending;
  logic              [NUM_TRACKERS-1:0]       fill_pending;
  logic                                       dvm_job_valid;
  logic                                       dvm_job_ready;
  sal_dvm_job_t                               dvm_job;
  logic                                       dvm_done_valid;
  sal_dvm_done_t                              dvm_done;
  logic              [NUM_CLUSTERS-1:0]       dvm_complete_cr;
  logic              [NUM_CLUSTERS-1:0]       snoop_data_valid;
  logic              [NUM_CLUSTERS-1:0]       snoop_data_ready;
  sal_snoop_data_t   [NUM_CLUSTERS-1:0]       snoop_data;

  // Memory requests and events
  logic              [NUM_BANKS-1:0]          mem_request_valid;
  logic              [NUM_BANKS-1:0]          mem_request_ready;
  sal_mem_request_t  [NUM_BANKS-1:0]          mem_request;
  logic              [NUM_BANKS-1:0]          mem_read_done_valid;
  sal_mem_event_t    [NUM_BANKS-1:0]          mem_read_done;
  logic              [NUM_BANKS-1:0]          mem_write_done_valid;
  sal_mem_event_t    [NUM_BANKS-1:0]          mem_write_done;
  logic              [NUM_BANKS-1:0]          mem_write_posted_valid;
  sal_mem_event_t    [NUM_BANKS-1:0]          mem_write_posted;
  logic              [NUM_BANKS-1:0][MEM_WRITE_IDS-1:0] posted_pending;
  logic              [NUM_BANKS-1:0][MEM_WRITE_IDS-1:0] posted_issue;
  logic              [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] posted_issue_tracker;

  // Line buffer fills and drains
  logic              [NUM_BANKS-1:0]          fill_valid;
  logic              [NUM_BANKS-1:0]          fill_ready;
  sal_fill_data_t    [NUM_BANKS-1:0]          fill;
  logic              [NUM_BANKS-1:0]          drain_valid;
  logic              [NUM_BANKS-1:0]          drain_ready;
  sal_drain_request_t [NUM_BANKS-1:0]         drain;
  logic              [NUM_BANKS-1:0]          drain_data_valid;
  sal_drain_data_t   [NUM_BANKS-1:0]          drain_data;

  // Line allocation
  logic                                       line_clear_valid;
  logic              [TRACKER_WIDTH-1:0]      line_clear_tracker;

  // R streams and completions
  logic                                       stream_valid;
  logic                                       stream_ready;
  logic              [NUM_PORTS-1:0]          stream_room;
  sal_read_stream_t                           stream;
  logic                                       mbd_stream_valid;
  logic                                       mbd_stream_ready;
  sal_read_stream_t                           mbd_stream;
  logic              [NUM_TRACKERS-1:0]       stream_final;
  logic              [NUM_TRACKERS-1:0]       stream_error;
  logic              [NUM_PORTS-1:0]          read_done_valid;
  sal_read_done_t    [NUM_PORTS-1:0]          read_done;

  // Barrier B responses and pending trackers
  logic              [NUM_PORTS-1:0]          mbd_b_valid;
  logic              [NUM_PORTS-1:0]          mbd_b_ready;
  sal_write_response_t [NUM_PORTS-1:0]        mbd_b;
  logic              [NUM_PORTS-1:0]          mbd_b_sent;
  logic              [NUM_PORTS-1:0][NUM_TRACKERS-1:0] port_pending;
  logic              [NUM_TRACKERS-1:0]       posted_owed;

  // ==========================================================================
  // Request ingress
  // ==========================================================================

  sal_ingress #(
    .NUM_CLUSTERS        (NUM_CLUSTERS),
    .NUM_PORTS           (NUM_PORTS),
    .NUM_TRACKERS        (NUM_TRACKERS),
    .NUM_RESERVED        (NUM_RESERVED),
    .NUM_VICTIM_RESERVED (NUM_VICTIM_RESERVED),
    .WRITEBACK_LIMIT     (WRITEBACK_LIMIT)
  ) u_ingress (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_enable            (filter_clear_done),
    .i_coherence_enable  (coherence_enable),
    .i_in_domain         (in_domain),
    .i_ar_valid          (port_ar_valid),
    .o_ar_ready          (port_ar_ready),
    .i_ar                (port_ar),
    .i_aw_valid          (port_aw_valid),
    .o_aw_ready          (port_aw_ready),
    .i_aw                (port_aw),
    .i_w_valid           (port_w_valid),
    .o_w_ready           (port_w_ready),
    .i_w                 (port_w),
    .o_admit_valid       (admit_valid),
    .i_admit_ready       (admit_ready),
    .i_admit_line_full   (admit_line_full),
    .o_admit             (admit),
    .i_admit_tracker     (admit_tracker),
    .i_free_count        (free_count),
    .i_writeback_count   (writeback_count),
    .i_port_release      (port_release),
    .o_mbd_valid         (mbd_request_valid),
    .i_mbd_ready         (mbd_request_ready),
    .o_mbd_request       (mbd_request),
    .i_mbd_port_ready    (mbd_port_ready),
    .o_w_write_valid     (w_write_valid),
    .i_w_write_ready     (w_write_ready),
    .o_w_write           (w_write),
    .o_port_idle         (ingress_port_idle),
    .o_error_valid       (error_valid[ERR_SRC_INGRESS]),
    .o_error             (error[ERR_SRC_INGRESS])
  );

  // ==========================================================================
  // Tracker table
  // ==========================================================================

  sal_tracker_table #(
    .NUM_CLUSTERS          (NUM_CLUSTERS),
    .NUM_PORTS             (NUM_PORTS),
    .NUM_TRACKERS          (NUM_TRACKERS),
    .NUM_RESERVED          (NUM_RESERVED),
    .NUM_VICTIM_RESERVED   (NUM_VICTIM_RESERVED),
    .IO_LINE_LIMIT         (IO_LINE_LIMIT)
  ) u_tracker_table (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_broadcast_mode      (broadcast_mode),
    .i_in_domain           (in_domain),
    .i_admit_valid         (admit_valid),
    .o_admit_ready         (admit_ready),
    .o_admit_line_full     (admit_line_full),
    .i_admit               (admit),
    .o_admit_tracker       (admit_tracker),
    .o_free_count          (free_count),
    .o_writeback_count     (writeback_count),
    .o_port_release        (port_release),
    .i_write_done_valid    (write_done_valid),
    .i_write_done_tracker  (write_done_tracker),
    .o_sf_request_valid    (sf_request_valid),
    .i_sf_request_ready    (sf_request_ready),
    .o_sf_request          (sf_request),
    .o_sf_cancel           (sf_cancel),
    .i_sf_lookup_valid     (sf_lookup_valid),
    .i_sf_lookup_tracker   (sf_lookup_tracker),
    .i_sf_response_valid   (sf_response_valid),
    .i_sf_response         (sf_response),
    .i_victim_valid        (victim_valid),
    .i_victim              (victim),
    .o_victim_grant        (victim_grant),
    .o_victim_placed       (victim_placed),
    .o_snoop_job_valid     (snoop_job_valid),
    .i_snoop_room          (snoop_room),
    .i_snoop_room_2        (snoop_room_2),
    .o_snoop_job           (snoop_job),
    .i_snoop_done_valid    (snoop_done_valid),
    .i_snoop_done          (snoop_done),
    .i_snoop_data_pending  (snoop_data_pending),
    .o_mem_request_valid   (mem_request_valid),
    .i_mem_request_ready   (mem_request_ready),
    .o_mem_request         (mem_request),
    .i_mem_read_done_valid (mem_read_done_valid),
    .i_mem_read_done       (mem_read_done),
    .i_mem_write_done_valid(mem_write_done_valid),
    .i_mem_write_done      (mem_write_done),
    .i_mem_write_posted_valid(mem_write_posted_valid),
    .i_mem_write_posted    (mem_write_posted),
    .o_line_clear_valid    (line_clear_valid),
    .o_line_clear_tracker  (line_clear_tracker),
    .o_stream_valid        (stream_valid),
    .i_stream_ready        (stream_ready),
    .i_stream_room         (stream_room),
    .i_mbd_stream_valid    (mbd_stream_valid),
    .i_mbd_stream_port     (mbd_stream.port),
    .o_stream              (stream),
    .o_stream_final        (stream_final),
    .o_stream_error        (stream_error),
    .i_read_done_valid     (read_done_valid),
    .i_read_done           (read_done),
    .i_fill_pending        (fill_pending),
    .o_b_valid             (port_b_valid),
    .i_b_ready             (port_b_ready),
    .o_b                   (port_b),
    .i_mbd_b_valid         (mbd_b_valid),
    .o_mbd_b_ready         (mbd_b_ready),
    .i_mbd_b               (mbd_b),
    .o_mbd_b_sent          (mbd_b_sent),
    .i_rack                (i_cluster_rack),
    .i_wack                (i_cluster_wack),
    .i_ack_enable          (filter_clear_done),
    .o_port_pending        (port_pending),
    .o_posted_owed         (posted_owed),
    .o_cluster_busy        (tracker_cluster_busy),
    .o_error_valid         (error_valid[ERR_SRC_TRACKER]),
    .o_error_count         (error_count[ERR_SRC_TRACKER]),
    .o_error               (error[ERR_SRC_TRACKER])
  );

  // ==========================================================================
  // Snoop filter
  // ==========================================================================

  sal_snoop_filter #(
    .NUM_CLUSTERS       (NUM_CLUSTERS),
    .NUM_PORTS          (NUM_PORTS),
    .NUM_TRACKERS       (NUM_TRACKERS),
    .SF_SETS            (SF_SETS),
    .SF_WAYS            (SF_WAYS)
  ) u_snoop_filter (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .o_clear_done       (filter_clear_done),
    .i_broadcast_mode   (broadcast_mode),
    .i_in_domain        (in_domain),
    .i_request_valid    (sf_request_valid),
    .o_request_ready    (sf_request_ready),
    .i_request          (sf_request),
    .i_cancel           (sf_cancel),
    .o_lookup_valid     (sf_lookup_valid),
    .o_lookup_tracker   (sf_lookup_tracker),
    .o_response_valid   (sf_response_valid),
    .o_response         (sf_response),
    .o_victim_valid     (victim_valid),
    .o_victim           (victim),
    .i_victim_grant     (victim_grant),
    .i_victim_placed    (victim_placed)
  );

  // ==========================================================================
  // Snoop engine
  // ==========================================================================

  sal_snoop_engine #(
    .NUM_CLUSTERS       (NUM_CLUSTERS),
    .NUM_TRACKERS       (NUM_TRACKERS),
    .SNOOPS_IN_FLIGHT   (SNOOPS_IN_FLIGHT)
  ) u_snoop_engine (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_enable           (filter_clear_done),
    .i_in_domain        (in_domain),
    .o_ac_valid         (o_cluster_ac_valid),
    .i_ac_ready         (i_cluster_ac_ready),
    .o_ac               (o_cluster_ac),
    .i_cr_valid         (i_cluster_cr_valid),
    .o_cr_ready         (o_cluster_cr_ready),
    .i_cr               (i_cluster_cr),
    .i_cd_valid         (i_cluster_cd_valid),
    .o_cd_ready         (o_cluster_cd_ready),
    .i_cd               (i_cluster_cd),
    .i_job_valid        (snoop_job_valid),
    .o_job_room         (snoop_room),
    .o_job_room_2       (snoop_room_2),
    .i_job              (snoop_job),
    .o_done_valid       (snoop_done_valid),
    .o_done             (snoop_done),
    .o_data_pending     (snoop_data_pending),
    .i_dvm_job_valid    (dvm_job_valid),
    .o_dvm_job_ready    (dvm_job_ready),
    .i_dvm_job          (dvm_job),
    .o_dvm_done_valid   (dvm_done_valid),
    .o_dvm_done         (dvm_done),
    .o_dvm_complete_cr  (dvm_complete_cr),
    .o_data_valid       (snoop_data_valid),
    .i_data_ready       (snoop_data_ready),
    .o_data             (snoop_data),
    .o_cluster_idle     (snoop_cluster_idle),
    .o_error_valid      (error_valid[ERR_SRC_SNOOP]),
    .o_error_count      (error_count[ERR_SRC_SNOOP]),
    .o_error            (error[ERR_SRC_SNOOP])
  );

  // ==========================================================================
  // Line data buffer
  // ==========================================================================

  sal_data_buffer #(
    .NUM_CLUSTERS        (NUM_CLUSTERS),
    .NUM_PORTS           (NUM_PORTS),
    .NUM_TRACKERS        (NUM_TRACKERS)
  ) u_data_buffer (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_clear_valid       (line_clear_valid),
    .i_clear_tracker     (line_clear_tracker),
    .i_w_write_valid     (w_write_valid),
    .o_w_write_ready     (w_write_ready),
    .i_w_write           (w_write),
    .o_write_done_valid  (write_done_valid),
    .o_write_done_tracker(write_done_tracker),
    .i_snoop_data_valid  (snoop_data_valid),
    .o_snoop_data_ready  (snoop_data_ready),
    .i_snoop_data        (snoop_data),
    .i_fill_valid        (fill_valid),
    .o_fill_ready        (fill_ready),
    .i_fill              (fill),
    .o_fill_pending      (fill_pending),
    .i_drain_valid       (drain_valid),
    .o_drain_ready       (drain_ready),
    .i_drain             (drain),
    .o_drain_data_valid  (drain_data_valid),
    .o_drain_data        (drain_data),
    .i_stream_valid      (stream_valid),
    .o_stream_ready      (stream_ready),
    .o_stream_room       (stream_room),
    .i_stream            (stream),
    .i_mbd_stream_valid  (mbd_stream_valid),
    .o_mbd_stream_ready  (mbd_stream_ready),
    .i_mbd_stream        (mbd_stream),
    .i_stream_final      (stream_final),
    .i_stream_error      (stream_error),
    .o_r_valid           (port_r_valid),
    .i_r_ready           (port_r_ready),
    .o_r                 (port_r),
    .o_read_done_valid   (read_done_valid),
    .o_read_done         (read_done)
  );

  // ==========================================================================
  // Memory ports
  // ==========================================================================

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_mem_port
    sal_mem_port #(
      .NUM_TRACKERS          (NUM_TRACKERS),
      .MEM_READ_IDS          (MEM_READ_IDS),
      .MEM_WRITE_IDS         (MEM_WRITE_IDS),
      .PORT_INDEX            (bank)
    ) u_mem_port (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_request_valid       (mem_request_valid[bank]),
      .o_request_ready       (mem_request_ready[bank]),
      .i_request             (mem_request[bank]),
      .o_read_done_valid     (mem_read_done_valid[bank]),
      .o_read_done           (mem_read_done[bank]),
      .o_write_done_valid    (mem_write_done_valid[bank]),
      .o_write_done          (mem_write_done[bank]),
      .o_write_posted_valid  (mem_write_posted_valid[bank]),
      .o_write_posted        (mem_write_posted[bank]),
      .o_posted_pending      (posted_pending[bank]),
      .o_posted_issue        (posted_issue[bank]),
      .o_posted_issue_tracker(posted_issue_tracker[bank]),
      .o_fill_valid          (fill_valid[bank]),
      .i_fill_ready          (fill_ready[bank]),
      .o_fill                (fill[bank]),
      .o_drain_valid         (drain_valid[bank]),
      .i_drain_ready         (drain_ready[bank]),
      .o_drain               (drain[bank]),
      .i_drain_data_valid    (drain_data_valid[bank]),
      .i_drain_data          (drain_data[bank]),
      .o_ar_valid            (o_mem_ar_valid[bank]),
      .i_ar_ready            (i_mem_ar_ready[bank]),
      .o_ar                  (o_mem_ar[bank]),
      .i_r_valid             (i_mem_r_valid[bank]),
      .o_r_ready             (o_mem_r_ready[bank]),
      .i_r                   (i_mem_r[bank]),
      .o_aw_valid            (o_mem_aw_valid[bank]),
      .i_aw_ready            (i_mem_aw_ready[bank]),
      .o_aw                  (o_mem_aw[bank]),
      .o_w_valid             (o_mem_w_valid[bank]),
      .i_w_ready             (i_mem_w_ready[bank]),
      .o_w                   (o_mem_w[bank]),
      .i_b_valid             (i_mem_b_valid[bank]),
      .o_b_ready             (o_mem_b_ready[bank]),
      .i_b                   (i_mem_b[bank]),
      .o_error_valid         (error_valid[ERR_SRC_MEM0+bank]),
      .o_error               (error[ERR_SRC_MEM0+bank])
    );
  end

  // ==========================================================================
  // Maintenance, barrier and DVM unit
  // ==========================================================================

  sal_mbd #(
    .NUM_CLUSTERS       (NUM_CLUSTERS),
    .NUM_PORTS          (NUM_PORTS),
    .NUM_TRACKERS       (NUM_TRACKERS),
    .MEM_WRITE_IDS      (MEM_WRITE_IDS)
  ) u_mbd (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_in_domain        (in_domain),
    .i_request_valid    (mbd_request_valid),
    .o_request_ready    (mbd_request_ready),
    .i_request          (mbd_request),
    .o_port_ready       (mbd_port_ready),
    .i_port_pending     (port_pending),
    .i_posted_owed      (posted_owed),
    .i_posted_pending   (posted_pending),
    .i_posted_issue     (posted_issue),
    .i_posted_issue_tracker (posted_issue_tracker),
    .i_read_done_valid  (read_done_valid),
    .i_read_done        (read_done),
    .o_dvm_job_valid    (dvm_job_valid),
    .i_dvm_job_ready    (dvm_job_ready),
    .o_dvm_job          (dvm_job),
    .i_dvm_done_valid   (dvm_done_valid),
    .i_dvm_done         (dvm_done),
    .i_dvm_complete_cr  (dvm_complete_cr),
    .o_stream_valid     (mbd_stream_valid),
    .i_stream_ready     (mbd_stream_ready),
    .i_stream_room      (stream_room),
    .o_stream           (mbd_stream),
    .o_b_valid          (mbd_b_valid),
    .i_b_ready          (mbd_b_ready),
    .o_b                (mbd_b),
    .i_b_sent           (mbd_b_sent),
    .o_cluster_busy     (mbd_cluster_busy),
    .o_error_valid      (error_valid[ERR_SRC_MBD]),
    .o_error_count      (error_count[ERR_SRC_MBD]),
    .o_error            (error[ERR_SRC_MBD])
  );

  // ==========================================================================
  // Register file
  // ==========================================================================

  // Ingress admits one request and a memory port takes one B per cycle, so
  // each of them reports at most one error a cycle
  assign error_count[ERR_SRC_INGRESS] = ERROR_COUNT_WIDTH'(error_valid[ERR_SRC_INGRESS]);
  assign error_count[ERR_SRC_MEM0]    = ERROR_COUNT_WIDTH'(error_valid[ERR_SRC_MEM0]);
  assign error_count[ERR_SRC_MEM1]    = ERROR_COUNT_WIDTH'(error_valid[ERR_SRC_MEM1]);

  sal_regs #(
    .NUM_CLUSTERS          (NUM_CLUSTERS),
    .NUM_IO_PORTS          (NUM_IO_PORTS),
    .NUM_TRACKERS          (NUM_TRACKERS),
    .SF_SETS               (SF_SETS),
    .SF_WAYS               (SF_WAYS)
  ) u_regs (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_apb_psel            (i_apb_psel),
    .i_apb_penable         (i_apb_penable),
    .i_apb_pwrite          (i_apb_pwrite),
    .i_apb_paddr           (i_apb_paddr),
    .i_apb_pwdata          (i_apb_pwdata),
    .o_apb_prdata          (o_apb_prdata),
    .o_apb_pready          (o_apb_pready),
    .o_apb_pslverr         (o_apb_pslverr),
    .o_interrupt           (o_interrupt),
    .o_broadcast_mode      (broadcast_mode),
    .o_coherence_enable    (coherence_enable),
    .o_in_domain           (in_domain),
    .i_port_idle           (ingress_port_idle),
    .i_cluster_tracker_busy(tracker_cluster_busy),
    .i_cluster_snoop_idle  (snoop_cluster_idle),
    .i_cluster_mbd_busy    (mbd_cluster_busy),
    .i_error_valid         (error_valid),
    .i_error_count         (error_count),
    .i_error               (error)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Output channels hold VALID and payload until taken
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_r_valid[port] && !port_r_ready[port] |=> port_r_valid[port] && $stable(port_r[port]))
    else $error("sal_home_node: R on port %0d changed before it was taken", port);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        port_b_valid[port] && !port_b_ready[port] |=> port_b_valid[port] && $stable(port_b[port]))
    else $error("sal_home_node: B on port %0d changed before it was taken", port);
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_cluster_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cluster_ac_valid[cluster] && !i_cluster_ac_ready[cluster]
        |=> o_cluster_ac_valid[cluster] && $stable(o_cluster_ac[cluster]))
    else $error("sal_home_node: AC to cluster %0d changed before it was taken", cluster);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_memory_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_ar_valid[bank] && !i_mem_ar_ready[bank] |=> o_mem_ar_valid[bank] && $stable(o_mem_ar[bank]))
    else $error("sal_home_node: memory AR %0d changed before it was taken", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_aw_valid[bank] && !i_mem_aw_ready[bank] |=> o_mem_aw_valid[bank] && $stable(o_mem_aw[bank]))
    else $error("sal_home_node: memory AW %0d changed before it was taken", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_w_valid[bank] && !i_mem_w_ready[bank] |=> o_mem_w_valid[bank] && $stable(o_mem_w[bank]))
    else $error("sal_home_node: memory W %0d changed before it was taken", bank);

    // Reads go to the port of their line interleave
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_mem_ar_valid[bank] |-> o_mem_ar[bank].addr[LINE_OFFSET_WIDTH] == 1'(bank))
    else $error("sal_home_node: memory AR %0d carries a line of the other port", bank);
  end

  // No requester transfer is accepted before the filter clear ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !filter_clear_done |-> !(|port_ar_ready) && !(|port_aw_ready) && !(|port_w_ready) &&
                             !(|o_cluster_cr_ready) && !(|o_cluster_cd_ready))
  else $error("sal_home_node: requester READY during the filter clear");
`endif

endmodule
