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
  localparam int W_STAGE_DEPTH = 2;
  localparam int STREAM_DEPTH = 6;

  // Writers: W ports, then snoop data, then fills
  localparam int SNOOP_BASE = NUM_PORTS;
  localparam int FILL_BASE = NUM_PORTS + NUM_CLUSTERS;
  localparam int NUM_WRITERS = NUM_PORTS + NUM_CLUSTERS + NUM_FILLS;

  // Readers: R streams, then drains
  localparam int DRAIN_BASE = NUM_PORTS;
  localparam int NUM_READERS = NUM_PORTS + NUM_DRAINS;

  typedef logic [STRB_WIDTH-1:0] byte_mask_t;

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

  // Byte-valid is not reset because every allocation clears it first
  byte_mask_t        [   NUM_BANKS-1:0] byte_valid_r  [NUM_TRACKERS];
  logic              [   NUM_BANKS-1:0] beat_written_r[NUM_TRACKERS];
  logic              [   NUM_BANKS-1:0] beat_error_r  [NUM_TRACKERS];
  logic              [NUM_TRACKERS-1:0] pass_dirty_r;

  // ==========================================================================
  // W staging
  // ==========================================================================

  logic              [   NUM_PORTS-1:0] w_head_valid;
  sal_buffer_write_t [   NUM_PORTS-1:0] w_head;
  logic              [   NUM_PORTS-1:0] w_head_pop;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_w_stage
    sal_fifo #(
        .T    (sal_buffer_write_t),
        .DEPTH(W_STAGE_DEPTH)
    ) u_w_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_w_write_valid[port]),
        .o_ready(o_w_write_ready[port]),
        .i_data (i_w_write[port]),
        .o_valid(w_head_valid[port]),
        .i_ready(w_head_pop[port]),
        .o_data (w_head[port]),
        .o_count()
    );
  end

  // ==========================================================================
  // Writer table
  // ==========================================================================

  logic       [NUM_WRITERS-1:0]                    writer_valid;
  logic       [NUM_WRITERS-1:0][TRACKER_WIDTH-1:0] writer_tracker;
  logic       [NUM_WRITERS-1:0][   BEAT_WIDTH-1:0] writer_beat;
  logic       [NUM_WRITERS-1:0][   DATA_WIDTH-1:0] writer_data;
  byte_mask_t [NUM_WRITERS-1:0]                    writer_mask;
  logic       [NUM_WRITERS-1:0]                    writer_is_data;
  logic       [NUM_WRITERS-1:0]                    writer_error;
  logic       [NUM_WRITERS-1:0]                    writer_pass_dirty;
  logic       [NUM_WRITERS-1:0]                    writer_granted;

  // Snoop data and fills go under the inverse of byte-valid so W bytes survive
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      writer_valid[port]      = w_head_valid[port];
      writer_tracker[port]    = w_head[port].tracker;
      writer_beat[port]       = w_head[port].beat;
      writer_data[port]       = w_head[port].data;
      writer_mask[port]       = w_head[port].strb;
      writer_is_data[port]    = 1'b0;
      writer_error[port]      = 1'b0;
      writer_pass_dirty[port] = 1'b0;
    end
    for (int cluster = 0; cluster < NUM_CLUSTERS; cluster++) begin
      writer_valid[SNOOP_BASE+cluster] = i_snoop_data_valid[cluster];
      writer_tracker[SNOOP_BASE+cluster] = i_snoop_data[cluster].tracker;
      writer_beat[SNOOP_BASE+cluster] = i_snoop_data[cluster].beat;
      writer_data[SNOOP_BASE+cluster] = i_snoop_data[cluster].data;
      writer_mask[SNOOP_BASE+cluster]       =
          ~byte_valid_r[i_snoop_data[cluster].tracker[INDEX_WIDTH-1:0]][i_snoop_data[cluster].beat];
      writer_is_data[SNOOP_BASE+cluster] = 1'b1;
      writer_error[SNOOP_BASE+cluster] = i_snoop_data[cluster].error;
      writer_pass_dirty[SNOOP_BASE+cluster] = i_snoop_data[cluster].pass_dirty;
    end
    for (int fill = 0; fill < NUM_FILLS; fill++) begin
      writer_valid[FILL_BASE+fill] = i_fill_valid[fill];
      writer_tracker[FILL_BASE+fill] = i_fill[fill].tracker;
      writer_beat[FILL_BASE+fill] = i_fill[fill].beat;
      writer_data[FILL_BASE+fill] = i_fill[fill].data;
      writer_mask[FILL_BASE+fill]       =
          ~byte_valid_r[i_fill[fill].tracker[INDEX_WIDTH-1:0]][i_fill[fill].beat];
      writer_is_data[FILL_BASE+fill] = 1'b1;
      writer_error[FILL_BASE+fill] = i_fill[fill].error;
      writer_pass_dirty[FILL_BASE+fill] = 1'b0;
    end
  end

  assign w_head_pop         = writer_granted[NUM_PORTS-1:0];
  assign o_snoop_data_ready = writer_granted[SNOOP_BASE+:NUM_CLUSTERS];
  assign o_fill_ready       = writer_granted[FILL_BASE+:NUM_FILLS];

  // ==========================================================================
  // Readers
  // ==========================================================================

  logic [NUM_READERS-1:0]                    reader_valid;
  logic [NUM_READERS-1:0][TRACKER_WIDTH-1:0] reader_tracker;
  logic [NUM_READERS-1:0][   BEAT_WIDTH-1:0] reader_beat;
  logic [NUM_READERS-1:0]                    reader_granted;

  logic [  NUM_PORTS-1:0]                    stream_read_request;
  logic [  NUM_PORTS-1:0][TRACKER_WIDTH-1:0] fetch_tracker;
  logic [  NUM_PORTS-1:0][   BEAT_WIDTH-1:0] fetch_beat;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      reader_valid[port]   = stream_read_request[port];
      reader_tracker[port] = fetch_tracker[port];
      reader_beat[port]    = fetch_beat[port];
    end
    for (int drain = 0; drain < NUM_DRAINS; drain++) begin
      reader_valid[DRAIN_BASE+drain]   = i_drain_valid[drain];
      reader_tracker[DRAIN_BASE+drain] = i_drain[drain].tracker;
      reader_beat[DRAIN_BASE+drain]    = i_drain[drain].beat;
    end
  end

  assign o_drain_ready = reader_granted[DRAIN_BASE+:NUM_DRAINS];

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic       [NUM_BANKS-1:0]                    bank_write_valid;
  logic       [NUM_BANKS-1:0]                    bank_write_is_data;
  logic       [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] bank_write_tracker;
  logic       [NUM_BANKS-1:0][   DATA_WIDTH-1:0] bank_write_data;
  byte_mask_t [NUM_BANKS-1:0]                    bank_write_mask;
  logic       [NUM_BANKS-1:0]                    bank_write_error;
  logic       [NUM_BANKS-1:0]                    bank_write_pass_dirty;
  logic       [NUM_BANKS-1:0]                    bank_data_write_valid;
  logic       [NUM_BANKS-1:0][  NUM_WRITERS-1:0] write_grant;
  logic       [NUM_BANKS-1:0]                    bank_read_valid;
  logic       [NUM_BANKS-1:0][TRACKER_WIDTH-1:0] bank_read_tracker;
  logic       [NUM_BANKS-1:0][  NUM_READERS-1:0] read_grant;
  logic       [NUM_BANKS-1:0][   DATA_WIDTH-1:0] bank_read_data;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [NUM_WRITERS-1:0] write_request;
    logic [NUM_READERS-1:0] read_request;

    // Write arbitration
    always_comb begin
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        write_request[writer] = writer_valid[writer] && writer_beat[writer] == BEAT_WIDTH'(bank);
      end
    end

    sal_rr_arbiter #(
        .N(NUM_WRITERS)
    ) u_write_arbiter (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_request    (write_request),
        .i_advance    (1'b1),
        .o_grant      (write_grant[bank]),
        .o_grant_index(),
        .o_grant_valid(bank_write_valid[bank])
    );

    always_comb begin
      bank_write_is_data[bank]    = 1'b0;
      bank_write_tracker[bank]    = '0;
      bank_write_data[bank]       = '0;
      bank_write_mask[bank]       = '0;
      bank_write_error[bank]      = 1'b0;
      bank_write_pass_dirty[bank] = 1'b0;
      for (int writer = 0; writer < NUM_WRITERS; writer++) begin
        if (write_grant[bank][writer]) begin
          bank_write_is_data[bank] |= writer_is_data[writer];
          bank_write_tracker[bank] |= writer_tracker[writer];
          bank_write_data[bank] |= writer_data[writer];
          bank_write_mask[bank] |= writer_mask[writer];
          bank_write_error[bank] |= writer_error[writer];
          bank_write_pass_dirty[bank] |= writer_pass_dirty[writer];
        end
      end
    end

    assign bank_data_write_valid[bank] = bank_write_valid[bank] && bank_write_is_data[bank];

    // Read arbitration
    always_comb begin
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        read_request[reader] = reader_valid[reader] && reader_beat[reader] == BEAT_WIDTH'(bank);
      end
    end

    sal_rr_arbiter #(
        .N(NUM_READERS)
    ) u_read_arbiter (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_request    (read_request),
        .i_advance    (1'b1),
        .o_grant      (read_grant[bank]),
        .o_grant_index(),
        .o_grant_valid(bank_read_valid[bank])
    );

    always_comb begin
      bank_read_tracker[bank] = '0;
      for (int reader = 0; reader < NUM_READERS; reader++) begin
        if (read_grant[bank][reader]) begin
          bank_read_tracker[bank] |= reader_tracker[reader];
        end
      end
    end

    sal_ram_1r1w #(
        .DEPTH(NUM_TRACKERS),
        .WIDTH(DATA_WIDTH)
    ) u_ram (
        .i_clk          (i_clk),
        .i_write_enable (bank_write_valid[bank]),
        .i_write_address(bank_write_tracker[bank][INDEX_WIDTH-1:0]),
        .i_write_data   (bank_write_data[bank]),
        .i_write_mask   (expand_mask(bank_write_mask[bank])),
        .i_read_enable  (bank_read_valid[bank]),
        .i_read_address (bank_read_tracker[bank][INDEX_WIDTH-1:0]),
        .o_read_data    (bank_read_data[bank])
    );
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
          if (bank_data_write_valid[bank] && bank_write_tracker[bank] == TRACKER_WIDTH'(tracker)) begin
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
    for (int tracker = 0; tracker < NUM_TRACKERS; tracker++) begin
      logic clear;
      clear = i_clear_valid && i_clear_tracker == TRACKER_WIDTH'(tracker);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        byte_mask_t valid_bytes;
        valid_bytes = clear ? '0 : byte_valid_r[tracker][bank];
        if (bank_write_valid[bank] && !bank_write_is_data[bank] &&
            bank_write_tracker[bank] == TRACKER_WIDTH'(tracker)) begin
          valid_bytes = valid_bytes | bank_write_mask[bank];
        end
        byte_valid_r[tracker][bank] <= valid_bytes;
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
        o_write_done_valid[port] <= w_head_pop[port] && w_head[port].last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (w_head_pop[port]) begin
        o_write_done_tracker[port] <= w_head[port].tracker;
      end
    end
  end

  // ==========================================================================
  // Drains
  // ==========================================================================

  logic       [NUM_DRAINS-1:0]                 drain_read_r;
  logic       [NUM_DRAINS-1:0][BEAT_WIDTH-1:0] drain_bank_r;
  byte_mask_t [NUM_DRAINS-1:0]                 drain_strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_read_r       <= '0;
      o_drain_data_valid <= '0;
    end else begin
      drain_read_r       <= o_drain_ready;
      o_drain_data_valid <= drain_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int drain = 0; drain < NUM_DRAINS; drain++) begin
      if (o_drain_ready[drain]) begin
        drain_bank_r[drain] <= i_drain[drain].beat;
        drain_strb_r[drain] <= i_drain[drain].full ? '1 :
            byte_valid_r[i_drain[drain].tracker[INDEX_WIDTH-1:0]][i_drain[drain].beat];
      end
      if (drain_read_r[drain]) begin
        o_drain_data[drain].data <= bank_read_data[drain_bank_r[drain]];
        o_drain_data[drain].strb <= drain_strb_r[drain];
      end
    end
  end

  // ==========================================================================
  // R streams
  // ==========================================================================

  logic             [NUM_PORTS-1:0] stream_push;
  logic             [NUM_PORTS-1:0] stream_room;
  sal_read_stream_t [NUM_PORTS-1:0] stream_entry;
  logic                             table_stream_hit;
  logic                             mbd_stream_hit;

  // A stream from the table wins its port over one from sal_mbd
  always_comb begin
    table_stream_hit = 1'b0;
    mbd_stream_hit   = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic table_here;
      logic mbd_here;
      table_here = i_stream_valid && i_stream.port == PORT_WIDTH'(port);
      mbd_here = i_mbd_stream_valid && i_mbd_stream.port == PORT_WIDTH'(port) && !table_here;
      stream_push[port] = table_here || mbd_here;
      stream_entry[port] = table_here ? i_stream : i_mbd_stream;
      if (i_stream.port == PORT_WIDTH'(port)) begin
        table_stream_hit = stream_room[port];
      end
      if (i_mbd_stream.port == PORT_WIDTH'(port)) begin
        mbd_stream_hit = stream_room[port] && !table_here;
      end
    end
  end

  assign o_stream_ready     = table_stream_hit;
  assign o_mbd_stream_ready = mbd_stream_hit;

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
        .o_stream_ready         (stream_room[port]),
        .o_stream_room          (o_stream_room[port]),
        .i_stream               (stream_entry[port]),
        .o_fetch_tracker        (fetch_tracker[port]),
        .o_fetch_beat           (fetch_beat[port]),
        .i_fetch_written        (fetch_written),
        .i_fetch_error          (fetch_error),
        .i_fetch_pass_dirty     (fetch_pass_dirty),
        .o_read_request         (stream_read_request[port]),
        .i_read_grant           (reader_granted[port]),
        .i_bank_read_data       (bank_read_data),
        .i_bank_write_valid     (bank_data_write_valid),
        .i_bank_write_tracker   (bank_write_tracker),
        .i_bank_write_data      (bank_write_data),
        .i_bank_write_error     (bank_write_error),
        .i_bank_write_pass_dirty(bank_write_pass_dirty),
        .i_stream_final         (i_stream_final),
        .i_stream_error         (i_stream_error),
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
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stream_valid |-> 32'(i_stream.port) < NUM_PORTS)
  else $error("sal_data_buffer: stream port out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mbd_stream_valid |-> 32'(i_mbd_stream.port) < NUM_PORTS)
  else $error("sal_data_buffer: sal_mbd stream port out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stream_valid && !o_stream_ready |=> i_stream_valid && $stable(
      i_stream
  ))
  else $error("sal_data_buffer: stream changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_valid |-> 32'(i_clear_tracker) < NUM_TRACKERS)
  else $error("sal_data_buffer: clear tracker out of range");
`endif

endmodule
