# Mutant 18: the retry limit leaves run_q set for one cycle. limit_q is set in
# the same cycle and masks the extra expiry, and wait_q is clear because the
# limit is reached outside TIME_WAIT, so run_q, limit_q, wait_q and expire are
# left unmatched and abc pdr proves the rest equal from reset.

# The proof runs at two sessions, as the formal checks do. Every session has
# its own copy of the mutated line in the same generate loop.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_rtx_timers.sv --top yl_rtx_timers -G NumSessions=2
prep -top yl_rtx_timers
setundef -zero -init

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_rtx_timers.sv --top yl_rtx_timers -G NumSessions=2
prep -top yl_rtx_timers
setundef -zero -init

[match *]
gold-nomatch run_q
gold-nomatch limit_q
gold-nomatch wait_q
gold-nomatch expire

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
