# Mutant 57: the loop that builds the CRC-32 matrix runs one output bit past
# the last. That bit's row lies outside the matrix, and the language drops a
# write outside an array, so the matrix is unchanged. The matrix is read only
# by crc32_update, so yl_crc32_env, which computes crc32_update at every byte
# count, stands for every unit that uses it. slang refuses an out-of-range
# index in a constant function by default, so the mutant side is read with
# that check turned off.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_crc32_pkg.sv gold/yl_crc32_env.sv --top yl_crc32_env
prep -top yl_crc32_env

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -I gate/rtl gate/rtl/yl_crc32_pkg.sv gate/yl_crc32_env.sv --top yl_crc32_env
prep -top yl_crc32_env

[collect *]
group *

[strategy sat]
use sat
depth 1
