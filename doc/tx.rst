Transmit scheduler and frame builder
====================================

``yl_tx_sched`` decides which frame goes out next and ``yl_spec_tx`` builds
it. The scheduler makes one decision per frame, while the current frame is
still on the wire, and hands a frame descriptor to the builder. The builder
fetches the session header template, computes both checksums, prefetches the
first payload lines and then reports that word 0 is ready. The scheduler
starts the frame through its grant register, and from then on the builder
presents one 64-bit word a cycle to ``yl_mac_tx`` until the last word.

The builder is split into submodules. ``yl_spec_hdr`` builds and stores
the session header templates. ``yl_spec_build`` prepares the next frame and
streams the current one. ``yl_spec_tx`` instantiates both with the
speculative path (see `Speculative path`_).

Frames
------

Every frame is IPv4 with a 20-byte header and TCP without options, except
the SYN, which carries the MSS and window scale options (8 bytes). The
builder supplies the frame from the destination MAC up to the last payload
byte. ``yl_mac_tx`` adds the preamble, the padding to 60 bytes and the FCS.

.. list-table:: Frames built
   :header-rows: 1

   * - Descriptor
     - TCP flags
     - Sequence
     - ACK field
     - Payload
   * - ``CLS_DATA``, ``CLS_RTX``
     - ACK, PSH
     - ``desc.seq``
     - ``rcv_nxt``
     - ``desc.len`` bytes from the bank
   * - ``CTL_SYN``
     - SYN
     - ``desc.seq`` (the ISS)
     - 0
     - none, options MSS and window scale
   * - ``CTL_FIN``
     - FIN, ACK
     - ``desc.seq``
     - ``rcv_nxt``
     - none
   * - ``CTL_RST``
     - RST, ACK
     - ``desc.seq``
     - ``rcv_nxt``
     - none
   * - ``CTL_RST_ANSWER``
     - RST
     - ``desc.seq`` (the ACK value it answers)
     - 0
     - none
   * - ``CTL_ACK``, ``CTL_PROBE``
     - ACK
     - ``desc.seq``
     - ``rcv_nxt``
     - none

The ACK field of a frame with the ACK flag is ``status[s].rcv_nxt`` in the
cycle the builder accepts the descriptor, and the same value is driven on ``frame_ack`` from the start of
the frame until the next start. The window field is ``cfg.rcv_wnd`` as
written, without scaling, on every segment including the SYN. The IPv4
header has TOS 0, ID 0, DF set and TTL ``cfg.ip_ttl``. The SYN options are
laid out as MSS (kind 2, ``sess_cfg.mss``), one NOP, then window scale
(kind 3, ``sess_cfg.rcv_wscale`` when ``sess_cfg.wscale_en`` is set,
otherwise ``cfg.rcv_wscale``).

.. list-table:: Byte positions in the frame
   :header-rows: 1

   * - Field
     - Untagged
     - With 802.1Q tag
   * - EtherType 0x0800
     - 12
     - 16
   * - IPv4 header
     - 14
     - 18
   * - IPv4 header checksum
     - 24
     - 28
   * - TCP header
     - 34
     - 38
   * - TCP checksum
     - 50 (word 6, lanes 2 and 3)
     - 54 (word 6, lanes 6 and 7)
   * - First payload byte
     - 54 (word 6, lane 6)
     - 58 (word 7, lane 2)

Checksums
~~~~~~~~~

The template holds two partial sums computed at OPEN: the IPv4 header sum of
the static fields and the TCP pseudo-header sum of the two addresses, the
protocol and the two ports. Per frame, the builder adds the IPv4 total
length to the first, and the TCP length, sequence, ACK, data offset and
flags, window, SYN options and ``desc.sum`` to the second. ``desc.sum`` is
the stored ones' complement sum of the payload, so the payload is never read
to compute a checksum. The terms are added as wide integers and folded twice
at the end.

When the folded sum is 0xFFFF the checksum field is sent as 0x0000, as a
full computation gives it (RFC 1624, section 3). It is never replaced by
0xFFFF. The folded sum cannot be 0x0000 because the protocol number is
always one of its terms.

Session header templates
------------------------

