# =============================================================================
# elab.ys : structural checks after the design is read
# =============================================================================

# Black boxes and their pins
hierarchy -check

# read_slang lowers every process itself, so proc would find nothing to do
select -assert-none w:* c:* m:* %u %u %n

# No latch may be inferred
select -assert-none t:$*latch* t:$_DLATCH* t:$sr t:$_SR*

# No combinational loop, undriven or multiply driven net
check -assert
