# Library cells that synthesis may not use

# The platform's list: cells of fractional drive, scan flops and clock gates, which the layout flow
# places itself where it needs them
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
