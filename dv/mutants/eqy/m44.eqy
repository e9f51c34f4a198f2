# Mutant 44: the reset loop of the half-compare registers runs one half past
# the last. That register lies outside the array, and the language drops a
# write outside an array, so reset leaves the same state as before.

# The proof runs at two sessions, as the formal checks do. The mutated loop
# does not depend on the number of sessions.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_rx_match.sv --top yl_rx_match -G NumSessions=2
prep -top yl_rx_match
setundef -zero -init

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_rx_match.sv --top yl_rx_match -G NumSessions=2
prep -top yl_rx_match
setundef -zero -init

[strategy sat]
use sat
depth 5