When you issue OPEN for a session, ``hdr_valid[s]`` clears in the next cycle
and the template is rebuilt from ``sess_cfg[s]``, ``cfg.local_mac`` and
``cfg.ip_ttl`` as they are in the cycle after the OPEN. Each template is two
256-bit rows of ``yl_ram_sp`` (64 x 256, ``fakeram7_64x256`` on ASAP7) in
frame byte order, with the partial sums in bytes 60 to 63, which no header
uses. ``hdr_valid[s]`` sets once both rows are written, 12 cycles after the
OPEN when no other build is queued. OPENs of different sessions are queued
and built one at a time, lowest session first. Template reads of the builder
have priority on the RAM port, and every frame preparation takes two read
cycles. A second RAM of the same shape holds a copy for the speculative
path, which reads both rows of the armed session at every ARM. A build
writes both copies in a cycle in which neither is read.

You must not change ``sess_cfg[s]`` between the OPEN and ``hdr_valid[s]``.

Scheduler
---------

Classes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Request
     - Descriptor
   * - armed
     - ``spec_sched.go`` from ``yl_spec_tx``
     - none, the staging buffer supplies the frame
   * - retransmit
     - head of the ``yl_rtx`` queue (``rtx_req``)
     - ``rtx_req`` as given, class ``CLS_RTX``
   * - new data
     - ``data_req[s]``
     - ``seq`` = ``snd_nxt``, ``len`` and ``sum`` from ``unsent_len[s]``
       and ``unsent_sum[s]``
   * - control
     - ``ctl_req[s]``, ``ctl_kind[s]``
     - length 0, ``seq`` as in the table below

.. list-table:: Control sequence numbers
   :header-rows: 1

   * - Kind
     - ``seq``
   * - ``CTL_SYN``
     - ``snd_una``, which is the ISS for the first SYN and every SYN sent again
   * - ``CTL_PROBE``
     - ``snd_una - 1``
   * - ``CTL_RST_ANSWER``
     - ``rst_seq[s]``
   * - ``CTL_FIN``
     - the commit tail, which is ``snd_nxt`` for the first FIN and
       ``snd_nxt - 1`` for every FIN sent again
   * - ``CTL_ACK``, ``CTL_RST``
     - ``snd_nxt``

The request inputs of the three ordinary classes are registered once
(``data_req_q``, ``ctl_req_q``, ``ctl_kind_q`` and the retransmit head). A
``CTL_RST`` request with ``rst_answer[s]`` set is registered as
``CTL_RST_ANSWER``, the answer to an unacceptable ACK in SYN_SENT. Its
sequence number is registered with the control pick from the same cycle of
``yl_tcp_state`` as the kind, because a SYN-ACK accepted in the next cycle
overwrites ``rst_seq`` with ISS + 1, which must never go out in an RST
without ACK. An answer withdrawn by that SYN-ACK can still be sent once with
its old sequence number, which the peer drops or answers with an ACK. A
session is eligible in an ordinary class when its request is set, its
``in_flight`` bit is clear, its ``hdr_valid`` bit is set and it is not held
back (see `Sessions held back`_). The retransmit class follows the order of
the ``yl_rtx`` queue. The data and control classes are round-robin: after a
grant to session ``s`` the search of that class starts at ``s + 1``.

Armed class and reservation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The armed class never goes through the decision and the prep slot. It acts
on the grant register directly, which is set in cycle ``t`` as follows:

.. list-table::
   :header-rows: 1

   * - Condition in cycle ``t``
     - Grant register
   * - ``go`` and ``start_ok_next``
     - speculative frame, ``tx_start`` and ``tx_start_spec`` high in ``t + 1``
   * - ``reserve`` or ``go`` high
     - no ordinary frame
   * - otherwise ``start_ok_next`` and ``prep_done``
     - the prepared ordinary frame

A frame whose grant register is already set still starts, so the last
ordinary ``tx_start`` can be in the cycle in which ``reserve`` rises. A
prepared ordinary frame stays in the builder's prep slot while the port is
reserved or the armed frame goes ahead of it, and it starts in the first
allowed slot after that. Decisions go on while the port is reserved, so the
next ordinary frame is ready when the reservation ends. ``go`` is
combinational from the strategy port and reaches only the grant register and
the speculative in-flight bit.

At the speculative ``tx_start`` the scheduler takes the session, sequence
and length of the frame from ``spec_sched`` for its send note, and marks the
session in flight with a separate bit, so a note of an ordinary frame of the
same session cannot clear it. The note at the frame's ``tx_end`` has class
``CLS_SPEC``, the ACK on ``frame_ack`` and ``aborted`` from ``tx_end``, which
is also set for a start withdrawn in its own cycle. The speculative in-flight
bit clears two cycles after the note, as ``in_flight`` does.

Sessions held back
~~~~~~~~~~~~~~~~~~

Two rules keep stale or late frames off the wire:

