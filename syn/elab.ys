# =============================================================================
# elab.ys : structural checks after the design is read
# =============================================================================

# Elaborate and flatten
hierarchy -check
proc
flatten
opt_clean

# No latch may be inferred
select -assert-none t:$*latch* t:$_DLATCH* t:$sr t:$_SR*

# No combinational loop, undriven or multiply driven net
check -assert
