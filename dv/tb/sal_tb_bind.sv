// ============================================================================
// sal_tb_bind.sv : coherence properties bound into the design
// ============================================================================

// The completion and progress bounds assume answers of bounded latency, which
// the testbench models do not promise, so both are left out here. A run can
// turn them on with +SAL_COMPLETION_BOUND=n and +SAL_PROGRESS_BOUND=n. The
// requester rules on CR, CD, RACK and WACK are left out too, because the error
// tests send stray ones on purpose to reach their rows of the error table.
// The monitor's ports carry the names of the block's own ports.

// A synthesized netlist (SAL_GATE) has no parameters or internals to bind to
`ifndef SAL_GATE
bind sal_home_node sal_props #(
    .NUM_CLUSTERS    (NUM_CLUSTERS),
    .NUM_IO_PORTS    (NUM_IO_PORTS),
    .NUM_TRACKERS    (NUM_TRACKERS),
    .NUM_RESERVED    (NUM_RESERVED),
    .SNOOPS_IN_FLIGHT(SNOOPS_IN_FLIGHT),
    .MEM_READ_IDS    (MEM_READ_IDS),
    .MEM_WRITE_IDS   (MEM_WRITE_IDS),
    .NUM_LINES       (64),
    .LEARN_LINES     (1'b1),
    .ID_BITS         (sal_pkg::REQ_ID_WIDTH),
    .TRACK_DEPTH     (64),
    .ACK_DEPTH       (128),
    .COMPLETION_BOUND(0),
    .PROGRESS_BOUND  (0),
    .STAMP_WIDTH     (32),
    .CHECK_RULES     (1'b0)
) u_props (.*);
`endif