.. list-table::
   :header-rows: 1

   * - Session
     - Held back
     - Frames allowed
   * - the session of ``spec_sched`` while ``armed`` is high, and while its
       frame is in flight
     - from the eligibility of the cycle in which ``armed`` is high
     - a pure ACK (``CTL_ACK``) while ``ack_hold`` is low
   * - a session killed by ``kill``
     - from the kill cycle to its next OPEN on ``cmd``
     - control frames of kind ``CTL_RST`` or ``CTL_RST_ANSWER``

A pure ACK of the armed session carries ``snd_nxt``, which is the sequence
number of the armed frame as well. It can therefore go out ahead of the
armed frame but never after it, where its sequence number would be stale.
``spec_sched.ack_hold`` is high while the port is reserved or the frame is
committed. While it is low, a COMMIT raises ``go`` in its own cycle, which
blocks an ordinary grant in that cycle, so a pure ACK that is granted
before the commit starts ahead of the armed frame and delays it by at most
that one frame. A frame of the armed session that waits in the prep slot is
dropped while ``armed`` is high, except a pure ACK while ``ack_hold`` is
low. Such a frame can already be decided when the arm lands or the commit
arrives, either in the prep slot or decided from a pick of the cycle before.
The builder lets the preparation finish, keeps ``prep_done`` low and then
frees the slot without a start. The scheduler sees ``prep_ready`` return while it holds an
accepted frame that has not started, and clears that session's ``in_flight``
bit at once, because nothing was sent. The frame is decided again after the
disarm, since the need for an ACK is recomputed from ``rcv_nxt !=
ack_sent`` and a window probe stays owed until its note. An arm is refused
while the session has unsent data or a retransmission in progress, so only a
pure ACK or a window probe can be dropped, and an assertion checks it.

A kill squashes every registered offer and pick of the session. A pick
registered before the kill is dropped at the decision in the kill cycle, and
from then on the session is eligible only with an RST request. Frames of the
session decided before the kill start ahead of its RST, so no other frame of
the session starts after its kill RST (``CTL_RST``) until the next OPEN. An
assertion checks this at every ``tx_start``. The SYN_SENT answer
(``CTL_RST_ANSWER``) is not a kill. The session stays in SYN_SENT and can
send more answers and SYN retransmissions after it, so the assertion leaves
it out. An answer still owed when ABORT closes the session is the only frame
it can send before the next OPEN.

Priority and aging
~~~~~~~~~~~~~~~~~~

Among the ordinary classes, retransmit is chosen over new data, and new data
over control. Each class has an age counter that counts the decisions in
which the class had an eligible request and lost. It is cleared only when
the class wins, and it holds its value while the class has no eligible
request, because a session's own frame masks its other requests between two
decisions. A class whose counter has reached ``AgeLimit`` (4) is aged and is
chosen before every class that is not aged. ``AgeLimit`` must be at least 2,
because with 1 the control class can starve while retransmit and data age in
turn, and elaboration stops with an error below that. Among aged classes the normal
order applies. A dropped frame counts as a win for its class.

.. list-table:: Waiting bounds of the ordinary classes, counted in decisions
   :header-rows: 1

   * - Bound
     - Value
   * - A class with an eligible request is passed over at most
     - ``AgeLimit + 2`` = 6 decisions
   * - A session waiting in a class sees each other session of that class
       granted at most
     - once
   * - A session waits in its class for at most
     - ``NumSessions - 1`` = 31 grants of that class
   * - A session request, counted over consecutive decisions in which it
       stays eligible
     - ``NumSessions * (AgeLimit + 2) + NumSessions - 1`` decisions

A session's request is counted again from zero whenever its own frame masks
it, because the session is then being served. Counted over every decision in
which it is eligible, a session's new data has no bound of its own: its
retransmissions outrank it, so a long go-back of that session can hold its
data while the other sessions keep their turns. The go-back length, at most
the 32 records of the session, bounds that wait in operation.

The armed class sits above all three. It takes no decision, so the bounds
above, counted in decisions, hold with it. In time, one reservation holds
back every ordinary start for at most ``RESV_LIMIT`` ticks plus one frame,
the frame whose grant was already registered when ``reserve`` rose. A commit
adds at most one speculative frame ahead of the prepared one. Because only
one speculative frame exists at a time and a new arm needs the check
pipeline, each ordinary class waits at most its bound in decisions plus one
reservation and one speculative frame per arm.

In-flight bit
~~~~~~~~~~~~~

