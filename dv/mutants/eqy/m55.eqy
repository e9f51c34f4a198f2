# Mutant 55: the shift takes sync_q[Stages+2:0] instead of sync_q[Stages-2:0].
# The bits above the register read as unknown and the assignment keeps only
# the low Stages bits of the concatenation, so the register shifts exactly as
# before. slang refuses an out-of-range part-select by default, so the mutant
# side is read with that check turned off.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_rst_sync.sv --top yl_rst_sync
prep -top yl_rst_sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS -Wno-range-oob -I gate/rtl gate/rtl/yl_rst_sync.sv --top yl_rst_sync
prep -top yl_rst_sync
setundef -zero -init

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
