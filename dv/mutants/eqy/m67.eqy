# Mutant 67: spec_frame_q leaves reset set, so frame_ack_o shows the staged
# ACK instead of the builder's until the first tx_start loads the register.
# frame_ack_o is the ACK of the frame last started and has no value before a
# start, and the scheduler only samples it for a frame's send note.
# yl_spec_tx_started_env drives the ACK as zero until the first start, and
# abc pdr proves the two designs equal from reset with spec_frame_q, the ACK
# output of yl_spec_tx and the start flag left unmatched. The units below
# yl_spec_tx are not changed by the mutant and are read as black boxes, so
# their outputs are free and equal on both sides.

# The proof runs at two sessions, as the formal checks do. The mutated line
# does not depend on the number of sessions.

[gold]
read_slang --blackboxed-module yl_spec_hdr --blackboxed-module yl_spec_build --blackboxed-module yl_spec_tpl --blackboxed-module yl_spec_arm --blackboxed-module yl_spec_late -D SYNTHESIS -I gold/rtl gold/rtl/yl_pkg.sv gold/rtl/yl_ram_sp.sv gold/rtl/yl_spec_pkg.sv gold/rtl/yl_spec_hdr.sv gold/rtl/yl_spec_build.sv gold/rtl/yl_spec_tpl.sv gold/rtl/yl_spec_arm.sv gold/rtl/yl_spec_late.sv gold/rtl/yl_spec_tx.sv gold/yl_spec_tx_started_env.sv --top yl_spec_tx_started_env -G NumSessions=2
prep -top yl_spec_tx_started_env
flatten
setundef -zero -init

[gate]
read_slang --blackboxed-module yl_spec_hdr --blackboxed-module yl_spec_build --blackboxed-module yl_spec_tpl --blackboxed-module yl_spec_arm --blackboxed-module yl_spec_late -D SYNTHESIS -I gate/rtl gate/rtl/yl_pkg.sv gate/rtl/yl_ram_sp.sv gate/rtl/yl_spec_pkg.sv gate/rtl/yl_spec_hdr.sv gate/rtl/yl_spec_build.sv gate/rtl/yl_spec_tpl.sv gate/rtl/yl_spec_arm.sv gate/rtl/yl_spec_late.sv gate/rtl/yl_spec_tx.sv gate/yl_spec_tx_started_env.sv --top yl_spec_tx_started_env -G NumSessions=2
prep -top yl_spec_tx_started_env
flatten
setundef -zero -init

[match *]
gold-nomatch *spec_frame_q
gold-nomatch u_spec_tx.frame_ack_o
gold-nomatch *env_*

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
xprop off
