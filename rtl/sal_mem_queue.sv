// ============================================================================
// sal_mem_queue.sv : memory request slots with same-line order
// ============================================================================

module sal_mem_queue
  import sal_pkg::*;
#(
    parameter int MEM_WRITE_IDS = 16,
    parameter int SLOTS         = 4,
    parameter int PORT_INDEX    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_request_valid,
    output logic             o_request_ready,
    input  sal_mem_request_t i_request,

    input logic [MEM_WRITE_IDS-1:0]                      i_write_live,
    input logic [MEM_WRITE_IDS-1:0][LINE_ADDR_WIDTH-1:1] i_write_line,
    input logic [MEM_WRITE_IDS-1:0]                      i_write_retire,
    input logic [MEM_WRITE_IDS-1:0]                      i_write_grant,

    input  logic             i_read_room,
    input  logic             i_write_room,
    output logic             o_issue_read,
    output sal_mem_request_t o_read,
    output logic             o_issue_write,
    output sal_mem_request_t o_write
);

  localparam int WRITE_ID_WIDTH = MEM_WRITE_IDS > 1 ? $clog2(MEM_WRITE_IDS) : 1;

  // Line bit 0 is the port's own interleave bit, so it is never compared
  typedef logic [LINE_ADDR_WIDTH-1:1] port_line_t;

  function automatic logic [WRITE_ID_WIDTH-1:0] write_index(input logic [MEM_WRITE_IDS-1:0] onehot);
    logic [WRITE_ID_WIDTH-1:0] index;
    index = '0;
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      index |= onehot[id] ? WRITE_ID_WIDTH'(id) : '0;
    end
    return index;
  endfunction

  function automatic sal_mem_request_t select_slot(input logic [SLOTS-1:0] select,
                                                   input sal_mem_request_t [SLOTS-1:0] slots);
    sal_mem_request_t picked;
    picked = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      picked |= select[slot] ? slots[slot] : '0;
    end
    return picked;
  endfunction

  // ==========================================================================
  // Slots
  // ==========================================================================

  logic             [SLOTS-1:0]                     slot_valid_r;
  sal_mem_request_t [SLOTS-1:0]                     slot_r;
  logic             [SLOTS-1:0]                     write_wait_r;
  logic             [SLOTS-1:0][WRITE_ID_WIDTH-1:0] write_wait_id_r;
  logic             [SLOTS-1:0][         SLOTS-1:0] line_wait_r;
  logic             [SLOTS-1:0]                     slot_ready;
  logic             [SLOTS-1:0]                     read_request;
  logic             [SLOTS-1:0]                     write_request;
  logic             [SLOTS-1:0]                     read_oldest;
  logic             [SLOTS-1:0]                     write_oldest;
  logic             [SLOTS-1:0]                     free_slot;
  logic             [SLOTS-1:0]                     push_slot;
  logic             [SLOTS-1:0]                     issued_slots;
  logic                                             push;

  // A slot waits for the B of every earlier write to its line and for every
  // older slot of its line, so one line leaves in arrival order.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_ready[slot] = slot_valid_r[slot] && !write_wait_r[slot] && line_wait_r[slot] == '0;
      read_request[slot] = slot_ready[slot] && !slot_r[slot].is_write;
      write_request[slot] = slot_ready[slot] && slot_r[slot].is_write;
    end
  end

  assign free_slot       = ~slot_valid_r;
  assign push_slot       = free_slot & (~free_slot + 1'b1);
  assign o_request_ready = free_slot != '0;

  // One age order serves both picks
  /* verilator lint_off PINCONNECTEMPTY */
  sal_age_matrix #(
      .N       (SLOTS),
      .REQUESTS(2)
  ) u_age (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_allocate(push ? push_slot : '0),
      .i_request ({write_request, read_request}),
      .o_oldest  ({write_oldest, read_oldest}),
      .o_older   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Incoming request
  // ==========================================================================

  port_line_t                     input_line;
  logic       [MEM_WRITE_IDS-1:0] input_write_hit;
  logic       [        SLOTS-1:0] input_slot_hit;
  logic                           input_clear;
  logic                           input_taken;

  assign input_line = i_request.line[LINE_ADDR_WIDTH-1:1];

  always_comb begin
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      input_write_hit[id] = i_write_live[id] && i_write_line[id] == input_line;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      input_slot_hit[slot] = slot_valid_r[slot] &&
                             slot_r[slot].line[LINE_ADDR_WIDTH-1:1] == input_line;
    end
  end

  assign input_clear = input_write_hit == '0 && input_slot_hit == '0;
  assign input_taken = i_request_valid && o_request_ready;

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic read_waiting;
  logic write_waiting;
  logic issue_read_slot;
  logic issue_write_slot;
  logic issue_read_input;
  logic issue_write_input;

  // The oldest ready slot of each kind goes first. The incoming request goes
  // straight out only when no slot of its kind is ready, to keep the miss path
  // one cycle short.
  assign read_waiting = read_request != '0;
  assign write_waiting = write_request != '0;
  assign issue_read_slot = read_waiting && i_read_room;
  assign issue_write_slot = write_waiting && i_write_room;
  assign issue_read_input  = input_taken && input_clear && !i_request.is_write &&
                             !read_waiting && i_read_room;
  assign issue_write_input = input_taken && input_clear && i_request.is_write &&
                             !write_waiting && i_write_room;
  assign push = input_taken && !issue_read_input && !issue_write_input;

  assign o_issue_read = issue_read_slot || issue_read_input;
  assign o_issue_write = issue_write_slot || issue_write_input;
  assign o_read = read_waiting ? select_slot(read_oldest, slot_r) : i_request;
  assign o_write = write_waiting ? select_slot(write_oldest, slot_r) : i_request;

  assign issued_slots      = (issue_read_slot ? read_oldest : '0) |
                             (issue_write_slot ? write_oldest : '0);

  // ==========================================================================
  // Slot update
  // ==========================================================================

  logic [WRITE_ID_WIDTH-1:0] grant_id;
  logic [WRITE_ID_WIDTH-1:0] input_hit_id;
  logic                      input_after_issue;
  logic                      input_write_wait;
  logic [WRITE_ID_WIDTH-1:0] input_write_wait_id;
  logic [         SLOTS-1:0] slot_after_issue;

  // Two live writes never share a line, so a slot waits for one write at most.
  // A request that arrives as an older write of its line leaves takes that
  // write's new ID, since the slot it matched is gone.
  assign grant_id = write_index(i_write_grant);
  assign input_hit_id = write_index(input_write_hit);
  assign input_after_issue = issue_write_slot && (input_slot_hit & write_oldest) != '0;
  assign input_write_wait    = input_after_issue ||
                               (input_write_hit != '0 && !i_write_retire[input_hit_id]);
  assign input_write_wait_id = input_after_issue ? grant_id : input_hit_id;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_after_issue[slot] = issue_write_slot && (line_wait_r[slot] & write_oldest) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r    <= '0;
      write_wait_r    <= '0;
      write_wait_id_r <= '0;
      line_wait_r     <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (push && push_slot[slot]) begin
          slot_valid_r[slot]    <= 1'b1;
          write_wait_r[slot]    <= input_write_wait;
          write_wait_id_r[slot] <= input_write_wait_id;
          line_wait_r[slot]     <= input_slot_hit & ~issued_slots;
        end else begin
          if (issued_slots[slot]) begin
            slot_valid_r[slot] <= 1'b0;
          end
          if (slot_after_issue[slot]) begin
            write_wait_r[slot]    <= 1'b1;
            write_wait_id_r[slot] <= grant_id;
          end else if (i_write_retire[write_wait_id_r[slot]]) begin
            write_wait_r[slot] <= 1'b0;
          end
          line_wait_r[slot] <= line_wait_r[slot] & ~issued_slots;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push && push_slot[slot]) begin
        slot_r[slot] <= i_request;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Arrival numbers for the order check only
  logic [SLOTS-1:0][31:0] arrival_r;
  logic [31:0] arrival_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_count_r <= '0;
    end else if (input_taken) begin
      arrival_count_r <= arrival_count_r + 1;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (push && push_slot[slot]) begin
        arrival_r[slot] <= arrival_count_r;
      end
    end
  end

  function automatic logic older_slot_on_line(input logic [SLOTS-1:0] issued);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = 0; other < SLOTS; other++) begin
        found |= issued[slot] && slot_valid_r[other] && other != slot &&
                 slot_r[other].line == slot_r[slot].line &&
                 arrival_r[other] < arrival_r[slot];
      end
    end
    return found;
  endfunction

  function automatic logic hits_live_write(input port_line_t line);
    logic found;
    found = 1'b0;
    for (int id = 0; id < MEM_WRITE_IDS; id++) begin
      found |= i_write_live[id] && i_write_line[id] == line;
    end
    return found;
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_request_valid |-> i_request.line[0] == 1'(PORT_INDEX))
  else $error("sal_mem_queue %0d: request for the other interleave", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !older_slot_on_line(issued_slots))
  else $error("sal_mem_queue %0d: request passed an older one of its line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_read_input || issue_write_input |-> input_slot_hit == '0)
  else $error("sal_mem_queue %0d: incoming request passed a slot of its line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_read |-> !hits_live_write(
      o_read.line[LINE_ADDR_WIDTH-1:1]
  ))
  else $error("sal_mem_queue %0d: read issued before the B of a write to its line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_write |-> !hits_live_write(
      o_write.line[LINE_ADDR_WIDTH-1:1]
  ))
  else $error("sal_mem_queue %0d: write issued before the B of a write to its line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_read && o_issue_write |-> o_read.line != o_write.line)
  else $error("sal_mem_queue %0d: read and write of one line issued together", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(input_write_hit))
  else $error("sal_mem_queue %0d: two live writes on one line", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(input_after_issue && input_write_hit != '0))
  else $error("sal_mem_queue %0d: request waits for two writes", PORT_INDEX);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_wait_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_after_issue[slot] |-> !write_wait_r[slot])
    else $error("sal_mem_queue %0d: slot %0d waits for two writes", PORT_INDEX, slot);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_write_retire))
  else $error("sal_mem_queue %0d: more than one write retired in a cycle", PORT_INDEX);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_write |-> $onehot(
      i_write_grant
  ) && (i_write_grant & i_write_live) == '0)
  else $error("sal_mem_queue %0d: write issued without a free ID", PORT_INDEX);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (line_wait_r[slot] & ~slot_valid_r) == '0)
    else $error("sal_mem_queue %0d: slot %0d waits on an empty slot", PORT_INDEX, slot);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[slot] && write_wait_r[slot] |-> i_write_live[write_wait_id_r[slot]])
    else $error("sal_mem_queue %0d: slot %0d waits on a write that is not live", PORT_INDEX, slot);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_valid_r[slot] |-> !line_wait_r[slot][slot])
    else $error("sal_mem_queue %0d: slot %0d waits on itself", PORT_INDEX, slot);
  end
`endif

endmodule