The scheduler sets ``in_flight[s]`` in the cycle it decides for session
``s`` and clears it so that it is low from two cycles after the send note.
A note in cycle ``n`` reaches the published state in ``n + 1`` and
``data_req_q`` in ``n + 2``, so no decision is ever made on eligibility that
predates the session's last frame. A session can therefore have only one
ordinary frame decided or on the wire at a time. ``in_flight`` as published
also includes the session of the speculative frame from its ``tx_start``
until two cycles after its note.

An OPEN in the decision cycle for that same session blocks the decision. The
retransmit head is not taken again for two cycles after a pop, so
``yl_rtx`` must present its next head on ``rtx_req`` within two cycles of
``rtx_req_pop``. The retransmit head is picked from the registered copy of
``rtx_req``, but it wins a decision only while ``rtx_req_valid`` is still high
in that cycle, so an offer that ``yl_rtx`` withdraws is never popped.

Timing
------

Decision and preparation
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: A data request on an idle port
   :header-rows: 1

   * - Cycle
     - Event
   * - ``r``
     - ``data_req[s]`` high
   * - ``r + 1``
     - ``data_req_q[s]`` high, round-robin pick
   * - ``r + 2``
     - decision, ``rtx_req_pop`` for a retransmission
   * - ``r + 3``
     - ``in_flight[s]`` high, descriptor built from ``status`` and
       ``unsent``
   * - ``r + 4``
     - ``prep_valid``, descriptor accepted by the builder, template read
   * - ``r + 10``
     - ``prep_done``
   * - ``r + 11``
     - ``tx_start`` (grant register), word 0 on ``tx_word``
   * - ``r + 12``
     - /S/ on the 25GMII lane

Preparation takes 6 cycles from the accepted descriptor to ``prep_done``
when the bank answers at once. It also waits for the first two payload lines
(one if the payload fits in one line), so a refused bank read or a read of
the frame on the wire, which has priority, can add a few cycles. The tests
measured 6 to 16 cycles.

The grant register is set in the cycle after one in which both
``start_ok_next`` and ``prep_done`` are high, and it is high for one cycle.
The builder presents word 0 in the same cycle as ``tx_start``, straight from
the prepared header, and word ``k`` in cycle ``tx_start + k``.

Back-to-back frames
~~~~~~~~~~~~~~~~~~~

The prep slot is freed by ``tx_start``, so the next decision is made in the
following cycle and the next frame is prepared 9 cycles after the start of
the current one (more with refused bank reads). The shortest frame occupies
the lane for longer than that, so when another session has a request
waiting, ``tx_start`` follows ``start_ok_next`` with no idle word beyond the
gap. A session cannot be sent back to back with itself because of the
in-flight bit: its next frame starts about 12 cycles after the end of its
previous one.

Payload stream
~~~~~~~~~~~~~~

The payload starts at bank offset ``seq mod 4096``. The builder reads whole
16-byte lines and keeps them in a ring of four. Because every output word
advances the payload by exactly 8 bytes, the realignment from the bank
offset to the payload lane is one byte rotation, fixed for the frame, over
two consecutive half-lines. The first two lines are read during preparation
and the rest from the start on, while the header words are sent. A ring
slot is read again only after both of its halves have been used. The ring
then holds at least two lines ahead of the word being built, so an isolated
refused read (``bank_rd_ready`` low) never delays a word.

Send note
~~~~~~~~~

``tx_note`` is driven in the cycle ``tx_end.valid`` is high. It carries the
class, kind, session, sequence and length of the descriptor, the ACK the
frame carried (``frame_ack``) and ``tx_end.aborted``.

Interfaces between the two units
--------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``prep_valid``, ``prep_desc``
     - scheduler to builder
     - next frame; held until ``prep_ready``
   * - ``prep_ready``
     - builder to scheduler
     - prep slot free; low in reset and from acceptance to the frame's
       ``tx_start`` or drop
   * - ``prep_done``
     - builder to scheduler
     - word 0 can be presented
   * - ``frame_ack``
     - builder to scheduler
     - ACK field of the frame last started
   * - ``tx_start``
     - scheduler to builder and MAC
     - grant register, one cycle
   * - ``tx_start_spec``
     - scheduler to builder and MAC
     - the start is the speculative frame, and the prep slot keeps its frame
   * - ``spec_sched.armed``, ``spec_sched.session``
     - ``yl_spec_tx`` to builder
     - a frame of this session in the prep slot is dropped

Speculative path
----------------

The speculative path stages one order frame at a time. ``yl_spec_tpl``
stores the order templates, ``yl_spec_arm`` decides every strategy request
and owns the life cycle of the frame, and ``yl_spec_late`` stages the header,
streams the frame, places late fields and the fixup word and captures the
payload. ``yl_spec_tx`` selects between the staged frame and the ordinary
builder: the staging path drives ``tx_word`` from a ``tx_start_spec`` to the
last word, and ``frame_ack`` carries the staged ACK from a speculative start
to the next start.

