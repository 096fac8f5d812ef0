// ============================================================================
// sal_age_matrix.sv : age order with oldest-first picks
// ============================================================================

module sal_age_matrix #(
    parameter int N        = 64,
    parameter int REQUESTS = 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [       N-1:0]        i_allocate,
    input  logic [REQUESTS-1:0][N-1:0] i_request,
    output logic [REQUESTS-1:0][N-1:0] o_oldest,
    output logic [       N-1:0][N-1:0] o_older
);

  // One bit per pair (row, column) with row < column, set when row is older
  localparam int PAIRS = N * (N - 1) / 2;

  if (N < 2) begin : g_size_check
    $error("sal_age_matrix: N must be at least 2");
  end

  function automatic int pair_index(input int row, input int column);
    return row * N - row * (row + 1) / 2 + column - row - 1;
  endfunction

  // ==========================================================================
  // Upper triangle
  // ==========================================================================

  logic [PAIRS-1:0] older_r;
  logic [PAIRS-1:0] older_nxt;

  // Among entries allocated together the lower index ends up older
  for (genvar row = 0; row < N; row++) begin : g_row
    for (genvar column = row + 1; column < N; column++) begin : g_column
      localparam int PAIR = pair_index(row, column);

      always_comb begin
        if (i_allocate[column]) begin
          older_nxt[PAIR] = 1'b1;
        end else if (i_allocate[row]) begin
          older_nxt[PAIR] = 1'b0;
        end else begin
          older_nxt[PAIR] = older_r[PAIR];
        end
      end
    end
  end

  // Reset to index order, which is a valid total order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '1;
    end else begin
      older_r <= older_nxt;
    end
  end

  // ==========================================================================
  // Full matrix
  // ==========================================================================

  // Bit j of o_older[i] is set when entry j is older than entry i
  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    for (genvar other = 0; other < N; other++) begin : g_other
      if (other < entry) begin : g_lower
        assign o_older[entry][other] = older_r[pair_index(other, entry)];
      end else if (other > entry) begin : g_higher
        assign o_older[entry][other] = !older_r[pair_index(entry, other)];
      end else begin : g_self
        assign o_older[entry][other] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Oldest requester per request vector
  // ==========================================================================

  for (genvar request = 0; request < REQUESTS; request++) begin : g_request
    for (genvar entry = 0; entry < N; entry++) begin : g_entry
      assign o_oldest[request][entry] = i_request[request][entry] &&
                                        (i_request[request] & o_older[entry]) == '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar request = 0; request < REQUESTS; request++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_oldest[request]))
    else $error("sal_age_matrix: more than one oldest entry for request vector %0d", request);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_request[request] != '0) == (o_oldest[request] != '0))
    else $error("sal_age_matrix: requests present but no oldest entry in vector %0d", request);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_oldest[request] & ~i_request[request]) == '0)
    else $error("sal_age_matrix: oldest entry of vector %0d is not requesting", request);
  end
`endif

endmodule
