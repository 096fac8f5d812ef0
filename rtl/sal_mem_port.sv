// ============================================================================
// sal_mem_port.sv : AXI4 memory master for one line interleave
// ============================================================================

module sal_mem_port
  import sal_pkg::*;
#(
    parameter int NUM_TRACKERS  = 64,
    parameter int MEM_READ_IDS  = 32,
    parameter int MEM_WRITE_IDS = 16,
    parameter int PORT_INDEX    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_request_valid,
    output logic             o_request_ready,
    input  sal_mem_request_t i_request,

    output logic                               o_read_done_valid,
    output sal_mem_event_t                     o_read_done,
    output logic                               o_write_done_valid,
    output sal_mem_event_t                     o_write_done,
    output logic                               o_write_posted_valid,
    output sal_mem_event_t                     o_write_posted,
    output logic           [MEM_WRITE_IDS-1:0] o_posted_pending,
    output logic           [MEM_WRITE_IDS-1:0] o_posted_issue,
    output logic           [TRACKER_WIDTH-1:0] o_posted_issue_tracker,

    output logic           o_fill_valid,
    input  logic           i_fill_ready,
    output sal_fill_data_t o_fill,

    output logic               o_drain_valid,
    input  logic               i_drain_ready,
    output sal_drain_request_t o_drain,
    input  logic               i_drain_data_valid,
    input  sal_drain_data_t    i_drain_data,

    output logic        o_ar_valid,
    input  logic        i_ar_ready,
    output sal_mem_ar_t o_ar,
    input  logic        i_r_valid,
    output logic        o_r_ready,
    input  sal_mem_r_t  i_r,
    output logic        o_aw_valid,
    input  logic        i_aw_ready,
    output sal_mem_aw_t o_aw,
    output logic        o_w_valid,
    input  logic        i_w_ready,
    output sal_mem_w_t  o_w,
    input  logic        i_b_valid,
    output logic        o_b_ready,
    input  sal_mem_b_t  i_b,

    output logic       o_error_valid,
    output sal_error_t o_error
);

  // A tracker has at most one memory read outstanding, so IDs beyond the
  // tracker count would never be used.
  localparam int READ_IDS = MEM_READ_IDS < NUM_TRACKERS ? MEM_READ_IDS : NUM_TRACKERS;
  localparam int READ_ID_WIDTH = READ_IDS > 1 ? $clog2(READ_IDS) : 1;
  localparam int WRITE_ID_WIDTH = MEM_WRITE_IDS > 1 ? $clog2(MEM_WRITE_IDS) : 1;
  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int REQUEST_SLOTS = 4;
  localparam int WRITE_JOBS = 4;
  localparam int W_DEPTH = 4;
  localparam int W_COUNT_WIDTH = $clog2(W_DEPTH + 1);
  localparam int AW_AHEAD_WIDTH = $clog2(WRITE_JOBS + 2);

  typedef struct packed {
    logic [INDEX_WIDTH-1:0] tracker;
    logic [BEAT_WIDTH-1:0]  first_beat;
    logic [BEAT_WIDTH-1:0]  last_beat;
    logic                   full;
  } write_job_t;

  // Lowest free ID as a one-hot vector and its index
  function automatic logic [READ_IDS-1:0] lowest_read(input logic [READ_IDS-1:0] free);
    return free & (~free + 1'b1);
  endfunction

  function automatic logic [MEM_WRITE_IDS-1:0] lowest_write(input logic [MEM_WRITE_IDS-1:0] free);
    return free & (~free + 1'b1);
  endfunction

  function automatic logic [READ_ID_WIDTH-1:0] read_index(input logic [READ_IDS-1:0] onehot);
    logic [READ_ID_WIDTH-1:0] index;
    index = '0;
    for (int id = 0; id < READ_IDS; id++) begin
      index |= onehot[id] ? READ_ID_WIDTH'(id) : '0;
    end
    return index;
  endfunction

  function automatic logic [WRITE_ID_WIDTH-1:0] write_index(input logic [MEM_WRITE_IDS-1:0] onehot);
    logic [WRITE_ID_WIDTH-1:0] index;
    index = '0;
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      index |= onehot[id] ? WRITE_ID_WIDTH'(id) : '0;
    end
    return index;
  endfunction

  // Unused counts of the shared FIFOs are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ==========================================================================
  // Request queue
  // ==========================================================================

  logic                                                      write_room;
  logic                                                      read_room;
  logic                                                      issue_read;
  logic                                                      issue_write;
  // Line bit 0 is the port's own, and a read needs only its tracker and line
  /* verilator lint_off UNUSEDSIGNAL */
  sal_mem_request_t                                          read_request;
  sal_mem_request_t                                          write_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [MEM_WRITE_IDS-1:0]                      write_live_r;
  logic             [MEM_WRITE_IDS-1:0]                      write_retire;
  logic             [MEM_WRITE_IDS-1:0]                      write_grant;
  logic             [MEM_WRITE_IDS-1:0][LINE_ADDR_WIDTH-1:1] write_line_r;
  logic             [MEM_WRITE_IDS-1:0]                      write_posted_r;
  logic             [MEM_WRITE_IDS-1:0][    INDEX_WIDTH-1:0] write_tracker_r;

  sal_mem_queue #(
      .MEM_WRITE_IDS(MEM_WRITE_IDS),
      .SLOTS        (REQUEST_SLOTS),
      .PORT_INDEX   (PORT_INDEX)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_request_valid(i_request_valid),
      .o_request_ready(o_request_ready),
      .i_request      (i_request),
      .i_write_live   (write_live_r),
      .i_write_line   (write_line_r),
      .i_write_retire (write_retire),
      .i_write_grant  (write_grant),
      .i_read_room    (read_room),
      .i_write_room   (write_room),
      .o_issue_read   (issue_read),
      .o_read         (read_request),
      .o_issue_write  (issue_write),
      .o_write        (write_request)
  );

  // ==========================================================================
  // ID allocation
  // ==========================================================================

  logic [      READ_IDS-1:0] read_live_r;
  logic [      READ_IDS-1:0] read_grant;
  logic [ READ_ID_WIDTH-1:0] read_id;
  logic [WRITE_ID_WIDTH-1:0] write_id;
  logic                      ar_free;
  logic                      aw_free;
  logic                      job_room;
  logic                      order_room;

  assign read_grant       = lowest_read(~read_live_r);
  assign write_grant      = lowest_write(~write_live_r);
  assign read_id          = read_index(read_grant);
  assign write_id         = write_index(write_grant);
  assign ar_free          = !o_ar_valid || i_ar_ready;
  assign aw_free          = !o_aw_valid || i_aw_ready;
  assign read_room        = ar_free && read_grant != '0;
  assign write_room       = aw_free && write_grant != '0 && job_room && order_room;

  assign o_posted_pending = write_live_r & write_posted_r;

  // Write ID and tracker of each posted write as it takes its ID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_posted_issue <= '0;
    end else begin
      o_posted_issue <= issue_write && write_request.posted ? write_grant : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_write) begin
      o_posted_issue_tracker <= write_request.tracker;
    end
  end

  // ==========================================================================
  // AR and AW registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ar_valid <= 1'b0;
      o_aw_valid <= 1'b0;
    end else begin
      if (issue_read) begin
        o_ar_valid <= 1'b1;
      end else if (i_ar_ready) begin
        o_ar_valid <= 1'b0;
      end
      if (issue_write) begin
        o_aw_valid <= 1'b1;
      end else if (i_aw_ready) begin
        o_aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_read) begin
      o_ar.id    <= MEM_ID_WIDTH'(read_id);
      o_ar.addr  <= {read_request.line[LINE_ADDR_WIDTH-1:1], 1'(PORT_INDEX),
                     LINE_OFFSET_WIDTH'(0)};
      o_ar.len   <= 8'(BEATS_PER_LINE - 1);
      o_ar.size  <= SIZE_16B;
      o_ar.burst <= BURST_INCR;
    end
    if (issue_write) begin
      o_aw.id <= MEM_ID_WIDTH'(write_id);
      o_aw.addr <= {
        write_request.line[LINE_ADDR_WIDTH-1:1], 1'(PORT_INDEX), write_request.first_beat, 4'b0
      };
      o_aw.len <= 8'(write_request.last_beat - write_request.first_beat);
      o_aw.size <= SIZE_16B;
      o_aw.burst <= BURST_INCR;
    end
  end

  // ==========================================================================
  // Read ID table and fills
  // ==========================================================================

  // BREADY stays low through reset and rises on the first edge after
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  logic       [     READ_IDS-1:0][INDEX_WIDTH-1:0] read_tracker_r;
  logic       [     READ_IDS-1:0][ BEAT_WIDTH-1:0] read_beat_r;
  logic       [     READ_IDS-1:0]                  read_error_r;
  logic                                            r_head_valid;
  sal_mem_r_t                                      r_head;
  logic       [READ_ID_WIDTH-1:0]                  r_id;
  logic                                            r_error;
  logic                                            fill_taken;
  logic       [     READ_IDS-1:0]                  read_retire;

  // RREADY comes from the skid register alone, never from the fill grant
  sal_skid_buffer #(
      .T(sal_mem_r_t)
  ) u_r_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid),
      .o_ready(o_r_ready),
      .i_data (i_r),
      .o_valid(r_head_valid),
      .i_ready(i_fill_ready),
      .o_data (r_head)
  );

  assign r_id           = r_head.id[READ_ID_WIDTH-1:0];
  assign r_error        = r_head.resp != RESP_OKAY && r_head.resp != RESP_EXOKAY;
  assign fill_taken     = r_head_valid && i_fill_ready;

  assign o_fill_valid   = r_head_valid;
  assign o_fill.tracker = TRACKER_WIDTH'(read_tracker_r[r_id]);
  assign o_fill.beat    = read_beat_r[r_id];
  assign o_fill.data    = r_head.data;
  assign o_fill.error   = r_error;
  assign o_fill.last    = r_head.last;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      read_retire[id] = fill_taken && r_head.last && r_id == READ_ID_WIDTH'(id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_live_r       <= '0;
      read_beat_r       <= '0;
      read_error_r      <= '0;
      o_read_done_valid <= 1'b0;
    end else begin
      o_read_done_valid <= fill_taken && r_head.last;
      if (fill_taken) begin
        read_beat_r[r_id]  <= r_head.last ? '0 : read_beat_r[r_id] + 1'b1;
        read_error_r[r_id] <= !r_head.last && (read_error_r[r_id] || r_error);
      end
      read_live_r <= (read_live_r & ~read_retire) | (issue_read ? read_grant : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < READ_IDS; id++) begin
      if (issue_read && read_grant[id]) begin
        read_tracker_r[id] <= read_request.tracker[INDEX_WIDTH-1:0];
      end
    end
    if (fill_taken && r_head.last) begin
      o_read_done.tracker <= TRACKER_WIDTH'(read_tracker_r[r_id]);
      o_read_done.error   <= read_error_r[r_id] || r_error;
    end
  end

  // ==========================================================================
  // Drain sequencer
  // ==========================================================================

  logic                           job_valid;
  write_job_t                     job_head;
  write_job_t                     job_entry;
  logic                           job_pop;
  logic                           drain_active_r;
  logic       [   BEAT_WIDTH-1:0] drain_beat_r;
  logic       [   BEAT_WIDTH-1:0] drain_beat;
  logic                           drain_taken;
  logic       [W_COUNT_WIDTH-1:0] drain_inflight_r;
  logic       [W_COUNT_WIDTH-1:0] w_count;
  logic                           w_room;

  assign job_entry.tracker    = write_request.tracker[INDEX_WIDTH-1:0];
  assign job_entry.first_beat = write_request.first_beat;
  assign job_entry.last_beat  = write_request.last_beat;
  assign job_entry.full       = write_request.full;

  sal_fifo #(
      .T    (write_job_t),
      .DEPTH(WRITE_JOBS)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_write),
      .o_ready(job_room),
      .i_data (job_entry),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_head),
      .o_count()
  );

  // Drains are requested only while the W FIFO has room for their data
  assign w_room          = 32'(w_count) + 32'(drain_inflight_r) < W_DEPTH;
  assign drain_beat      = drain_active_r ? drain_beat_r : job_head.first_beat;
  assign o_drain_valid   = job_valid && w_room;
  assign o_drain.tracker = TRACKER_WIDTH'(job_head.tracker);
  assign o_drain.beat    = drain_beat;
  assign o_drain.full    = job_head.full;
  assign drain_taken     = o_drain_valid && i_drain_ready;
  assign job_pop         = drain_taken && drain_beat == job_head.last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_active_r   <= 1'b0;
      drain_beat_r     <= '0;
      drain_inflight_r <= '0;
    end else begin
      if (drain_taken) begin
        drain_active_r <= !job_pop;
        drain_beat_r   <= drain_beat + 1'b1;
      end
      drain_inflight_r <= drain_inflight_r + W_COUNT_WIDTH'(drain_taken) -
                          W_COUNT_WIDTH'(i_drain_data_valid);
    end
  end

  // ==========================================================================
  // W channel
  // ==========================================================================

  logic       tag_valid;
  logic       tag_last;
  sal_mem_w_t w_entry;
  logic       w_head_valid;
  sal_mem_w_t w_head;
  logic       w_push;
  logic       w_pop;
  logic       w_taken;
  logic       w_last_taken;

  sal_fifo #(
      .T    (logic),
      .DEPTH(W_DEPTH)
  ) u_tag_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(drain_taken),
      .o_ready(),
      .i_data (job_pop),
      .o_valid(tag_valid),
      .i_ready(i_drain_data_valid),
      .o_data (tag_last),
      .o_count()
  );

  assign w_entry.data = i_drain_data.data;
  assign w_entry.strb = i_drain_data.strb;
  assign w_entry.last = tag_last;

  // W is driven from the FIFO alone, so a drained beat waits one cycle
  // there. Four entries cover the two-cycle line buffer read and that cycle
  // at one beat per cycle.
  assign o_w    = w_head;
  assign w_pop  = w_taken;
  assign w_push = i_drain_data_valid;

  sal_fifo #(
      .T    (sal_mem_w_t),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_push),
      .o_ready(),
      .i_data (w_entry),
      .o_valid(w_head_valid),
      .i_ready(w_pop),
      .o_data (w_head),
      .o_count(w_count)
  );

  // W beats go out as soon as they are drained, without waiting for AWREADY,
  // because a slave may hold AWREADY until it sees WVALID. A write is posted
  // once both its AW and its last W beat have been taken, and since each
  // channel takes at most one write per cycle, so does the posted event.
  logic [AW_AHEAD_WIDTH-1:0] aw_ahead_r;
  logic [AW_AHEAD_WIDTH-1:0] w_ahead_r;
  logic                      aw_taken;
  logic                      aw_done;
  logic                      w_done;
  logic                      write_posted;

  assign aw_taken     = o_aw_valid && i_aw_ready;
  assign o_w_valid    = w_head_valid;
  assign w_taken      = o_w_valid && i_w_ready;
  assign w_last_taken = w_taken && o_w.last;
  assign aw_done      = aw_taken || aw_ahead_r != '0;
  assign w_done       = w_last_taken || w_ahead_r != '0;
  assign write_posted = aw_done && w_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ahead_r <= '0;
      w_ahead_r  <= '0;
    end else begin
      aw_ahead_r <= aw_ahead_r + AW_AHEAD_WIDTH'(aw_taken) - AW_AHEAD_WIDTH'(write_posted);
      w_ahead_r  <= w_ahead_r + AW_AHEAD_WIDTH'(w_last_taken) - AW_AHEAD_WIDTH'(write_posted);
    end
  end

  // Write IDs in AW order, to name the write whose W beats are leaving
  logic                      order_valid;
  logic [WRITE_ID_WIDTH-1:0] order_id;

  sal_fifo #(
      .T    (logic [WRITE_ID_WIDTH-1:0]),
      .DEPTH(WRITE_JOBS)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_write),
      .o_ready(order_room),
      .i_data (write_id),
      .o_valid(order_valid),
      .i_ready(write_posted),
      .o_data (order_id),
      .o_count()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_posted_valid <= 1'b0;
    end else begin
      o_write_posted_valid <= write_posted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_posted) begin
      o_write_posted.tracker <= TRACKER_WIDTH'(write_tracker_r[order_id]);
      o_write_posted.error   <= 1'b0;
    end
  end

  // ==========================================================================
  // Write ID table and B
  // ==========================================================================

  logic [WRITE_ID_WIDTH-1:0] b_id;
  logic [WRITE_ID_WIDTH-1:0] b_id_r;
  logic                      b_error;
  logic                      b_taken;

  assign o_b_ready = active_r;
  assign b_taken   = i_b_valid && active_r;
  assign b_id      = i_b.id[WRITE_ID_WIDTH-1:0];
  assign b_error   = i_b.resp != RESP_OKAY && i_b.resp != RESP_EXOKAY;

  always_comb begin
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      write_retire[id] = b_taken && b_id == WRITE_ID_WIDTH'(id);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_live_r       <= '0;
      o_write_done_valid <= 1'b0;
      o_error_valid      <= 1'b0;
    end else begin
      write_live_r       <= (write_live_r & ~write_retire) | (issue_write ? write_grant : '0);
      o_write_done_valid <= b_taken && !write_posted_r[b_id];
      o_error_valid      <= b_taken && write_posted_r[b_id] && b_error;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      if (issue_write && write_grant[id]) begin
        write_posted_r[id]  <= write_request.posted;
        write_line_r[id]    <= write_request.line[LINE_ADDR_WIDTH-1:1];
        write_tracker_r[id] <= write_request.tracker[INDEX_WIDTH-1:0];
      end
    end
    if (b_taken) begin
      o_write_done.tracker <= TRACKER_WIDTH'(write_tracker_r[b_id]);
      o_write_done.error   <= b_error;
    end
  end

  // Posted data is written on the home's own behalf, so no requester port or
  // opcode applies, and the memory port number goes in the port field. The
  // line is read from the table in the cycle after the B, which is before a
  // new write can take the freed ID and overwrite it.
  always_ff @(posedge i_clk) begin
    if (b_taken) begin
      b_id_r <= b_id;
    end
  end

  assign o_error.kind   = ERR_POSTED_WRITE;
  assign o_error.port   = PORT_WIDTH'(PORT_INDEX);
  assign o_error.opcode = sal_opcode_e'('0);
  assign o_error.addr   = {write_line_r[b_id_r], 1'(PORT_INDEX), LINE_OFFSET_WIDTH'(0)};

  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_posted_issue != '0 |-> $onehot(
      o_posted_issue
  ) && (o_posted_issue & o_posted_pending) != '0)
  else $error("sal_mem_port %0d: posted write issue that is not one pending ID", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid && !o_request_ready |=> i_request_valid && $stable(
      i_request
  ))
  else $error("sal_mem_port %0d: request changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid && i_request.is_write |-> i_request.first_beat <= i_request.last_beat)
  else $error("sal_mem_port %0d: write beats out of order", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> 32'(i_request.tracker) < NUM_TRACKERS)
  else $error("sal_mem_port %0d: tracker out of range", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ))
  else $error("sal_mem_port %0d: AR changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ))
  else $error("sal_mem_port %0d: AW changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ))
  else $error("sal_mem_port %0d: W changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ))
  else $error("sal_mem_port %0d: fill changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain
  ))
  else $error("sal_mem_port %0d: drain changed before it was taken", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_head_valid |-> read_live_r[r_id] && 32'(r_head.id) < READ_IDS)
  else
    $error("sal_mem_port %0d: R beat for ID %0d with no read outstanding", PORT_INDEX, r_head.id);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_head_valid |-> r_head.last == (read_beat_r[r_id] == BEAT_WIDTH'(BEATS_PER_LINE - 1)))
  else $error("sal_mem_port %0d: R burst length is not one line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> write_live_r[b_id] && 32'(i_b.id) < MEM_WRITE_IDS)
  else $error("sal_mem_port %0d: B for ID %0d with no write outstanding", PORT_INDEX, i_b.id);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_data_valid |-> tag_valid)
  else $error("sal_mem_port %0d: drain data with no drain outstanding", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_taken |-> order_valid)
  else $error("sal_mem_port %0d: W beat with no write in order", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_posted |-> order_valid)
  else $error("sal_mem_port %0d: write posted with no write in order", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_ahead_r == '0 || w_ahead_r == '0)
  else $error("sal_mem_port %0d: AW and W both ahead of the posted writes", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_ahead_r <= AW_AHEAD_WIDTH'(1))
  else $error("sal_mem_port %0d: W ran ahead of more than one AW", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_push |-> 32'(w_count) < W_DEPTH)
  else $error("sal_mem_port %0d: W FIFO overflow", PORT_INDEX);

  // Same-line order: a live write never shares its line with another live write
  for (genvar first = 0; first < MEM_WRITE_IDS; first++) begin : g_line_checks
    for (genvar second = first + 1; second < MEM_WRITE_IDS; second++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(write_live_r[first] && write_live_r[second] &&
          write_line_r[first] == write_line_r[second]))
      else $error("sal_mem_port %0d: two writes live on one line", PORT_INDEX);
    end
  end
`endif

endmodule