Order templates
~~~~~~~~~~~~~~~

The 16 payloads are kept in one ``yl_ram_sp`` of 256 x 128 bits
(``fakeram_256x128`` on ASAP7), one 16-byte row per 16 payload bytes, with
payload offset ``o`` in bits ``8 * (o mod 16)`` of row ``o / 16``. The
descriptors and two sums per template are flops:

.. list-table::
   :header-rows: 1

   * - Sum
     - Bytes included, each at its payload position
   * - stored payload sum ``S``
     - offsets 0 to ``LEN - 1``
   * - base ``P``
     - the bytes of every used field and the two fixup bytes

A byte at an even payload offset is the high byte of its 16-bit word. Every
template write reads the 16 rows of its template in free cycles of the RAM
port, merges the written word into its row as it passes, and sums the rows
as wide integers with the new descriptor. The write then commits in one
cycle: the row, the descriptor and both sums change together, and
``tpl_rsp`` answers in the next cycle. With the port free this takes 24
cycles from the write, and the register file holds the AXI4-Lite response
until then. The staging path has priority on the RAM port, and the commit waits while an
ARM is in its request or check cycle, so an ARM sees a write completely or
not at all.

A write ends with SLVERR and changes nothing when:

* its descriptor offset is 0x18 or 0x1C,
* it sets ``VALID`` and the layout breaks a rule of the interface
  specification (``LEN`` from 3 to 256, used fields 1 to 8 bytes wide, ending
  before ``LEN - 2``, not overlapping),
* it changes ``LEN`` or a field of a valid template so that the layout breaks
  one of those rules,
* its template belongs to the frame that is armed or on the wire in the
  commit cycle.

Arm pipeline
~~~~~~~~~~~~

An ARM taken in cycle ``r`` is checked in ``r + 1`` and staged by ``r + 3``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - ``r``
     - session and template registered
   * - ``r + 1``
     - check cycle: the checks read ``status``, ``ing_open``, ``ing_claim``,
       ``rtx_busy``, ``unsent_valid``, ``bank_free``, ``rec_free`` and the
       template. Sequence (commit tail), ACK (``rcv_nxt``), descriptor and
       ``S`` are taken. Header row 1 (bytes 32 to 63 and the partial sums)
       and payload row 0 are read
   * - ``r + 2``
     - ``spec_busy``, ``spec_sched.armed`` and ``reserve`` high. Header row 0
       and payload row 1 read, checksum terms summed
   * - ``r + 3``
     - header words staged without checksums, the frame can start, response
   * - ``r + 4``
     - IPv4 checksum placed in the staged header
   * - ``r + 5``
     - TCP checksum placed in the staged header

Word 3 holds the IPv4 checksum and is built at ``r + 6`` at the earliest,
and word 6 holds the TCP checksum and is built at ``r + 9`` at the earliest,
so both are in place before they are needed. The header comes from a copy of
the session header template that only the staging path reads (see `Session
header templates`_), so an ARM never waits for the builder. The checksums
use the builder's arithmetic: the terms are added as wide integers and folded
twice, and the TCP checksum is 0x0000, never 0xFFFF, when the sum folds to
0xFFFF. The frame has flags ACK and PSH, data offset 5 and the window
``cfg.rcv_wnd``.

The refusal reasons are checked in the order of the interface specification.
A kill of the session in the check cycle counts as not ESTABLISHED, and a
CLOSE command in the check cycle or earlier counts as CLOSE pending, even
before ``close_pending`` shows it. A CLOSE command is remembered until the
next OPEN of the session. The window check adds ``snd_una``, ``snd_wnd``,
``~snd_nxt``, ``~LEN`` and 2 in one carry-save step and one 32-bit add, and
refuses when bit 31 of the result is set. The room check refuses when
``bank_free`` is below ``LEN`` or ``rec_free`` is 0.

Requests on the frame
~~~~~~~~~~~~~~~~~~~~~

A BIND, COMMIT or CANCEL in ``r + 1`` acts on the frame of the ARM in its
check cycle and is refused with ``REFUSE_NOT_ARMED`` if that ARM is refused.
A COMMIT from ``r + 3`` on raises ``spec_sched.go`` in its own cycle. A
COMMIT in ``r + 1`` or ``r + 2`` is remembered and raises ``go`` in ``r + 3``.
``go`` stays high until ``tx_start_spec`` and is low in a cycle with a
CANCEL, a kill or a CLOSE of the session. A COMMIT in the cycle of a CLOSE of
the session is refused with ``REFUSE_NOT_ARMED``, because the CLOSE disarms
the frame first.

