# ============================================================================
# M12.sby : sal_data_buffer against its M12 mutant from reset
# ============================================================================

[options]
mode prove
vcd_sim on
timeout 1800

# scorr merges the registers that match in both copies, which leaves pdr
# only the state that the mutant touches.
[engines]
abc scorr; pdr

# The unit is proved with four trackers, because the line RAMs become
# flip-flops in the proof. The mutated line does not depend on the tracker
# count.
[script]
# SYNTHESIS leaves out the unit's own assertions, which would otherwise
# be checked on free inputs.

# Mutated copy, with o_mbd_stream_ready taken out of the miter's own
# comparison and compared in sal_miter instead
read_slang -D SYNTHESIS --top sal_data_buffer -G NUM_TRACKERS=4 rtl/sal_pkg.sv rtl/common/*.sv rtl/sal_data_r_stream.sv rtl/sal_data_buffer.sv
hierarchy -top sal_data_buffer
proc
flatten
rename sal_data_buffer gate
delete -port gate/o_mbd_stream_ready
setattr -set keep 1 gate/o_mbd_stream_ready
design -stash gate

# Original, likewise
read_slang -D SYNTHESIS --top sal_data_buffer -G NUM_TRACKERS=4 gold/sal_pkg.sv gold/common/*.sv gold/sal_data_r_stream.sv gold/sal_data_buffer.sv
hierarchy -top sal_data_buffer
proc
flatten
rename sal_data_buffer gold
delete -port gold/o_mbd_stream_ready
setattr -set keep 1 gold/o_mbd_stream_ready
design -stash gold

# Miter on shared inputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
expose miter/gold.o_mbd_stream_ready miter/gate.o_mbd_stream_ready
cd miter
rename gold.o_mbd_stream_ready gold_mbd_stream_ready
rename gate.o_mbd_stream_ready gate_mbd_stream_ready
cd ..
read_slang --top sal_miter gold/sal_pkg.sv sal_miter.sv
hierarchy -top sal_miter
proc
flatten

# Condition of the proof: every register that reset leaves alone, line RAMs
# included, starts at zero in both copies, so that both copies leave the
# first reset in the same state.
memory_map
zinit -all
setundef -undriven -anyseq

# rtl/ holds the mutant and gold/ the design, as run.sh lays out the tree
[files]
rtl
gold

[file sal_miter.sv]
module sal_miter
  import sal_pkg::*;
#(
    parameter int NUM_PORTS = 7
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_mbd_stream_valid,
    input sal_read_stream_t i_mbd_stream
);
  logic trigger;
  logic gold_mbd_stream_ready;
  logic gate_mbd_stream_ready;
  logic started_r = 1'b0;

  miter u_miter (
      .in_i_clk             (i_clk),
      .in_i_rst_n           (i_rst_n),
      .in_i_mbd_stream_valid(i_mbd_stream_valid),
      .in_i_mbd_stream      (i_mbd_stream),
      .gold_mbd_stream_ready(gold_mbd_stream_ready),
      .gate_mbd_stream_ready(gate_mbd_stream_ready),
      .trigger              (trigger)
  );

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Reset in the first cycle, free afterwards
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assert (!trigger);
  end

  // The port named by the sal_mbd stream is limited by the input check of
  // sal_data_buffer. READY is compared only while VALID is asserted outside
  // reset, because a READY without VALID completes no transfer under the
  // AXI4 rules that the interface specification (section 2.8) applies to
  // every channel, and the R stream FIFOs ignore a push in a reset cycle.
  always_comb begin
    if (i_rst_n && i_mbd_stream_valid) begin
      assume (32'(i_mbd_stream.port) < NUM_PORTS);
      assert (gold_mbd_stream_ready == gate_mbd_stream_ready);
    end
  end
endmodule
