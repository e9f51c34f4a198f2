# Mutant 30: an OPEN sets wait_q, so the cycle after it takes the TIME_WAIT
# step and leaves probe_rto_q loaded from the rto_init of the OPEN cycle.
# The next cycle reloads it, and the two agree while the opened session is
# closed or in SYN_SENT with nothing outstanding and no ACK, which the state
# owner guarantees for the two cycles after an OPEN. yl_rtx_timers_open_env
# applies that rule to the inputs of both designs, and abc pdr proves them
# equal from reset.

# The proof runs at two sessions, as the formal checks do. Every session has
# its own copy of the mutated line in the same generate loop.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_rtx_timers.sv gold/yl_rtx_timers_open_env.sv --top yl_rtx_timers_open_env -G NumSessions=2
prep -top yl_rtx_timers_open_env
flatten
setundef -zero -init

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_rtx_timers.sv gate/yl_rtx_timers_open_env.sv --top yl_rtx_timers_open_env -G NumSessions=2
prep -top yl_rtx_timers_open_env
flatten
setundef -zero -init

[match *]
gold-nomatch *run_q
gold-nomatch *wait_q
gold-nomatch *probe_q
gold-nomatch *probe_rto_q
gold-nomatch *step
gold-nomatch *env_*

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