With the frame started in cycle ``c`` and its last word ``L``
(``L = (H + LEN - 1) / 8`` with ``H`` = 54 untagged and 58 tagged):

.. list-table::
   :header-rows: 1

   * - Cycle
     - Staging output
   * - ``c``
     - ``tx_start_spec``, word 0 from the staged header
   * - ``c + k``
     - word ``k`` on ``tx_word``, header words then payload
   * - ``c + 1 + k``
     - fixup bytes of word ``k`` on ``late_merge``
   * - ``c + 2 + k``
     - capture beat of word ``k`` on ``cap_wr``
   * - ``c + L + 2``
     - ``tx_end`` from the MAC and ``spec_commit``

The payload starts in word 6 (lane 6) untagged and word 7 (lane 2) tagged.
Rows 0 and 1 of the payload are read at the arm, and row ``m`` from 2 on is
read in cycle ``c + k0 + 2m - 3``, where ``k0`` is the first payload word,
into a ring of four rows. The template cannot change while it is armed or on
the wire, so the template RAM itself holds the staged payload.

Late fields
~~~~~~~~~~~

A field ``f`` at payload offset ``o`` of width ``w`` occupies frame bytes
``H + o`` to ``H + o + w - 1``, in one word or two. Byte ``i`` of the field
is byte ``w - 1 - i`` of the value. A BIND is accepted up to and including
the cycle in which the field's first word is on ``tx_word``. In that cycle
the value goes straight from the request into the word's lanes through a
byte mux whose selects are registered, and the next word, built in the same
cycle, takes the value too. Later words use the held value. A repeated BIND
replaces the held value for the words not yet presented.

If a used field is unbound in the cycle its first word is on ``tx_word`` and
no BIND of it comes in that cycle, ``mac_abort`` is raised in that cycle.
The MAC puts the abort word in place of the word before the field, so no
placeholder byte is sent. ``strat_disarm`` and an ARM_REFUSED event with
``REFUSE_TOO_LATE`` follow.

Fixup arithmetic
~~~~~~~~~~~~~~~~

All sums below are ones' complement sums of 16-bit words, taken modulo
0xFFFF, and a byte enters at its payload position. The fixup must keep the
payload sum equal to ``S``, so its contribution is

``X = P - B0 - B1 - B2 - B3``

where ``P`` is the base of the template and ``Bf`` the contribution of the
value bound to field ``f`` (0 while unbound). The fixup word is ``X`` when
``LEN`` is even and ``X`` with its bytes swapped when ``LEN`` is odd, because
the fixup then starts at an odd offset. ``Bf`` is the sum of the four 16-bit
words of the value with the bytes beyond ``w`` cleared, and it is
byte-swapped when the field's last byte is at an even offset.

The bind cycle cannot afford a five-operand sum after the input delay, so
the unit keeps one register for every subset ``K`` of the fields,

``V(K) = P - sum of Bf over the fields f not in K``

which makes ``X = V({})``. At the arm every ``V(K)`` is loaded with ``P``. A
BIND of field ``f`` with contribution ``B`` sets ``V(K) = V(K + f) - B`` for
every ``K`` without ``f`` and leaves the others unchanged. In the bind cycle
the value is masked, swapped and inverted as each of the four fields would
take it, and each copy is reduced by two end-around carry-save levels. The
widths and offsets of the fields come from registers, so the field number of
the request only selects one of the four results, which is merged with
``V(K + f)`` by one more carry-save level and finished by a 16-bit end-around
add built as a carry select. The result is registered, so ``late_merge`` in
the next cycle comes straight from a register. A field and the fixup in one
word therefore reach the lane in the same cycle.

A zero result is sent as 0xFFFF, the negative zero of this adder, unless
both adder inputs are zero, which gives 0x0000. Either zero leaves the
payload sum unchanged, so the frame verifies, and the TCP checksum itself
follows the rule above.

Cancel and disarm
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Phase of the frame
     - CANCEL
     - kill of the session
     - CLOSE of the session
   * - armed, committed or not, not started
     - disarmed, ``go`` low in that cycle
     - disarmed
     - disarmed
   * - ``tx_start_spec`` cycle ``c``
     - withdrawn, ``mac_abort`` high
     - withdrawn
     - completes
   * - ``c + 1`` to ``c + L + 1``
     - aborted, ``mac_abort`` high
     - aborted
     - completes
   * - ``c + L + 2``, the commit point
     - refused with ``REFUSE_TOO_LATE``
     - completes with ``spec_commit``
     - completes

