# ============================================================================
# M02.sby : sal_mbd against its M02 mutant from reset
# ============================================================================

[options]
mode prove
vcd_sim on
timeout 900

# scorr merges the registers that match in both copies, which leaves pdr
# only the state that the mutant touches.
[engines]
abc scorr; pdr

# The unit is proved at proof size, because at full size pdr did not close
# within the timeout.
[script]
# SYNTHESIS leaves out the unit's own assertions, which would otherwise
# be checked on free inputs.

# Mutated copy
read_slang -D SYNTHESIS --top sal_mbd -G NUM_CLUSTERS=2 -G NUM_PORTS=3 -G NUM_TRACKERS=4 -G MEM_WRITE_IDS=2 rtl/sal_pkg.sv rtl/common/*.sv rtl/sal_mbd_dvm.sv rtl/sal_mbd.sv
hierarchy -top sal_mbd
proc
flatten
rename sal_mbd gate
design -stash gate

# Original
read_slang -D SYNTHESIS --top sal_mbd -G NUM_CLUSTERS=2 -G NUM_PORTS=3 -G NUM_TRACKERS=4 -G MEM_WRITE_IDS=2 gold/sal_pkg.sv gold/common/*.sv gold/sal_mbd_dvm.sv gold/sal_mbd.sv
hierarchy -top sal_mbd
proc
flatten
rename sal_mbd gold
design -stash gold

# Miter on shared inputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_slang --top sal_miter -G NUM_CLUSTERS=2 -G NUM_PORTS=3 gold/sal_pkg.sv sal_miter.sv
hierarchy -top sal_miter
proc
flatten

# Condition of the proof: every register that reset leaves alone, memories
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
    parameter int NUM_CLUSTERS = 4,
    parameter int NUM_PORTS    = 7
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_request_valid,
    input sal_mbd_request_t i_request
);
  logic trigger;
  logic started_r = 1'b0;

  miter u_miter (
      .in_i_clk          (i_clk),
      .in_i_rst_n        (i_rst_n),
      .in_i_request_valid(i_request_valid),
      .in_i_request      (i_request),
      .trigger           (trigger)
  );

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Reset in the first cycle, free afterwards
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assert (!trigger);
  end

  // Requests are limited by the input checks of sal_mbd. Without them a port
  // number past the barrier slots reads an undefined slot state, which each
  // copy may resolve differently.
  always_comb begin
    if (i_rst_n && i_request_valid) begin
      assume (is_mbd_op(i_request.opcode) && 32'(i_request.port) < NUM_PORTS);
      if (i_request.opcode inside {OP_DVM_MESSAGE, OP_DVM_SYNC, OP_DVM_COMPLETE}) begin
        assume (32'(i_request.port) < NUM_CLUSTERS);
      end
    end
  end
endmodule
