# Mutant 58: the word counter st_k_q and the ring pointer st_half_q also step
# on the last word of a frame and, before the first frame after reset, while no
# word is valid. Only a start sets out_valid_q, and every start reloads both, so
# the stepped values are never read. The output word, the stream read request
# and the bank read address use them only while out_valid_q is set.
# The counter, the pointer, out_valid_q, out_q and the nets computed from them
# are left unmatched, and abc pdr proves from reset each partition that holds
# them. Combinational nets of the rest of the builder are left unmatched too,
# so that each register's input logic forms one partition instead of many
# small ones. These partitions are the same logic on both sides. yosys sat
# proves them by induction, except the header words, whose large multiplexers
# abc pdr merges structurally in a fraction of the time.

# The proof runs at two sessions, as the formal checks do. The mutated line
# does not depend on the number of sessions.

# What the proof assumes:
# - memory_map and techmap turn the ring and prefetch arrays and the indexed
#   part-selects into gates, the same on both sides.
# - setundef ties the bits that an indexed part-select leaves undefined, and
#   undriven nets, to zero on both sides.
# - out_valid_q and out_q start at zero, their reset value, on both sides. The
#   counter and the pointer have no reset and start at any value, chosen
#   separately for each side.
# - A register matched by name is cut, so its value is free in every cycle and
#   the same on both sides. Nothing constrains the ports.

[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_spec_pkg.sv gold/rtl/yl_spec_build.sv --top yl_spec_build -G NumSessions=2
prep -top yl_spec_build
memory_map
techmap t:$shiftx
setundef -zero -undriven -init
setattr -unset init w:st_k_q w:k w:st_half_q

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_spec_pkg.sv gate/rtl/yl_spec_build.sv --top yl_spec_build -G NumSessions=2
prep -top yl_spec_build
memory_map
techmap t:$shiftx
setundef -zero -undriven -init
setattr -unset init w:st_k_q w:k w:st_half_q

[match *]
gold-nomatch st_k_q*
gold-nomatch st_half_q*
gold-nomatch out_valid_q
gold-nomatch out_q
gold-nomatch k
gold-nomatch half_next*
gold-nomatch half_low*
gold-nomatch half_high*
gold-nomatch half_pair*
gold-nomatch pay_word
gold-nomatch pay_lanes
gold-nomatch pay_bits
gold-nomatch keep
gold-nomatch keep_bits
gold-nomatch hdr_word*
gold-nomatch next_word*
gold-nomatch stream_want
gold-nomatch need_line
gold-nomatch accept
gold-nomatch drop_now
gold-nomatch fields
gold-nomatch ip_folded
gold-nomatch opt_term
gold-nomatch p_hdr_last
gold-nomatch p_hdr_len
gold-nomatch p_ip_base
gold-nomatch p_pay_lane
gold-nomatch p_pre_need
gold-nomatch p_rows
gold-nomatch pre_want
gold-nomatch prep_no_ack
gold-nomatch prep_syn
gold-nomatch prep_thl
gold-nomatch prepared
gold-nomatch rd_fire
gold-nomatch start
gold-nomatch tcp_csum
gold-nomatch tcp_folded
gold-nomatch tpl_ip_sum
gold-nomatch tpl_tcp_sum

[strategy sat]
use sat
depth 2
noapply yl_spec_build.tx_word_o
noapply yl_spec_build.tx_word_valid_o
noapply yl_spec_build.bank_rd_o
noapply yl_spec_build.bank_rd_valid_o
noapply yl_spec_build.pre_req_q
noapply yl_spec_build.rd_tag_slot_q
noapply yl_spec_build.rd_tag_stream_q
noapply yl_spec_build.st_req_q
noapply yl_spec_build.p_hdr_q.0
noapply yl_spec_build.p_hdr_q.100
noapply yl_spec_build.p_hdr_q.128
noapply yl_spec_build.p_hdr_q.192
noapply yl_spec_build.p_hdr_q.256
noapply yl_spec_build.p_hdr_q.320
noapply yl_spec_build.p_hdr_q.384
noapply yl_spec_build.p_hdr_q.448
noapply yl_spec_build.p_hdr_q.512

[strategy pdr]
use sby
engine abc pdr
xprop off
apply yl_spec_build.tx_word_o
apply yl_spec_build.tx_word_valid_o
apply yl_spec_build.bank_rd_o
apply yl_spec_build.bank_rd_valid_o
apply yl_spec_build.pre_req_q
apply yl_spec_build.rd_tag_slot_q
apply yl_spec_build.rd_tag_stream_q
apply yl_spec_build.st_req_q
apply yl_spec_build.p_hdr_q.0
apply yl_spec_build.p_hdr_q.100
apply yl_spec_build.p_hdr_q.128
apply yl_spec_build.p_hdr_q.192
apply yl_spec_build.p_hdr_q.256
apply yl_spec_build.p_hdr_q.320
apply yl_spec_build.p_hdr_q.384
apply yl_spec_build.p_hdr_q.448
apply yl_spec_build.p_hdr_q.512
