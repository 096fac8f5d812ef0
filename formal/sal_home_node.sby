# ============================================================================
# sal_home_node.sby : bounded proofs of the home node at proof size
# ============================================================================

# Reach tasks must fail. Each shows that its environment reaches the case it
# names, and the step of the failure is the depth the case needs.

[tasks]
coherence
races
reach_dr7
reach_dr3
victims
ordering
progress
completion
reach_snoop
reach_victim

[options]
mode bmc
ordering:     depth 17
coherence:    depth 19
races:        depth 19
victims:      depth 19
progress:     depth 22
completion:   depth 32
reach_snoop:  depth 19
reach_victim: depth 19
reach_dr3:    depth 34
reach_dr7:    depth 34
reach_snoop:  expect fail
reach_victim: expect fail
reach_dr3:    expect fail
reach_dr7:    expect fail
timeout 10800
multiclock off
vcd_sim on
aigsmt none

[engines]
abc bmc3

[script]
# Environment per task. Bit n of a cluster read mask enables opcode n and bit n
# of a cluster write mask opcode 0x10 + n. The I/O masks index the pick tables
# of sal_formal_io. Budgets cap the requests of each requester, and MAX_WAIT 0
# makes every answer arrive at the earliest cycle. The victims and completion
# environments use one filter way, so that the second line of a set makes a
# victim.
ordering:     read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G MAX_WAIT=1 -G IO_READ_OPS=8'hFF -G IO_WRITE_OPS=4'hF
coherence:    read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
races:        read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=2 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F0 -G CLUSTER_WRITE_OPS=8'h78 -G IO_READ_OPS=8'h08 -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
victims:      read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h03 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
progress:     read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0 -G PROGRESS_BOUND=16
reach_snoop:  read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h00F2 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h0A -G IO_WRITE_OPS=4'h2 -G FREE_IDS=0
reach_victim: read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h03 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
completion:   read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h01 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0 -G COMPLETION_BOUND=28
reach_dr3:    read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h48 -G IO_READ_OPS=8'h01 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
reach_dr7:    read_slang -D FORMAL -D SYNTHESIS -f rtl/sal_home_node.f -f formal/sal_formal.f --top sal_formal_top -G RESET_CYCLES=1 -G SF_WAYS=1 -G MAX_WAIT=0 -G NUM_LINES=3 -G CLUSTER_REQUESTS=2 -G IO_REQUESTS=1 -G CLUSTER_READ_OPS=16'h0091 -G CLUSTER_WRITE_OPS=8'h08 -G IO_READ_OPS=8'h03 -G IO_WRITE_OPS=4'h0 -G FREE_IDS=0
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
completion:   select -set keep */*p5_within_bound */*monitor_*
reach_snoop:  select -set keep */reach_snoop
reach_victim: select -set keep */reach_victim
reach_dr3:    select -set keep */reach_dr3
reach_dr7:    select -set keep */reach_dr7
chformal -remove @keep %n

[files]
rtl ../rtl
formal ../formal
