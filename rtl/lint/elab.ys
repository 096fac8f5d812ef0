# ============================================================================
# elab.ys : latch, loop and driver checks on the full design
# ============================================================================

hierarchy -check -top sal_home_node
proc
flatten

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*

# Initial values, which synthesis drops
select -assert-none a:init

# Combinational loops, undriven and multiply driven nets. check traces loops
# bit by bit, where scc would report vector feedback that is not a loop.
check -assert