A CANCEL after the commit point is refused with ``REFUSE_TOO_LATE`` while
``spec_on_wire`` is still high, and with ``REFUSE_NOT_ARMED`` after that.

``mac_abort`` is combinational from the request, the kill or the staging
state. Presentation of words stops in the cycle after it. A disarm,
withdrawal or abort made by the unit (kill, CLOSE, unbound field) raises
``strat_disarm`` for one cycle in the next cycle, together with an ARM_REFUSED
event with ``REFUSE_NOT_ESTAB``, ``REFUSE_CLOSE_PEND`` or ``REFUSE_TOO_LATE``.
A refused ARM raises its event in its response cycle. A refusal that meets a
disarm event is held and raised one cycle later, and the refusals behind it
then follow one cycle late until a cycle without a refused ARM. One held
refusal is enough, because the accepted ARM of every frame leaves a response
cycle without an event before that frame can be disarmed.
After any disarm, withdrawal or abort, BIND, COMMIT and CANCEL are refused
with ``REFUSE_NOT_ARMED``. ``spec_busy`` clears in the cycle after a disarm or
after the frame's ``tx_end``.

Reservation
~~~~~~~~~~~

``spec_sched.reserve`` is high from ``r + 2`` and falls in the cycle after
the speculative ``tx_start``, a CANCEL, a disarm or the lapse. Ticks are
counted from ``r + 4``, the cycle after the ARM's response, and the
reservation lapses at the ``RESV_LIMIT``-th tick. With ``RESV_LIMIT`` of 0
it lapses at the response, so it is high in ``r + 2`` and ``r + 3`` only. A
lapse leaves the frame armed.

Capture and commit
~~~~~~~~~~~~~~~~~~

Each payload word is captured with the fixup merged, one beat a cycle from
``c + k0 + 2`` to ``c + L + 2``. The offset of lane 0 of the first beat is
``seq mod 4096`` minus the payload lane, and ``keep`` covers the payload
lanes. At the commit point ``spec_commit`` carries the session, the sequence,
``LEN`` and ``S``.

Speculative path testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench in ``dv/unit/spec`` runs ``yl_spec_tx`` alone at 32 sessions.
It plays the session state, the scheduler (a grant in the cycle after
``go``) and the MAC (late merge into the word in M1, abort and withdrawal
rules, ``tx_end`` two cycles after the last word), and writes the templates
through ``tpl_wr``. It rebuilds every frame from the words and late merges,
and checks every header field, both checksums, each payload byte against the
template and the accepted binds, the payload sum against its own template
sum, the capture beats against the bytes sent, ``spec_commit``, every
response in its slot and every event.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``tpl``
     - stored sums at lengths 3, 34, 37 and 256, every SLVERR rule, writes
       to the armed template, payload rewrite of a valid template
   * - ``refuse``
     - every arm refusal with its event, a packet claimed in the check
       cycle, the window check exact and one byte short across the sequence
       wrap, BIND, COMMIT and CANCEL refusals, a COMMIT in ``r + 1``
   * - ``frame``, ``frame_v2``
     - 40 frames each over random sessions, tags, lengths and layouts, with
       the COMMIT in ``r + 1``, in ``r + 2`` or after the binds
   * - ``fixup``
     - fixups that come to zero with fields at odd and even offsets and odd
       lengths (sent as 0xFFFF and 0x0000), an all-zero payload, TCP
       checksums of 0x0000
   * - ``late``
     - binds in the cycle the field's first word is presented, a rebind in
       that cycle, a bind one cycle late, a field in the fixup's word,
       unbound fields
   * - ``cancel``
     - CANCEL while armed, committed and held, in the start cycle, mid-frame,
       in the last cycle honored and one cycle later
   * - ``resv``
     - reservation from ``r + 2``, lapse at ``RESV_LIMIT`` 0 to 3 ticks,
       COMMIT after the lapse
   * - ``disarm``
     - kill in every phase, CLOSE while armed and on the wire, COMMIT in the
       kill cycle
   * - ``disarm_flood``
     - kill of an armed frame while ARMs of another session are refused in
       every cycle, the disarm event in the cycle of ``strat_disarm`` and
       every refusal event in order
   * - ``reset``
     - reset 4, 9 and 14 cycles into a frame, outputs quiet in reset, a
       request in the first cycle after it, templates and sessions set up
       again

Verification
------------

