# ============================================================================
# M30.sby : sal_mem_port against its M30 mutant from reset
# ============================================================================

[options]
mode prove
vcd_sim on
timeout 900

# scorr merges the registers that match in both copies, which leaves pdr
# only the state that the mutant touches.
[engines]
abc scorr; pdr

[script]
# SYNTHESIS leaves out the unit's own assertions, which would otherwise
# be checked on free inputs.

# Mutated copy
read_slang -D SYNTHESIS --top sal_mem_port rtl/sal_pkg.sv rtl/common/*.sv rtl/sal_mem_queue.sv rtl/sal_mem_port.sv
hierarchy -top sal_mem_port
proc
flatten
rename sal_mem_port gate
design -stash gate

# Original
read_slang -D SYNTHESIS --top sal_mem_port gold/sal_pkg.sv gold/common/*.sv gold/sal_mem_queue.sv gold/sal_mem_port.sv
hierarchy -top sal_mem_port
proc
flatten
rename sal_mem_port gold
design -stash gold

# Miter on shared inputs
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
read_slang --top sal_miter sal_miter.sv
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
module sal_miter (
    input logic i_clk,
    input logic i_rst_n
);
  logic trigger;
  logic started_r = 1'b0;

  miter u_miter (
      .in_i_clk  (i_clk),
      .in_i_rst_n(i_rst_n),
      .trigger   (trigger)
  );

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Reset in the first cycle, free afterwards
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assert (!trigger);
  end
endmodule
