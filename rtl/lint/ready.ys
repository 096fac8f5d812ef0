# ============================================================================
# ready.ys : address READY of the ingress driven from flops only
# ============================================================================

hierarchy -check -top sal_ingress
proc
flatten
memory
async2sync
dffunmap
techmap
opt_clean
splitnets -ports

# Every state element is a plain flop, so cutting at it leaves one cycle
select -assert-none t:$mem*
select -assert-none t:$_*DFF* t:$_*LATCH* %u t:$_DFF_P_ %d

# No requester VALID in the cone of AR or AW READY
select -assert-count 7 o:o_ar_ready*
select -assert-count 7 o:o_aw_ready*
select -assert-none o:o_ar_ready* %ci*:-$_DFF_P_ i:i_*_valid* %i
select -assert-none o:o_aw_ready* %ci*:-$_DFF_P_ i:i_*_valid* %i