The testbench in ``dv/unit/tx`` runs ``yl_tx_sched``, ``yl_spec_tx`` and
``yl_mac_tx`` together. It models the session state, the unsent segments,
the retransmit queue and the banks, checks every descriptor against the
model at the handshake, decodes every frame from the builder words and
checks every header field and both checksums against its own computation
and the payload against the bank. A lane monitor checks the preamble, the
FCS with its own CRC-32 and the bytes on the 25GMII lane. With ``+mac=0`` a
model of the MAC timing replaces ``yl_mac_tx``. Half of the RST requests come
with ``rst_answer`` set and a random ``rst_seq``, and must leave with flags RST
only, that sequence number and an ACK field of 0.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``basic``, ``light``
     - all frame kinds at moderate and light load, idle-port latency
   * - ``random``, ``random_s2``, ``random_model``
     - 32 sessions, tagged and untagged, refused bank reads, sessions
       reopened with a new configuration under traffic
   * - ``back_to_back``, ``back_to_back_short``
     - saturated data, no idle cycle beyond the gap
   * - ``aging``
     - all three classes saturated, aging and round-robin bounds
   * - ``csum_zero``
     - TCP and IPv4 checksums of 0x0000
   * - ``wrap``
     - sequence numbers through 2^32
   * - ``reset``
     - reset in mid-frame, outputs in reset, OPEN in the first cycle after

The directed testbench in ``dv/unit/tx/sched`` runs ``yl_tx_sched``,
``yl_spec_build`` and ``yl_mac_tx`` at four sessions. It drives
``spec_sched``, ``kill`` and ``mac_abort`` itself, stands in for the staging
buffer with a fixed 12-word frame and answers template and bank reads with
zeros. Expected cycles come from the unit contracts and the 25GMII timing,
and the lane is decoded word by word.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``sched_armed``
     - ``reserve`` raised in the cycle a prepared frame could be granted, no
       start for 60 cycles, start in the cycle after it falls. No decision
       for the armed session while the port is reserved, and its pure ACK
       sent once the reservation lapsed. A prepared pure ACK of the session
       armed next is dropped, its ``in_flight`` bit cleared, and it is sent
       after the disarm. A pure ACK of an unreserved armed frame, prepared
       behind a busy port, is dropped by the COMMIT and sent after the armed
       frame
   * - ``sched_go_first``
     - commit to /S/ on a reserved idle port. A commit behind a busy port
       starts in the first allowed slot, ahead of a prepared frame, which
       follows. Send note of the speculative frame
   * - ``sched_withdraw``
     - ``mac_abort`` in the ``tx_start_spec`` cycle: no /S/, idle lane,
       ``tx_end`` aborted in the next cycle, ``start_ok_next`` back in that
       cycle, aborted ``CLS_SPEC`` note, the prepared frame follows
   * - ``sched_abort_preamble``
     - ``mac_abort`` while the transmit register holds the preamble: the next
       word is 0xFFFFFFFF in lanes 0 to 3, /E/ and idles
   * - ``sched_busy_bound``
     - a 127-byte frame and a 1514-byte frame back to back so that the
       deficit is 7 and /T/ is in lane 6, commit in the cycle the long frame
       starts, /S/ of the armed frame within the long frame's words plus 3
   * - ``sched_kill``
     - an RTO retransmission offer one cycle before, with and one cycle after
       the kill, each at five distances from the last note of the session.
       No pop from the kill cycle on, no descriptor but the RST accepted from
       two cycles after the kill, nothing of the session after its RST, and a
       frame again after OPEN
   * - ``sched_answer``
     - a session in SYN_SENT sends three RST answers and two SYN
       retransmissions in turn. Each answer has kind ``CTL_RST_ANSWER`` and
       its own sequence number in the descriptor and the note, each SYN has
       sequence ``snd_una`` (ISS) while ``snd_nxt`` is ISS + 1, and every
       frame after an answer starts

The proofs of ``yl_tx_sched`` (``tx_sched`` and ``tx_sched_wait``) are
described in :doc:`verification`, under formal proofs.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Result
   * - data request to ``tx_start``, idle port
     - 11 cycles
   * - ``tx_start`` to word 0
     - same cycle
   * - preparation
     - 6 to 16 cycles
   * - idle cycles beyond the gap, saturated
     - 0
   * - longest class wait (aging test)
     - 4 decisions
   * - OPEN to ``hdr_valid``, no build queued
     - 12 cycles
   * - commit to /S/, reserved idle port (``sched_go_first``)
     - 2 cycles
   * - commit to /S/, busy port (``sched_busy_bound``)
     - 194 cycles behind a frame of 191 words (limit 194)
