// ============================================================================
// sal_skid_buffer.sv : two-entry skid buffer, registered both ways
// ============================================================================

module sal_skid_buffer #(
    parameter type T = logic [7:0]
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  T     i_data,
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  // ==========================================================================
  // State
  // ==========================================================================

  logic active_r;
  logic output_valid_r;
  T     output_data_r;
  logic skid_valid_r;
  T     skid_data_r;
  logic push;
  logic pop;
  logic load_output;

  assign o_ready     = active_r && !skid_valid_r;
  assign o_valid     = output_valid_r;
  assign o_data      = output_data_r;

  assign push        = i_valid && o_ready;
  assign pop         = output_valid_r && i_ready;
  assign load_output = !output_valid_r || pop;

  // ==========================================================================
  // Valid flags

  // READY stays low through reset and rises on the first edge after it
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      output_valid_r <= 1'b0;
      skid_valid_r   <= 1'b0;
    end else begin
      active_r <= 1'b1;
      if (load_output) begin
        output_valid_r <= skid_valid_r || push;
      end
      if (skid_valid_r) begin
        skid_valid_r <= !load_output;
      end else begin
        skid_valid_r <= push && !load_output;
      end
    end
  end

  // ==========================================================================
  // Data registers, not reset
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (load_output) begin
      output_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (push && !load_output) begin
      skid_data_r <= i_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> output_valid_r)
  else $error("sal_skid_buffer: skid entry without output entry");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid)
  else $error("sal_skid_buffer: valid dropped before the output was taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(o_data))
  else $error("sal_skid_buffer: output changed before it was taken");
`endif

endmodule
