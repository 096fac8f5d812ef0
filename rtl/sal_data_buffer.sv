// ============================================================================
// sal_data_buffer.sv : line data buffer with merges and streams
// ============================================================================

module sal_data_buffer
  import sal_pkg::*;
#(
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7,
    parameter int NUM_TRACKERS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_clear_valid,
    input logic [TRACKER_WIDTH-1:0] i_clear_tracker,

    input  logic              [NUM_PORTS-1:0]                    i_w_write_valid,
    output logic              [NUM_PORTS-1:0]                    o_w_write_ready,
    input  sal_buffer_write_t [NUM_PORTS-1:0]                    i_w_write,
    output logic              [NUM_PORTS-1:0]                    o_write_done_valid,
    output logic              [NUM_PORTS-1:0][TRACKER_WIDTH-1:0] o_write_done_tracker,

    input  logic            [NUM_CLUSTERS-1:0] i_snoop_data_valid,
    output logic            [NUM_CLUSTERS-1:0] o_snoop_data_ready,
    input  sal_snoop_data_t [NUM_CLUSTERS-1:0] i_snoop_data,

    input  logic           [1:0] i_fill_valid,
    output logic           [1:0] o_fill_ready,
    input  sal_fill_data_t [1:0] i_fill,
    output logic [NUM_TRACKERS-1:0] o_fill_pending,

    input  logic               [1:0] i_drain_valid,
    output logic               [1:0] o_drain_ready,
    input  sal_drain_request_t [1:0] i_drain,
    output logic               [1:0] o_drain_data_valid,
    output sal_drain_data_t    [1:0] o_drain_data,

    input  logic                                i_stream_valid,
    output logic                                o_stream_ready,
    output logic             [   NUM_PORTS-1:0] o_stream_room,
    input  sal_read_stream_t                    i_stream,
    input  logic                                i_mbd_stream_valid,
    output logic                                o_mbd_stream_ready,
    input  sal_read_stream_t                    i_mbd_stream,
    input  logic             [NUM_TRACKERS-1:0] i_stream_final,
    input  logic             [NUM_TRACKERS-1:0] i_stream_error,

    output logic           [NUM_PORTS-1:0] o_r_valid,
    input  logic           [NUM_PORTS-1:0] i_r_ready,
    output sal_r_t         [NUM_PORTS-1:0] o_r,
    output logic           [NUM_PORTS-1:0] o_read_done_valid,
    output sal_read_done_t [NUM_PORTS-1:0] o_read_done
);

  localparam int NUM_BANKS = BEATS_PER_LINE;
  localparam int NUM_FILLS = 2;
  localparam int NUM_DRAINS = 2;
  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int STREAM_DEPTH = 4;

  // Writers: W ports, then snoop data, then fills
  localparam int SNOOP_BASE = NUM_PORTS;
  localparam int FILL_BASE = NUM_PORTS + NUM_CLUSTERS;
  localparam int NUM_WRITERS = NUM_PORTS + NUM_CLUSTERS + NUM_FILLS;

  // Readers: R streams, then drains
  localparam int DRAIN_BASE = NUM_PORTS;
  localparam int NUM_READERS = NUM_PORTS + NUM_DRAINS;
  localparam int DRAIN_DEPTH = 2;

  typedef logic [STRB_WIDTH-1:0] byte_mask_t;
  typedef logic [INDEX_WIDTH-1:0] index_t;

  // Counts and grant indexes of the shared blocks are not needed here
  /* verilator lint_off PINCONNECTEMPTY */

  function automatic logic [DATA_WIDTH-1:0] expand_mask(input byte_mask_t mask);
    logic [DATA_WIDTH-1:0] bits;
    for (int byte_index = 0; byte_index < STRB_WIDTH; byte_index++) begin
      bits[byte_index*8+:8] = {8{mask[byte_index]}};
    end
    return bits;
  endfunction

  // ==========================================================================
  // Line state flags
  // ==========================================================================

  // Byte-valid is not reset because every allocation clears it first. It is
  // held per bank so that each bank looks up only its own rows.
  byte_mask_t [NUM_TRACKERS-1:0]                 byte_valid_r   [   NUM_BANKS];
  logic       [   NUM_BANKS-1:0]                 beat_written_r [NUM_TRACKERS];
  logic       [   NUM_BANKS-1:0]                 beat_error_r   [NUM_TRACKERS];
  logic       [NUM_TRACKERS-1:0]                 pass_dirty_r;

  // ==========================================================================
  // Slot owners
  // ==========================================================================

  // Each side of a bank has one owner per cycle, and a client owns bank b
  // one cycle after it owns bank b - 1. A client that takes one beat per
  // cycle in increasing order therefore keeps its slots for a whole burst.
  logic [NUM_WRITERS-1:0] write_ring_r;
  logic [NUM_WRITERS-1:0] write_ring_nxt;
  logic [NUM_READERS-1:0] read_ring_r;

  assign write_ring_nxt = {write_ring_r[NUM_WRITERS-2:0], write_ring_r[NUM_WRITERS-1]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ring_r <= NUM_WRITERS'(1);
      read_ring_r  <= NUM_READERS'(1);
    end else begin
      write_ring_r <= write_ring_nxt;
      read_ring_r  <= {read_ring_r[NUM_READERS-2:0], read_ring_r[NUM_READERS-1]};
    end
  end

  function automatic logic [NUM_WRITERS-1:0] write_owner(input logic [NUM_WRITERS-1:0] ring,
                                                         input int bank);
    logic [NUM_WRITERS-1:0] owner;
    for (int writer = 0; writer < NUM_WRITERS; writer++) begin
      owner[writer] = ring[(writer+bank)%NUM_WRITERS];
    end
    return owner;
  endfunction

  function automatic logic [NUM_READERS-1:0] read_owner(input logic [NUM_READERS-1:0] ring,
                                                        input int bank);
    logic [NUM_READERS-1:0] owner;
    for (int reader = 0; reader < NUM_READERS; reader++) begin
      owner[reader] = ring[(reader+bank)%NUM_READERS];
    end
    return owner;
  endfunction

  // ==========================================================================
  // Writer table
  // ==========================================================================

  // Write grants are decided one cycle ahead and leave flops, so they serve
  // as READY. W and snoop data beats stay on their inputs until taken, so
  // only their request is registered. A writer taken on a beat other than its
  // last asks for the next bank at once, since its bursts count up. Fill
  // beats are registered whole, because memory may interleave the beats of
  // two reads.
  logic       [ NUM_WRITERS-1:0]                 writer_valid;
  index_t     [ NUM_WRITERS-1:0]                 writer_tracker;
  logic       [ NUM_WRITERS-1:0][BEAT_WIDTH-1:0] writer_beat;
  logic       [ NUM_WRITERS-1:0][DATA_WIDTH-1:0] writer_data;
  logic       [ NUM_WRITERS-1:0]                 writer_last;
  logic       [ NUM_WRITERS-1:0]                 writer_request;
  index_t     [ NUM_WRITERS-1:0]                 writer_request_tracker;
  logic       [ NUM_WRITERS-1:0]                 writer_granted;
  logic       [ NUM_WRITERS-1:0]                 writer_taken;
  logic       [ NUM_WRITERS-1:0]                 writer_request_nxt;
  logic       [ NUM_WRITERS-1:0][BEAT_WIDTH-1:0] writer_request_beat_nxt;
  logic       [ NUM_WRITERS-1:0]                 writer_borrow_nxt;
  logic       [   NUM_FILLS-1:0]                 fill_valid_nxt;

  logic       [   FILL_BASE-1:0]                 request_valid_r;
  index_t     [   FILL_BASE-1:0]                 request_tracker_r;
  logic       [   FILL_BASE-1:0][BEAT_WIDTH-1:0] request_beat_r;
  logic       [   NUM_FILLS-1:0]                 fill_valid_r;
  sal_fill_data_t [NUM_FILLS-1:0]                fill_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      writer_valid[port]   = i_w_write_valid[port];
      writer_tracker[port] = i_w_write[port].tracker[INDEX_WIDTH-1:0];
      writer_beat[port]    = i_w_write[port].beat;
      writer_data[port]    = i_w_write[port].data;
      writer_last[port]    = i_w_write[port].last;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      writer_valid[SNOOP_BASE+cluster]   = i_snoop_data_valid[cluster];
      writer_tracker[SNOOP_BASE+cluster] = i_snoop_data[cluster].tracker[INDEX_WIDTH-1:0];
      writer_beat[SNOOP_BASE+cluster]    = i_snoop_data[cluster].beat;
      writer_data[SNOOP_BASE+cluster]    = i_snoop_data[cluster].data;
      writer_last[SNOOP_BASE+cluster]    = i_snoop_data[cluster].last;
    end
    for (int fill = 0; fill < NUM_FILLS; fill++) begin
      writer_valid[FILL_BASE+fill]   = fill_valid_r[fill];
      writer_tracker[FILL_BASE+fill] = fill_r[fill].tracker[INDEX_WIDTH-1:0];
      writer_beat[FILL_BASE+fill]    = fill_r[fill].beat;
      writer_data[FILL_BASE+fill]    = fill_r[fill].data;
      writer_last[FILL_BASE+fill]    = fill_r[fill].last;
    end

    for (int writer = 0; writer < FILL_BASE; writer++) begin
      writer_request[writer]         = request_valid_r[writer];
      writer_request_tracker[writer] = request_tracker_r[writer];
    end
    for (int writer = FILL_BASE; writer < NUM_WRITERS; writer++) begin
      writer_request[writer]         = writer_valid[writer];
      writer_request_tracker[writer] = writer_tracker[writer];
    end
  end

  assign writer_taken = writer_granted & writer_valid;

  // Requests of the next cycle. A client refused a slot in one cycle asks
  // only its own slots in the next, until it is granted. A burst taken one
  // beat per cycle then waits at most once, for its own slot, and keeps its
  // own slots after that.
  always_comb begin
    for (int writer = 0; writer < FILL_BASE; writer++) begin
      writer_request_nxt[writer] = writer_taken[writer] ? !writer_last[writer] :
                                                          writer_valid[writer];
      writer_request_beat_nxt[writer] = writer_beat[writer] + BEAT_WIDTH'(writer_taken[writer]);
    end
    for (int fill = 0; fill < NUM_FILLS; fill++) begin
      fill_valid_nxt[fill] = o_fill_ready[fill] ? i_fill_valid[fill] : fill_valid_r[fill];
      writer_request_nxt[FILL_BASE+fill] = fill_valid_nxt[fill];
      writer_request_beat_nxt[FILL_BASE+fill] = o_fill_ready[fill] ? i_fill[fill].beat :
                                                                     fill_r[fill].beat;
    end
    writer_borrow_nxt = ~(writer_request & ~writer_granted);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= '0;
      fill_valid_r    <= '0;
    end else begin
      request_valid_r <= writer_request_nxt[FILL_BASE-1:0];
      fill_valid_r    <= fill_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int writer = 0; writer < FILL_BASE; writer++) begin
      request_tracker_r[writer] <= writer_tracker[writer];
      request_beat_r[writer]    <= writer_request_beat_nxt[writer];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int fill = 0; fill < NUM_FILLS; fill++) begin
      if (o_fill_ready[fill]) begin
        fill_r[fill] <= i_fill[fill];
      end
    end
  end

  assign o_w_write_ready    = writer_granted[NUM_PORTS-1:0];
  assign o_snoop_data_ready = writer_granted[SNOOP_BASE+:NUM_CLUSTERS];
  assign o_fill_ready       = ~fill_valid_r | writer_granted[FILL_BASE+:NUM_FILLS];

  // The memory port counts a fill beat as done when it enters its register
  // here, which can be cycles before it reaches its bank. Its tracker is
  // reported busy until then, so that the row is not cleared for a new
  // allocation ahead of the stale write.
  always_comb begin
    o_fill_pending = '0;
    for (int fill = 0; fill < NUM_FILLS; fill++) begin
      if (fill_valid_r[fill]) begin
        o_fill_pending[fill_r[fill].tracker[INDEX_WIDTH-1:0]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Readers
  // ==========================================================================

  logic   [NUM_READERS-1:0]                    reader_valid;
  index_t [NUM_READERS-1:0]                    reader_tracker;
  logic   [NUM_READERS-1:0][   BEAT_WIDTH-1:0] reader_beat;
  logic   [NUM_READERS-1:0]                    reader_granted;

  logic   [  NUM_PORTS-1:0]                    stream_read_request;
  logic   [  NUM_PORTS-1:0][TRACKER_WIDTH-1:0] fetch_tracker;
  logic   [  NUM_PORTS-1:0][   BEAT_WIDTH-1:0] fetch_beat;

  // A drain request is read at once when its bank is free and waits in a
  // queue of two otherwise, so its READY is a flop and a drain still takes
  // one beat per cycle
  logic               [NUM_DRAINS-1:0] drain_queued;
  sal_drain_request_t [NUM_DRAINS-1:0] drain_queue_head;
  logic               [NUM_DRAINS-1:0] drain_head_valid;
  sal_drain_request_t [NUM_DRAINS-1:0] drain_head;
  logic               [NUM_DRAINS-1:0] drain_push;
  logic               [NUM_DRAINS-1:0] drain_pop;

  for (genvar drain = 0; drain < NUM_DRAINS; drain++) begin : g_drain_queue
    assign drain_head_valid[drain] = drain_queued[drain] || i_drain_valid[drain];
    assign drain_head[drain] = drain_queued[drain] ? drain_queue_head[drain] : i_drain[drain];
    assign drain_pop[drain] = drain_queued[drain] && reader_granted[DRAIN_BASE+drain];
    assign drain_push[drain] = i_drain_valid[drain] &&
        (drain_queued[drain] || !reader_granted[DRAIN_BASE+drain]);

    sal_fifo #(
        .T    (sal_drain_request_t),
        .DEPTH(DRAIN_DEPTH)
    ) u_drain_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(drain_push[drain]),
        .o_ready(o_drain_ready[drain]),
        .i_data (i_drain[drain]),
        .o_valid(drain_queued[drain]),
        .i_ready(drain_pop[drain]),
        .o_data (drain_queue_head[drain]),
        .o_count()
    );
  end

  logic [NUM_READERS-1:0] reader_refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_refused_r <= '0;
    end else begin
      reader_refused_r <= reader_valid & ~reader_granted;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      reader_valid[port]   = stream_read_request[port];
      reader_tracker[port] = fetch_tracker[port][INDEX_WIDTH-1:0];
      reader_beat[port]    = fetch_beat[port];
    end
    for (int drain = 0; drain < NUM_DRAINS; drain++) begin
      reader_valid[DRAIN_BASE+drain]   = drain_head_valid[drain];
      reader_tracker[DRAIN_BASE+drain] = drain_head[drain].tracker[INDEX_WIDTH-1:0];
      reader_beat[DRAIN_BASE+drain]    = drain_head[drain].beat;
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic       [NUM_BANKS-1:0]                  bank_write_valid;
  logic       [NUM_BANKS-1:0]                  bank_write_is_data;
  index_t     [NUM_BANKS-1:0]                  bank_write_tracker;
  logic       [NUM_BANKS-1:0][ DATA_WIDTH-1:0] bank_write_data;
  byte_mask_t [NUM_BANKS-1:0]                  bank_write_strb;
  byte_mask_t [NUM_BANKS-1:0]                  bank_write_mask;
  logic       [NUM_BANKS-1:0]                  bank_write_error;
  logic       [NUM_BANKS-1:0]                  bank_write_hold;
  logic       [NUM_BANKS-1:0]                  bank_write_pass_dirty;
  logic       [NUM_BANKS-1:0]                  bank_data_write_valid;
  logic       [NUM_BANKS-1:0][NUM_WRITERS-1:0] write_grant;
  logic       [NUM_BANKS-1:0]                  bank_read_valid;
  logic       [NUM_BANKS-1:0]                  bank_read_valid_r;
  index_t     [NUM_BANKS-1:0]                  bank_read_tracker;
  logic       [NUM_BANKS-1:0][NUM_READERS-1:0] read_grant;
  logic       [NUM_BANKS-1:0][ DATA_WIDTH-1:0] bank_read_data;
  logic       [NUM_BANKS-1:0][ DATA_WIDTH-1:0] bank_out_data;
  byte_mask_t [NUM_BANKS-1:0]                  bank_read_strb_r;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic       [NUM_WRITERS-1:0] write_request;
    logic       [NUM_READERS-1:0] read_request;
    byte_mask_t                   valid_bytes;

    // Write arbitration for the next cycle
    always_comb begin
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        write_request[writer] = writer_request_nxt[writer] &&
            writer_request_beat_nxt[writer] == BEAT_WIDTH'(bank);
      end
    end

    sal_data_slot_arbiter #(
        .N         (NUM_WRITERS),
        .REGISTERED(1'b1)
    ) u_write_arbiter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(write_request),
        .i_owner  (write_owner(write_ring_nxt, bank)),
        .i_borrow (writer_borrow_nxt),
        .o_grant  (write_grant[bank])
    );

    // Write word, with strobes from W writers and flags from data writers.
    // The tracker comes from the request, which names the same line.
    always_comb begin
      bank_write_valid[bank]      = (write_grant[bank] & writer_valid) != '0;
      bank_write_tracker[bank]    = '0;
      bank_write_data[bank]       = '0;
      bank_write_strb[bank]       = '0;
      bank_write_error[bank]      = 1'b0;
      bank_write_hold[bank]       = 1'b0;
      bank_write_pass_dirty[bank] = 1'b0;
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        bank_write_tracker[bank] |= write_grant[bank][writer] ?
            writer_request_tracker[writer] : '0;
        bank_write_data[bank] |= write_grant[bank][writer] ? writer_data[writer] : '0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        bank_write_strb[bank] |= write_grant[bank][port] ? i_w_write[port].strb : '0;
      end
      for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
        bank_write_hold[bank] |= write_grant[bank][SNOOP_BASE+cluster] &&
            i_snoop_data[cluster].error;
        bank_write_pass_dirty[bank] |= write_grant[bank][SNOOP_BASE+cluster] &&
            i_snoop_data[cluster].pass_dirty;
      end
      for (int fill = 0; fill < NUM_FILLS; fill++) begin
        bank_write_error[bank] |= write_grant[bank][FILL_BASE+fill] && fill_r[fill].error;
      end
    end

    // Erring snoop data is kept only for its write-back. It marks no beat as
    // written and passes no stream, so the line is forwarded from a fill.
    assign bank_write_is_data[bank] = write_grant[bank][NUM_WRITERS-1:SNOOP_BASE] != '0;
    assign bank_data_write_valid[bank] = bank_write_valid[bank] && bank_write_is_data[bank] &&
        !bank_write_hold[bank];

    // Snoop data and fills go under the inverse of byte-valid so W bytes survive
    assign valid_bytes = byte_valid_r[bank][bank_write_tracker[bank]];
    assign bank_write_mask[bank] = bank_write_is_data[bank] ? ~valid_bytes : bank_write_strb[bank];

    // Read arbitration
    always_comb begin
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        read_request[reader] = reader_valid[reader] && reader_beat[reader] == BEAT_WIDTH'(bank);
      end
    end

    sal_data_slot_arbiter #(
        .N(NUM_READERS)
    ) u_read_arbiter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(read_request),
        .i_owner  (read_owner(read_ring_r, bank)),
        .i_borrow (~reader_refused_r),
        .o_grant  (read_grant[bank])
    );

    assign bank_read_valid[bank] = read_grant[bank] != '0;

    always_comb begin
      bank_read_tracker[bank] = '0;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        bank_read_tracker[bank] |= read_grant[bank][reader] ? reader_tracker[reader] : '0;
      end
    end

    sal_ram_1r1w #(
        .DEPTH(NUM_TRACKERS),
        .WIDTH(DATA_WIDTH)
    ) u_ram (
        .i_clk          (i_clk),
        .i_write_enable (bank_write_valid[bank]),
        .i_write_address(bank_write_tracker[bank]),
        .i_write_data   (bank_write_data[bank]),
        .i_write_mask   (expand_mask(bank_write_mask[bank])),
        .i_read_enable  (bank_read_valid[bank]),
        .i_read_address (bank_read_tracker[bank]),
        .o_read_data    (bank_read_data[bank])
    );

    // Bank output: last cycle's read, or else this cycle's data write. Streams
    // take a write from here only in a cycle when no read returns.
    assign bank_out_data[bank] = bank_read_valid_r[bank] ? bank_read_data[bank] :
        bank_write_data[bank];

    always_ff @(posedge i_clk) begin
      if (bank_read_valid[bank]) begin
        bank_read_strb_r[bank] <= byte_valid_r[bank][bank_read_tracker[bank]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_read_valid_r <= '0;
    end else begin
      bank_read_valid_r <= bank_read_valid;
    end
  end

  always_comb begin
    writer_granted = '0;
    reader_granted = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      writer_granted |= write_grant[bank];
      reader_granted |= read_grant[bank];
    end
  end

  // ==========================================================================
  // Flag updates
  // ==========================================================================

  // A write in the same cycle as the clear of its line belongs to the new
  // allocation, so the write is applied after the clear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        beat_written_r[tracker] <= '0;
        beat_error_r[tracker]   <= '0;
      end
      pass_dirty_r <= '0;
    end else begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        logic                 clear;
        logic [NUM_BANKS-1:0] written;
        logic [NUM_BANKS-1:0] error;
        logic                 pass_dirty;
        clear      = i_clear_valid && i_clear_tracker == TRACKER_WIDTH'(tracker);
        written    = clear ? '0 : beat_written_r[tracker];
        error      = clear ? '0 : beat_error_r[tracker];
        pass_dirty = clear ? 1'b0 : pass_dirty_r[tracker];
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (bank_data_write_valid[bank] && bank_write_tracker[bank] == index_t'(tracker)) begin
            written[bank] = 1'b1;
            error[bank]   = bank_write_error[bank];
            pass_dirty    = pass_dirty || bank_write_pass_dirty[bank];
          end
        end
        beat_written_r[tracker] <= written;
        beat_error_r[tracker]   <= error;
        pass_dirty_r[tracker]   <= pass_dirty;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        byte_mask_t valid_bytes;
        valid_bytes = byte_valid_r[bank][tracker];
        if (i_clear_valid && i_clear_tracker == TRACKER_WIDTH'(tracker)) begin
          valid_bytes = '0;
        end
        if (bank_write_valid[bank] && !bank_write_is_data[bank] &&
            bank_write_tracker[bank] == index_t'(tracker)) begin
          valid_bytes = valid_bytes | bank_write_strb[bank];
        end
        byte_valid_r[bank][tracker] <= valid_bytes;
      end
    end
  end

  // ==========================================================================
  // W completion
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_done_valid <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        o_write_done_valid[port] <= writer_taken[port] && i_w_write[port].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (writer_taken[port]) begin
        o_write_done_tracker[port] <= i_w_write[port].tracker;
      end
    end
  end

  // ==========================================================================
  // Drains
  // ==========================================================================

  logic [NUM_DRAINS-1:0]                 drain_read_r;
  logic [NUM_DRAINS-1:0][BEAT_WIDTH-1:0] drain_bank_r;
  logic [NUM_DRAINS-1:0]                 drain_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_read_r       <= '0;
      o_drain_data_valid <= '0;
    end else begin
      drain_read_r       <= reader_granted[DRAIN_BASE+:NUM_DRAINS];
      o_drain_data_valid <= drain_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int drain = 0; drain < NUM_DRAINS; drain++) begin
      if (reader_granted[DRAIN_BASE+drain]) begin
        drain_bank_r[drain] <= drain_head[drain].beat;
        drain_full_r[drain] <= drain_head[drain].full;
      end
      if (drain_read_r[drain]) begin
        o_drain_data[drain].data <= bank_read_data[drain_bank_r[drain]];
        o_drain_data[drain].strb <= drain_full_r[drain] ? '1 :
                                                          bank_read_strb_r[drain_bank_r[drain]];
      end
    end
  end

  // ==========================================================================
  // R streams
  // ==========================================================================

  logic             [NUM_PORTS-1:0] stream_push;
  logic             [NUM_PORTS-1:0] stream_space;
  logic             [NUM_PORTS-1:0] stream_held;
  sal_read_stream_t [NUM_PORTS-1:0] stream_entry;
  logic             [NUM_PORTS-1:0] table_here;
  logic             [NUM_PORTS-1:0] mbd_here;
  logic             [NUM_TRACKERS-1:0] line_ready_r;
  logic                             mbd_valid_r;
  sal_read_stream_t                 mbd_r;
  logic                             mbd_valid_nxt;
  logic             [PORT_WIDTH-1:0] mbd_port_nxt;

  // The table picks a stream only for a port with room, so its stream is
  // always taken. A sal_mbd stream is registered here and waits for room.
  assign o_stream_ready     = 1'b1;
  assign o_mbd_stream_ready = !mbd_valid_r;

  // Lines whose four beats are written and whose snoops are collated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_ready_r <= '0;
    end else begin
      for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
        line_ready_r[tracker] <= beat_written_r[tracker] == '1 && i_stream_final[tracker];
      end
    end
  end

  // A stream from the table wins its port over the one from sal_mbd
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      table_here[port] = i_stream_valid && i_stream.port == PORT_WIDTH'(port);
      mbd_here[port] = mbd_valid_r && mbd_r.port == PORT_WIDTH'(port) && !table_here[port] &&
          stream_space[port];
      stream_push[port] = table_here[port] || mbd_here[port];
      stream_entry[port] = table_here[port] ? i_stream : mbd_r;
    end

    mbd_valid_nxt = mbd_valid_r ? mbd_here == '0 : i_mbd_stream_valid;
    mbd_port_nxt  = mbd_valid_r ? mbd_r.port : i_mbd_stream.port;
    for (int port = 0; port < NUM_PORTS; port++) begin
      stream_held[port] = mbd_valid_nxt && mbd_port_nxt == PORT_WIDTH'(port);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mbd_valid_r <= 1'b0;
    end else begin
      mbd_valid_r <= mbd_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!mbd_valid_r) begin
      mbd_r <= i_mbd_stream;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_stream
    logic fetch_written;
    logic fetch_error;
    logic fetch_pass_dirty;

    assign fetch_written = beat_written_r[fetch_tracker[port][INDEX_WIDTH-1:0]][fetch_beat[port]];
    assign fetch_error = beat_error_r[fetch_tracker[port][INDEX_WIDTH-1:0]][fetch_beat[port]];
    assign fetch_pass_dirty = pass_dirty_r[fetch_tracker[port][INDEX_WIDTH-1:0]];

    sal_data_r_stream #(
        .NUM_TRACKERS(NUM_TRACKERS),
        .STREAM_DEPTH(STREAM_DEPTH)
    ) u_stream (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_stream_valid         (stream_push[port]),
        .o_stream_ready         (stream_space[port]),
        .o_stream_room          (o_stream_room[port]),
        .i_stream               (stream_entry[port]),
        .i_stream_held          (stream_held[port]),
        .o_fetch_tracker        (fetch_tracker[port]),
        .o_fetch_beat           (fetch_beat[port]),
        .i_fetch_written        (fetch_written),
        .i_fetch_error          (fetch_error),
        .i_fetch_pass_dirty     (fetch_pass_dirty),
        .o_read_request         (stream_read_request[port]),
        .i_read_grant           (reader_granted[port]),
        .i_bank_data            (bank_out_data),
        .i_bank_read_busy       (bank_read_valid_r),
        .i_bank_write_valid     (bank_data_write_valid),
        .i_bank_write_tracker   (bank_write_tracker),
        .i_bank_write_error     (bank_write_error),
        .i_bank_write_pass_dirty(bank_write_pass_dirty),
        .i_stream_final         (i_stream_final),
        .i_stream_error         (i_stream_error),
        .i_line_ready           (line_ready_r),
        .o_r_valid              (o_r_valid[port]),
        .i_r_ready              (i_r_ready[port]),
        .o_r                    (o_r[port]),
        .o_read_done_valid      (o_read_done_valid[port]),
        .o_read_done            (o_read_done[port])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_grant[bank]))
    else $error("sal_data_buffer: bank %0d write grant not one-hot", bank);

    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_grant[bank]))
    else $error("sal_data_buffer: bank %0d read grant not one-hot", bank);

    // The RAM returns the old row on a same-row read and write
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_write_valid[bank] && bank_read_valid[bank] &&
        bank_write_tracker[bank] == bank_read_tracker[bank]))
    else
      $error("sal_data_buffer: bank %0d row %0d read while written", bank, bank_read_tracker[bank]);
  end

  for (genvar cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin : g_snoop_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_data_valid[cluster] && !o_snoop_data_ready[cluster]
      |=> i_snoop_data_valid[cluster] && $stable(
        i_snoop_data[cluster]
    ))
    else $error("sal_data_buffer: snoop data %0d changed before it was taken", cluster);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_data_valid[cluster] |-> 32'(i_snoop_data[cluster].tracker) < NUM_TRACKERS)
    else $error("sal_data_buffer: snoop data tracker out of range");
  end

  for (genvar fill = 0; fill < NUM_FILLS; fill++) begin : g_fill_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid[fill] && !o_fill_ready[fill] |=> i_fill_valid[fill] && $stable(
        i_fill[fill]
    ))
    else $error("sal_data_buffer: fill %0d changed before it was taken", fill);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid[fill] |-> 32'(i_fill[fill].tracker) < NUM_TRACKERS)
    else $error("sal_data_buffer: fill tracker out of range");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_clear_valid && fill_valid_r[fill] &&
        fill_r[fill].tracker[INDEX_WIDTH-1:0] == i_clear_tracker[INDEX_WIDTH-1:0]))
    else $error("sal_data_buffer: row %0d cleared with fill %0d still to write",
                i_clear_tracker, fill);
  end

  for (genvar drain = 0; drain < NUM_DRAINS; drain++) begin : g_drain_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid[drain] && !o_drain_ready[drain]
      |=> i_drain_valid[drain] && $stable(
        i_drain[drain]
    ))
    else $error("sal_data_buffer: drain %0d changed before it was taken", drain);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_valid[drain] |-> 32'(i_drain[drain].tracker) < NUM_TRACKERS)
    else $error("sal_data_buffer: drain tracker out of range");
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_w_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_write_valid[port] |-> 32'(i_w_write[port].tracker) < NUM_TRACKERS)
    else $error("sal_data_buffer: W tracker out of range on port %0d", port);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_w_write_valid[port] && !o_w_write_ready[port]
      |=> i_w_write_valid[port] && $stable(
        i_w_write[port]
    ))
    else $error("sal_data_buffer: W beat %0d changed before it was taken", port);
  end

  // Registered requests name the beat and line on the input when taken
  for (genvar writer = 0; writer < FILL_BASE; writer++) begin : g_request_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_taken[writer] |-> writer_beat[writer] == request_beat_r[writer] &&
        writer_tracker[writer] == request_tracker_r[writer])
    else $error("sal_data_buffer: writer %0d taken on a beat it did not request", writer);
  end

  // Bank waits. A W or snoop data beat is taken within NUM_WRITERS cycles of
  // its first VALID, one to register its request and up to NUM_WRITERS - 1
  // for its bank's owner slot. A fill in its register and a read request
  // wait at most one slot period less one.
  for (genvar writer = 0; writer < NUM_WRITERS; writer++) begin : g_write_wait
    int wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !writer_valid[writer] || writer_taken[writer]) begin
        wait_r <= 0;
      end else begin
        wait_r <= wait_r + 1;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_valid[writer] && !writer_taken[writer] |->
        wait_r < (writer < FILL_BASE ? NUM_WRITERS : NUM_WRITERS - 1))
    else $error("sal_data_buffer: writer %0d waited %0d cycles for its bank", writer, wait_r);
  end

  for (genvar reader = 0; reader < NUM_READERS; reader++) begin : g_read_wait
    int                    wait_r;
    logic [BEAT_WIDTH-1:0] beat_r;

    always_ff @(posedge i_clk) begin
      beat_r <= reader_beat[reader];
      if (!i_rst_n || !reader_valid[reader] || reader_granted[reader]) begin
        wait_r <= 0;
      end else if (wait_r != 0 && reader_beat[reader] != beat_r) begin
        wait_r <= 1;
      end else begin
        wait_r <= wait_r + 1;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reader_valid[reader] && !reader_granted[reader] |-> wait_r < NUM_READERS - 1)
    else $error("sal_data_buffer: reader %0d waited %0d cycles for its bank", reader, wait_r);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_room_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      table_here[port] |-> stream_space[port])
    else $error("sal_data_buffer: table stream for port %0d finds its queue full", port);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mbd_valid_r |-> mbd_r.dataless)
  else $error("sal_data_buffer: sal_mbd stream carries data");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stream_valid |-> 32'(i_stream.port) < NUM_PORTS)
  else $error("sal_data_buffer: stream port out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mbd_stream_valid |-> 32'(i_mbd_stream.port) < NUM_PORTS)
  else $error("sal_data_buffer: sal_mbd stream port out of range");


  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_valid |-> 32'(i_clear_tracker) < NUM_TRACKERS)
  else $error("sal_data_buffer: clear tracker out of range");
`endif

endmodule
