# ============================================================================
# sal_home_node.sby : bounded proofs of the home node at proof size
# ============================================================================
#
# Every proof task is a bounded model check from reset, to the depth in
# cycles given in its options. The first request is accepted in cycle 3 after
# a one-cycle reset (cycle 4 after the two-cycle reset of the ordering task)
# and the filter clear. The reach tasks must fail: each shows that a proof of
# the same environment reaches a snoop or a filter victim within its depth.
#
#   ordering      depth 17  one active request per line, one response per
#                           request, acknowledge hold, memory and reset rules
#   coherence     depth 19  presence bits cover every copy, one dirty owner
#   races         depth 19  writeback and CleanUnique races on two lines
#   victims       depth 19  filter victims against requests on their line
#   progress      depth 22  no stall of 16 cycles while a request is open
#   reach_snoop   depth 19  a snoop is issued (expected to fail)
#   reach_victim  depth 19  a victim snoop is issued (expected to fail)

[tasks]
ordering
coherence
races
victims
progress
reach_snoop
reach_victim

[options]
mode bmc
ordering:     depth 17
coherence:    depth 19
races:        depth 19
victims:      depth 19
progress:     depth 22
reach_snoop:  depth 19
reach_victim: depth 19
reach_snoop:  expect fail
reach_victim: expect fail
multiclock off
vcd_sim on
aigsmt none

[engines]
abc bmc3

[script]
# Environment per task. Bit n of a cluster read mask enables opcode n and bit n
# of a cluster write mask opcode 0x10 + n. The I/O masks index the pick tables
# of sal_formal_io. Budgets cap the requests of each requester, and MAX_WAIT 0
# makes every answer arrive at the earliest cycle. The victims environment
# uses one filter way, so that the second line of a set makes a victim.
ordering:     read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G MAX_WAIT=1 -G IO_READ_OPS=8'hFF -G IO_WRITE_OPS=4'hF
coherence:    read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
races:        read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F0 -G CLUSTER_WRITE_OPS=8'h78 -G IO_READ_OPS=8'h08 -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
victims:      read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h03 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
progress:     read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0 -G PROGRESS_BOUND=16
reach_snoop:  read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
reach_victim: read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h03 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
prep -top sal_formal_top
flatten

# Memories become flip-flops before the AIGER flow, so that a counterexample
# maps back to the design
memory_map

# Properties per task
ordering:     select -set keep */*p1_* */*p2_* */*mem_* */*rule_* */*monitor_* */reset_quiet */clear_ends
coherence:    select -set keep */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
races:        select -set keep */*p1_* */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
victims:      select -set keep */*p1_* */*p3_* */*p4_* */*cache_* */*shadow_* */*monitor_*
progress:     select -set keep */*p5_progress */*monitor_*
reach_snoop:  select -set keep */reach_snoop
reach_victim: select -set keep */reach_victim
chformal -remove @keep %n

[files]
rtl ../rtl
formal ../formal
