// ============================================================================
// sal_data_r_stream.sv : per-port R stream queue and output stage
// ============================================================================

module sal_data_r_stream
  import sal_pkg::*;
#(
    parameter int NUM_TRACKERS = 64,
    parameter int STREAM_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_stream_valid,
    output logic             o_stream_ready,
    output logic             o_stream_room,
    input  sal_read_stream_t i_stream,

    output logic [TRACKER_WIDTH-1:0] o_fetch_tracker,
    output logic [   BEAT_WIDTH-1:0] o_fetch_beat,
    input  logic                     i_fetch_written,
    input  logic                     i_fetch_error,
    input  logic                     i_fetch_pass_dirty,

    output logic                                      o_read_request,
    input  logic                                      i_read_grant,
    input  logic [BEATS_PER_LINE-1:0][DATA_WIDTH-1:0] i_bank_read_data,

    input logic [BEATS_PER_LINE-1:0]                    i_bank_write_valid,
    input logic [BEATS_PER_LINE-1:0][TRACKER_WIDTH-1:0] i_bank_write_tracker,
    input logic [BEATS_PER_LINE-1:0][   DATA_WIDTH-1:0] i_bank_write_data,
    input logic [BEATS_PER_LINE-1:0]                    i_bank_write_error,
    input logic [BEATS_PER_LINE-1:0]                    i_bank_write_pass_dirty,

    input logic [NUM_TRACKERS-1:0] i_stream_final,
    input logic [NUM_TRACKERS-1:0] i_stream_error,

    output logic           o_r_valid,
    input  logic           i_r_ready,
    output sal_r_t         o_r,
    output logic           o_read_done_valid,
    output sal_read_done_t o_read_done
);

  localparam int INDEX_WIDTH = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1;
  localparam int COUNT_WIDTH = $clog2(STREAM_DEPTH + 1);

  typedef struct packed {
    sal_r_t                   r;
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     from_tracker;
    logic                     gated;
  } beat_entry_t;

  // ==========================================================================
  // Stream queue
  // ==========================================================================

  logic                               head_valid;
  // The port field has already routed the stream here
  /* verilator lint_off UNUSEDSIGNAL */
  sal_read_stream_t                   head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               head_pop;

  logic             [COUNT_WIDTH-1:0] stream_count;

  sal_fifo #(
      .T    (sal_read_stream_t),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_stream_valid),
      .o_ready(o_stream_ready),
      .i_data (i_stream),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(stream_count)
  );

  // The table picks a stream only while two slots are free, because one
  // stream from sal_mbd may still be pushed before its own arrives. Its
  // stream register then never waits on a full port and blocks no other port.
  assign o_stream_room = 32'(stream_count) <= STREAM_DEPTH - 2;

  // ==========================================================================
  // Fetch of the next beat
  // ==========================================================================

  logic                         active_r;
  logic        [BEAT_WIDTH-1:0] next_beat_r;
  logic        [           7:0] dataless_count_r;
  logic        [BEAT_WIDTH-1:0] fetch_beat;
  logic                         fetch_last;
  logic                         bypass_hit;
  logic                         consume;
  logic                         out_valid_r;
  logic                         hold_valid_r;
  logic                         inflight_valid_r;
  logic                         issue_room;
  logic                         direct_room;
  logic                         direct_load;
  logic                         read_fetch;
  logic                         fetch_done;
  beat_entry_t                  fetch_entry;

  assign fetch_beat = active_r ? next_beat_r : head.first_beat;
  assign fetch_last = head.dataless ? dataless_count_r == head.dataless_len :
                                      fetch_beat == head.last_beat;
  assign o_fetch_tracker = head.tracker;
  assign o_fetch_beat = fetch_beat;

  assign bypass_hit = i_bank_write_valid[fetch_beat] &&
                      i_bank_write_tracker[fetch_beat] == head.tracker;

  // At most two beats may sit in the output stage once this cycle's read returns
  always_comb begin
    logic [1:0] occupied;
    occupied    = 2'(out_valid_r) + 2'(hold_valid_r) + 2'(inflight_valid_r) - 2'(consume);
    issue_room  = occupied <= 2'd1;
    direct_room = issue_room && !inflight_valid_r;
  end

  assign direct_load = head_valid && direct_room && (head.dataless || bypass_hit);
  assign o_read_request = head_valid && !head.dataless && !bypass_hit && i_fetch_written &&
                          issue_room;
  assign read_fetch = o_read_request && i_read_grant;
  assign fetch_done = direct_load || read_fetch;
  assign head_pop = fetch_done && fetch_last;

  always_comb begin
    logic error;
    logic pass_dirty;
    error = head.dataless ? 1'b0 : bypass_hit ? i_bank_write_error[fetch_beat] : i_fetch_error;
    pass_dirty = i_fetch_pass_dirty || (bypass_hit && i_bank_write_pass_dirty[fetch_beat]);

    fetch_entry.r.id = head.id;
    fetch_entry.r.data = head.dataless ? '0 : i_bank_write_data[fetch_beat];
    fetch_entry.r.resp.is_shared = head.is_shared;
    fetch_entry.r.resp.pass_dirty = head.dirty_allowed && pass_dirty;
    fetch_entry.r.resp.resp = error ? RESP_SLVERR : head.resp;
    fetch_entry.r.last = fetch_last;
    fetch_entry.tracker = head.tracker;
    fetch_entry.from_tracker = head.from_tracker;
    fetch_entry.gated = head.from_tracker && fetch_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      next_beat_r <= '0;
    end else if (fetch_done) begin
      active_r    <= !fetch_last;
      next_beat_r <= fetch_beat + 1'b1;
    end
  end

  // Error beats of a refused read, up to 256, come from a count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dataless_count_r <= '0;
    end else if (direct_load && head.dataless) begin
      dataless_count_r <= fetch_last ? '0 : dataless_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // Read in flight
  // ==========================================================================

  logic        [BEAT_WIDTH-1:0] inflight_bank_r;
  beat_entry_t                  inflight_entry_r;
  beat_entry_t                  returned_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_valid_r <= 1'b0;
    end else begin
      inflight_valid_r <= read_fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fetch) begin
      inflight_bank_r  <= fetch_beat;
      inflight_entry_r <= fetch_entry;
    end
  end

  always_comb begin
    returned_entry        = inflight_entry_r;
    returned_entry.r.data = i_bank_read_data[inflight_bank_r];
  end

  // ==========================================================================
  // Output register and hold slot
  // ==========================================================================

  beat_entry_t out_r;
  beat_entry_t hold_r;
  logic        out_open_r;
  logic        push_valid;
  beat_entry_t push_entry;
  logic        out_load;
  beat_entry_t out_next;
  beat_entry_t out_gated;
  logic        out_valid_next;
  logic        out_release;

  assign push_valid = direct_load || inflight_valid_r;
  assign push_entry = inflight_valid_r ? returned_entry : fetch_entry;

  assign o_r_valid  = out_valid_r && out_open_r;
  assign o_r        = out_r.r;
  assign consume    = o_r_valid && i_r_ready;
  assign out_load   = !out_valid_r || consume;

  always_comb begin
    out_next       = out_r;
    out_valid_next = out_valid_r;
    if (out_load) begin
      out_next       = hold_valid_r ? hold_r : push_entry;
      out_valid_next = hold_valid_r || push_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      hold_valid_r <= 1'b0;
      out_open_r   <= 1'b0;
    end else begin
      out_valid_r <= out_valid_next;
      if (out_load) begin
        hold_valid_r <= hold_valid_r && push_valid;
      end else if (push_valid) begin
        hold_valid_r <= 1'b1;
      end
      // The gate opens once and stays open so that RVALID never drops
      out_open_r <= (out_open_r && !out_load) || !out_next.gated || out_release;
    end
  end

  // A gated last beat takes its tracker's error as the gate opens, because a
  // snoop error without data can arrive after the beat was fetched
  assign out_release = i_stream_final[out_next.tracker[INDEX_WIDTH-1:0]];

  always_comb begin
    out_gated = out_next;
    if (out_next.gated && out_release && i_stream_error[out_next.tracker[INDEX_WIDTH-1:0]]) begin
      out_gated.r.resp.resp = RESP_SLVERR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load || !out_open_r) begin
      out_r <= out_gated;
    end
    if ((out_load && hold_valid_r) || (!out_load && push_valid)) begin
      hold_r <= push_entry;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  assign o_read_done_valid        = consume && out_r.r.last;
  assign o_read_done.tracker      = out_r.tracker;
  assign o_read_done.from_tracker = out_r.from_tracker;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_valid && !i_r_ready |=> o_r_valid && $stable(
      o_r
  ))
  else $error("sal_data_r_stream: R changed before it was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |-> out_valid_r)
  else $error("sal_data_r_stream: hold slot filled ahead of the output register");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_valid_r && hold_valid_r && !consume && push_valid))
  else $error("sal_data_r_stream: output stage overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_load && inflight_valid_r))
  else $error("sal_data_r_stream: two beats pushed in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && !head.dataless |-> head.first_beat <= head.last_beat)
  else $error("sal_data_r_stream: stream beats out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> 32'(head.tracker) < NUM_TRACKERS)
  else $error("sal_data_r_stream: tracker %0d out of range", head.tracker);
`endif

endmodule
