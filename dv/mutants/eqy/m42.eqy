# Mutant 42: the loop that zeroes the unkept output bytes runs one lane past
# the last. That lane's byte lies outside the data word, and the language
# drops a write outside a vector, so every output is unchanged.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_crc32_pkg.sv gold/rtl/yl_mac_rx.sv --top yl_mac_rx
prep -top yl_mac_rx
setundef -zero -init

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_crc32_pkg.sv gate/rtl/yl_mac_rx.sv --top yl_mac_rx
prep -top yl_mac_rx
setundef -zero -init

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
xprop off
