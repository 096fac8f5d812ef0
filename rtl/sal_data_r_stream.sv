// ============================================================================
// sal_data_r_stream.sv : per-port R stream queue and output stage
// ============================================================================

module sal_data_r_stream
  import sal_pkg::*;
#(
    parameter  int NUM_TRACKERS = 64,
    parameter  int STREAM_DEPTH = 4,
    localparam int INDEX_WIDTH  = NUM_TRACKERS > 1 ? $clog2(NUM_TRACKERS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_stream_valid,
    output logic             o_stream_ready,
    output logic             o_stream_room,
    input  sal_read_stream_t i_stream,
    input  logic             i_stream_held,

    output logic [TRACKER_WIDTH-1:0] o_fetch_tracker,
    output logic [   BEAT_WIDTH-1:0] o_fetch_beat,
    input  logic                     i_fetch_written,
    input  logic                     i_fetch_error,
    input  logic                     i_fetch_pass_dirty,

    output logic                                      o_read_request,
    input  logic                                      i_read_grant,
    input  logic [BEATS_PER_LINE-1:0][DATA_WIDTH-1:0] i_bank_data,
    input  logic [BEATS_PER_LINE-1:0]                 i_bank_read_busy,

    input logic [BEATS_PER_LINE-1:0]                  i_bank_write_valid,
    input logic [BEATS_PER_LINE-1:0][INDEX_WIDTH-1:0] i_bank_write_tracker,
    input logic [BEATS_PER_LINE-1:0]                  i_bank_write_error,
    input logic [BEATS_PER_LINE-1:0]                  i_bank_write_pass_dirty,

    input logic [NUM_TRACKERS-1:0] i_stream_final,
    input logic [NUM_TRACKERS-1:0] i_stream_error,
    input logic [NUM_TRACKERS-1:0] i_line_ready,

    output logic           o_r_valid,
    input  logic           i_r_ready,
    output sal_r_t         o_r,
    output logic           o_read_done_valid,
    output sal_read_done_t o_read_done
);

  localparam int COUNT_WIDTH = $clog2(STREAM_DEPTH + 1);

  typedef struct packed {
    logic [REQ_ID_WIDTH-1:0]  id;
    sal_read_resp_t           resp;
    logic                     last;
    logic [TRACKER_WIDTH-1:0] tracker;
    logic                     from_tracker;
    logic                     gated;
  } beat_meta_t;

  // The data itself comes from the bank when the output register loads
  typedef struct packed {
    beat_meta_t            meta;
    logic [BEAT_WIDTH-1:0] bank;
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

  // The table may pick a stream for this port only while the queue has room
  // for it beside the stream it may have picked in this cycle and a held
  // sal_mbd stream, so a table stream is never refused. Room is registered,
  // which takes the queue off the table's pick path.
  logic                   room_r;
  logic [COUNT_WIDTH-1:0] count_nxt;

  assign count_nxt = stream_count + COUNT_WIDTH'(i_stream_valid && o_stream_ready) -
      COUNT_WIDTH'(head_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= 32'(count_nxt) + 32'(i_stream_held) + 32'(room_r) < STREAM_DEPTH;
    end
  end

  assign o_stream_room = room_r;

  // ==========================================================================
  // Output register state
  // ==========================================================================

  beat_meta_t                  out_r;
  logic       [DATA_WIDTH-1:0] out_data_r;
  logic                        out_valid_r;
  logic                        out_open_r;
  logic                        consume;
  logic                        out_free;

  assign o_r_valid = out_valid_r && out_open_r;
  assign consume   = o_r_valid && i_r_ready;
  assign out_free  = !out_valid_r || consume;

  // ==========================================================================
  // Read in flight and replay
  // ==========================================================================

  // One output register and no skid slot. A read that returns while the
  // register is still held is dropped and issued again from the replay
  // register, because the beat stays in the line until the read is done.
  logic        inflight_valid_r;
  beat_entry_t inflight_r;
  logic        replay_valid_r;
  beat_entry_t replay_r;
  logic        load_return;
  logic        drop;

  assign load_return = inflight_valid_r && out_free;
  assign drop        = inflight_valid_r && !out_free;

  // ==========================================================================
  // Fetch of the next beat
  // ==========================================================================

  logic                         active_r;
  logic                         head_ready;
  logic                         head_start;
  logic                         start;
  logic        [BEAT_WIDTH-1:0] next_beat_r;
  logic        [           7:0] dataless_count_r;
  logic        [BEAT_WIDTH-1:0] head_beat;
  logic                         head_last;
  logic                         bypass_hit;
  logic                         direct_load;
  logic                         head_read;
  logic                         read_fetch;
  logic                         head_done;
  beat_entry_t                  head_entry;

  assign head_beat = active_r ? next_beat_r : head.first_beat;
  assign head_last = head.dataless ? dataless_count_r == head.dataless_len :
                                     head_beat == head.last_beat;

  assign o_fetch_tracker = replay_valid_r ? replay_r.meta.tracker : head.tracker;
  assign o_fetch_beat = replay_valid_r ? replay_r.bank : head_beat;

  // Snoop data is taken from the bank write only when the bank output is free
  assign bypass_hit = i_bank_write_valid[head_beat] && !i_bank_read_busy[head_beat] &&
      i_bank_write_tracker[head_beat] == head.tracker[INDEX_WIDTH-1:0];

  // A response is ready once its whole line is written and its snoops are
  // collated. One that is not ready starts only while it is alone in the
  // queue, so a ready response waits behind at most one early start, and the
  // responses ahead of it that are not ready wait for their data side by side.
  assign head_ready = head.dataless || !head.from_tracker ||
      i_line_ready[head.tracker[INDEX_WIDTH-1:0]];
  assign head_start = active_r || head_ready || stream_count == COUNT_WIDTH'(1);

  assign direct_load = head_valid && head_start && !replay_valid_r && !inflight_valid_r &&
      out_free && (head.dataless || bypass_hit);
  assign head_read = head_valid && head_start && !replay_valid_r && !head.dataless &&
      !bypass_hit && i_fetch_written;
  assign o_read_request = out_free && !drop && (replay_valid_r || head_read);
  assign read_fetch = o_read_request && i_read_grant;
  assign head_done = direct_load || (read_fetch && !replay_valid_r);
  assign head_pop = head_done && head_last;
  assign start = head_done && !active_r;

  always_comb begin
    logic error;
    logic pass_dirty;
    error = head.dataless ? 1'b0 : bypass_hit ? i_bank_write_error[head_beat] : i_fetch_error;
    pass_dirty = i_fetch_pass_dirty || (bypass_hit && i_bank_write_pass_dirty[head_beat]);

    head_entry.meta.id = head.id;
    head_entry.meta.resp.is_shared = head.is_shared;
    head_entry.meta.resp.pass_dirty = head.dirty_allowed && pass_dirty;
    head_entry.meta.resp.resp = error ? RESP_SLVERR : head.resp;
    head_entry.meta.last = head_last;
    head_entry.bank = head_beat;
    head_entry.meta.tracker = head.tracker;
    head_entry.meta.from_tracker = head.from_tracker;
    head_entry.meta.gated = head.from_tracker && head_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      next_beat_r <= '0;
    end else if (head_done) begin
      active_r    <= !head_last;
      next_beat_r <= head_beat + 1'b1;
    end
  end

  // Error beats of a refused read, up to 256, come from a count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dataless_count_r <= '0;
    end else if (direct_load && head.dataless) begin
      dataless_count_r <= head_last ? '0 : dataless_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_valid_r <= 1'b0;
      replay_valid_r   <= 1'b0;
    end else begin
      inflight_valid_r <= read_fetch;
      if (drop) begin
        replay_valid_r <= 1'b1;
      end else if (read_fetch) begin
        replay_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fetch) begin
      inflight_r <= replay_valid_r ? replay_r : head_entry;
    end
    if (drop) begin
      replay_r <= inflight_r;
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic                         out_load;
  beat_entry_t                  out_next;
  logic        [BEAT_WIDTH-1:0] load_bank;
  beat_meta_t                   out_meta_next;
  logic                         out_release;

  assign out_load  = load_return || direct_load;
  assign out_next  = load_return ? inflight_r : head_entry;
  assign load_bank = out_next.bank;

  // A gated last beat takes its tracker's error as the gate opens, because a
  // snoop error without data can arrive after the beat was fetched
  always_comb begin
    out_meta_next = out_load ? out_next.meta : out_r;
    out_release = i_stream_final[out_meta_next.tracker[INDEX_WIDTH-1:0]];
    if (out_meta_next.gated && out_release &&
        i_stream_error[out_meta_next.tracker[INDEX_WIDTH-1:0]]) begin
      out_meta_next.resp.resp = RESP_SLVERR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_open_r  <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_r <= 1'b1;
      end else if (consume) begin
        out_valid_r <= 1'b0;
      end
      // The gate opens once and stays open so that RVALID never drops
      if (out_load) begin
        out_open_r <= !out_meta_next.gated || out_release;
      end else begin
        out_open_r <= out_open_r || !out_r.gated || out_release;
      end
    end
  end

  // A dataless beat carries whatever the bank drives, since its data is
  // undefined on the port
  always_ff @(posedge i_clk) begin
    if (out_load || !out_open_r) begin
      out_r <= out_meta_next;
    end
    if (out_load) begin
      out_data_r <= i_bank_data[load_bank];
    end
  end

  assign o_r.id                   = out_r.id;
  assign o_r.data                 = out_data_r;
  assign o_r.resp                 = out_r.resp;
  assign o_r.last                 = out_r.last;

  // ==========================================================================
  // Completion
  // ==========================================================================

  assign o_read_done_valid        = consume && out_r.last;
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(direct_load && inflight_valid_r))
  else $error("sal_data_r_stream: two beats loaded in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(drop && read_fetch))
  else $error("sal_data_r_stream: read issued while a beat is dropped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> !replay_valid_r)
  else $error("sal_data_r_stream: replay register overwritten");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && !head.dataless |-> head.first_beat <= head.last_beat)
  else $error("sal_data_r_stream: stream beats out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head.from_tracker |-> 32'(head.tracker) < NUM_TRACKERS)
  else $error("sal_data_r_stream: tracker %0d out of range", head.tracker);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stream_valid |-> o_stream_ready)
  else $error("sal_data_r_stream: stream pushed into a full queue");

  // Early start only when alone, and a started ready response has its line
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> head_ready || stream_count == COUNT_WIDTH'(1))
  else $error("sal_data_r_stream: response started early beside another");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && head_ready && head.from_tracker && !head.dataless && !replay_valid_r
    |-> i_fetch_written)
  else $error("sal_data_r_stream: ready response finds a beat not written");
`endif

endmodule
