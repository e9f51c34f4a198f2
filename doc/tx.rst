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
byte, and ``yl_mac_tx`` adds the preamble, the padding to 60 bytes and the
FCS. The header fields, flags and ACK fields of each frame are given under
"Frames sent" in :doc:`interface`. The ACK field is ``status[s].rcv_nxt`` in
the cycle the builder accepts the descriptor, and the same value is driven on
``frame_ack`` from the start of the frame until the next start.

.. table:: Byte positions in the frame

   ====================  ===========================  ===========================
   Field                 Untagged                     With 802.1Q tag
   ====================  ===========================  ===========================
   EtherType 0x0800      12                           16
   IPv4 header           14                           18
   IPv4 header checksum  24                           28
   TCP header            34                           38
   TCP checksum          50 (word 6, lanes 2 and 3)   54 (word 6, lanes 6 and 7)
   First payload byte    54 (word 6, lane 6)          58 (word 7, lane 2)
   ====================  ===========================  ===========================

The template holds two partial sums computed at OPEN: the IPv4 header sum of
the static fields and the TCP pseudo-header sum of the two addresses, the
protocol and the two ports. Per frame, the builder adds the IPv4 total
length to the first, and the TCP length, sequence, ACK, data offset and
flags, window, SYN options and ``desc.sum`` to the second. ``desc.sum`` is
the stored ones' complement sum of the payload, so the payload is never read
to compute a checksum. The terms are added as wide integers and folded twice
at the end. A folded sum of 0xFFFF is sent as 0x0000 (RFC 1624, section 3).
The folded sum cannot be 0x0000, because the protocol number is always one
of its terms.

Session header templates
------------------------

When you issue OPEN for a session, ``hdr_valid[s]`` clears in the next cycle
and the template is rebuilt from ``sess_cfg[s]``, ``cfg.local_mac`` and
``cfg.ip_ttl`` as they are in the cycle after the OPEN. You must not change
``sess_cfg[s]`` between the OPEN and ``hdr_valid[s]``. Each template is two
256-bit rows of ``yl_ram_sp`` (64 x 256, ``fakeram7_64x256`` on ASAP7) in
frame byte order, with the partial sums in bytes 60 to 63, which no header
uses. ``hdr_valid[s]`` sets once both rows are written, 12 cycles after the
OPEN when no other build is queued. OPENs of different sessions are queued
and built one at a time, lowest session first. Template reads of the builder
have priority on the RAM port, and every frame preparation takes two read
cycles. A second RAM of the same shape holds a copy for the speculative
path, which reads both rows of the armed session at every ARM. A build
writes both copies in a cycle in which neither is read.

Scheduler
---------

Classes
~~~~~~~

The armed class comes first and is described below. The three ordinary
classes are retransmit, new data and control, in that priority. Their
requests are the head of the ``yl_rtx`` queue (``rtx_req``), ``data_req[s]``,
and ``ctl_req[s]`` with ``ctl_kind[s]``, each registered once
(``data_req_q``, ``ctl_req_q``, ``ctl_kind_q`` and the retransmit head). A
session is eligible in an ordinary class when its request is set, its
``in_flight`` bit is clear, its ``hdr_valid`` bit is set and it is not held
back (see `Sessions held back`_). The retransmit class
follows the order of the ``yl_rtx`` queue. The data and control classes are
round-robin: after a grant to session ``s`` the search of that class starts
at ``s + 1``.

========================  ==========================================================
Descriptor                Sequence
========================  ==========================================================
``CLS_RTX``               as given by ``rtx_req``
``CLS_DATA``              ``snd_nxt``, with ``len`` and ``sum`` from ``unsent_len[s]``
                          and ``unsent_sum[s]``
``CTL_SYN``               ``iss[s]`` from the session configuration
``CTL_PROBE``             ``snd_una - 1``
``CTL_FIN``               the commit tail, which is ``snd_nxt`` for the first FIN and
                          ``snd_nxt - 1`` for every FIN sent again
``CTL_ACK``, ``CTL_RST``  ``snd_nxt``
``CTL_RST_ANSWER``        ``rst_seq[s]``, for a ``CTL_RST`` request with
                          ``rst_answer[s]`` set
========================  ==========================================================

Control frames have length 0, and data frames carry ``desc.len`` bytes from
the bank. A ``CTL_RST_ANSWER`` answers an unacceptable ACK in SYN_SENT. Its
sequence number is registered with the control pick from the same cycle of
``yl_tcp_state`` as the kind, because a SYN-ACK accepted in the next cycle
overwrites ``rst_seq`` with ISS + 1, which must never go out in an RST
without ACK. An answer withdrawn by that SYN-ACK can still be sent once with
its old sequence number, which the peer drops or answers with an ACK.

Armed class
~~~~~~~~~~~

The armed class never goes through the decision and the prep slot. It acts
on the grant register directly, which is set in cycle ``t`` as follows:

=============================================  ==============================
Condition in cycle ``t``                       Grant register
=============================================  ==============================
``go`` and ``start_ok_next``                   speculative frame,
                                               ``tx_start`` and
                                               ``tx_start_spec`` high in
                                               ``t + 1``
``reserve`` or ``go`` high                     no ordinary frame
otherwise ``start_ok_next`` and ``prep_done``  the prepared ordinary frame
=============================================  ==============================

A frame whose grant register is already set still starts, so the last
ordinary ``tx_start`` can be in the cycle in which ``reserve`` rises. A
prepared ordinary frame stays in the prep slot while the port is reserved or
the armed frame goes ahead of it, and starts in the first allowed slot after
that unless it is withdrawn meanwhile (see `Recheck`_). Decisions go on
while the port is reserved, so the next ordinary frame is ready when the
reservation ends. ``go`` is combinational from the strategy port and
reaches only the grant register and the speculative in-flight bit.

At the speculative ``tx_start`` the scheduler takes the session, sequence
and length of the frame from ``spec_sched`` for its send note, and marks the
session in flight with a separate bit, so a note of an ordinary frame of the
same session cannot clear it. The note at the frame's ``tx_end`` has class
``CLS_SPEC``, the ACK on ``frame_ack`` and ``aborted`` from ``tx_end``, which
is also set for a start withdrawn in its own cycle. The speculative in-flight
bit clears two cycles after the note, as ``in_flight`` does.

Sessions held back
~~~~~~~~~~~~~~~~~~

==================  ==============================  ==========================
Session             Held back                       Frames allowed
==================  ==============================  ==========================
the armed session   while ``armed`` is high, from   a pure ACK (``CTL_ACK``)
                    the eligibility of that cycle,  while ``ack_hold`` is low
                    and while its frame is in
                    flight
a killed session    from the cycle of ``kill`` to   ``CTL_RST`` and
                    its next OPEN on ``cmd``        ``CTL_RST_ANSWER``
==================  ==============================  ==========================

A pure ACK of the armed session carries ``snd_nxt``, which is the sequence
number of the armed frame as well. It can therefore go out ahead of the
armed frame but never after it, where its sequence number would be stale.
While ``ack_hold`` is low, a COMMIT raises ``go`` in its own cycle, which
blocks an ordinary grant in that cycle, so a pure ACK granted before the
commit delays the armed frame by at most that one frame.

A frame of the armed session that is already decided when the arm lands or
the commit arrives is dropped in the prep slot as :doc:`units` describes. A
pure ACK decided while ``ack_hold`` is low and still waiting when the armed
frame starts is withdrawn (see `Recheck`_). Either is decided again later,
because every request stays owed until its note. An assertion checks that a
retransmission is never dropped this way.

A kill squashes every registered offer and pick of the session, and a pick
registered before the kill is dropped at the decision in the kill cycle.
Frames decided before the kill start ahead of its RST unless the recheck
withdraws them (see `Recheck`_), and an assertion checks at every
``tx_start`` that no frame of the session but a SYN_SENT answer follows its
kill RST (``CTL_RST``) until the next OPEN. An answer still owed when ABORT
closes the session is the only frame it can send before the next OPEN.

Recheck
~~~~~~~

Until its ``tx_start``, the decided ordinary frame is checked again in every
cycle against the registered requests of its session (``ctl_req_q``,
``ctl_kind_q``, ``data_req_q``), its registered ``snd_una`` and the
speculative in-flight bit, and withdrawn when it is no longer valid:

==========================================  ====================================
Frame                                       Withdrawn when
==========================================  ====================================
``CTL_SYN``, ``CTL_FIN``, ``CTL_PROBE``     the session no longer requests
                                            control, or requests another kind
``CTL_ACK``                                 the session no longer requests
                                            control
``CLS_DATA``                                ``data_req_q[s]`` is low, so the
                                            window no longer takes the segment
``CLS_RTX``                                 ``seq + len`` is at or below
                                            ``snd_una`` in 32-bit wrapping
                                            order, so an ACK covers the whole
                                            segment
any class                                   the speculative frame of the session
                                            has started since the decision, so
                                            the sequence number read at the
                                            build is stale
==========================================  ====================================

The check reads ``sel_q``, which holds the decided frame from the decision to
its start or drop in the sel stage, the prep register and the builder slot
alike. A stale frame sets the register ``prep_withdraw``, and ``yl_spec_build``
drops the frame as it drops a frame of the armed session: ``prep_done`` falls
in the same cycle, the template and bank reads finish, and the slot is freed
without a ``tx_start``. The scheduler then clears ``in_flight`` and sends no
note, so the request stays owed and is decided again. A change of
``ctl_req``, ``ctl_kind``, ``data_req`` or the ``snd_una`` of ``status`` at
the scheduler's inputs in cycle ``n`` withdraws its frame unless the frame's
``tx_start`` is in ``n + 2`` or earlier. A frame reported on
``tx_take`` is therefore either noted or withdrawn, and a later ``tx_take``
of its session replaces a withdrawn one.

The end of a resend and ``snd_una`` of its session are registered before they
are compared, so the compare runs between flops and a resend is checked from
the second cycle after its decision, well before it can start. A withdrawn
resend has no request that stays owed, because ``yl_rtx`` has already moved
its walk past the record. The scheduler reports it instead on
``rtx_withdrawn`` with ``rtx_withdrawn_session``, high for one cycle in the
cycle after the builder frees the slot, which is also the first cycle with
``in_flight`` low. ``yl_rtx`` treats the report as the note of that resend
(see :doc:`rtx`). No ``tx_note`` is sent, so ``yl_tcp_state`` sees nothing of
the withdrawn frame.

An RST and an RST answer stay valid while their session is not sending, so
they are withdrawn only by the speculative rule. A pure ACK stays requested
until its note while its session is synchronized, and is withdrawn once the
session requests no control frame, which happens when it has left the
synchronized states and owes no RST. An ARM is
refused while its session has a retransmission pending, so the speculative
rule never withdraws a resend. Assertions check that a resend leaves the
slot without a ``tx_start`` only when the recheck has found it covered.

A SYN always carries the ISS, which an assertion checks at its start, because
``snd_una`` moves to ISS + 1 when the SYN-ACK is accepted.

Priority and aging
~~~~~~~~~~~~~~~~~~

Each ordinary class has an age counter that counts the decisions in which
the class had an eligible request and lost. It is cleared only when the
class wins, and it holds its value while the class has no eligible request,
because a session's own frame masks its other requests between two
decisions. A class whose counter has reached ``AgeLimit`` (4) is aged and is
chosen before every class that is not aged. Among aged classes the normal
order applies. A dropped frame counts as a win for its class. ``AgeLimit``
must be at least 2, because with 1 the control class can starve while
retransmit and data age in turn, and elaboration stops with an error below
that.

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
it, because the session is then being served. The bounds do not count a
decision that drops a pick of a session killed in that cycle, of one whose
speculative frame started in the cycle before or of one whose request fell
after the pick, because such a drop does not age its class. Counted over every decision in
which it is eligible, a session's new data has no bound of its own: its
retransmissions outrank it, so a long go-back of that session can hold its
data while the other sessions keep their turns. The go-back length, at most
the 32 records of the session, bounds that wait in operation.

The armed class takes no decision, so the bounds above hold with it. In
time, one reservation holds back every ordinary start for at most
``RESV_LIMIT`` ticks plus one frame, the frame whose grant was already
registered when ``reserve`` rose. A commit adds at most one speculative frame
ahead of the prepared one. Because only one speculative frame exists at a
time and a new arm needs the check pipeline, each ordinary class waits at
most its bound in decisions plus one reservation and one speculative frame
per arm.

In-flight bit
~~~~~~~~~~~~~

The scheduler sets ``in_flight[s]`` in the cycle it decides for session
``s`` and clears it so that it is low from two cycles after the send note.
A note in cycle ``n`` reaches the published state in ``n + 1`` and
``data_req_q`` in ``n + 2``, so no decision is ever made on eligibility that
predates the session's last frame, and a session has at most one ordinary
frame decided or on the wire. ``in_flight`` as published also includes the
session of the speculative frame from its ``tx_start`` until two cycles
after its note.

A pick is registered one cycle before the decision, and the decision takes
it only while the request of its class is still high in the decision cycle
(``ctl_req_q[s]``, ``data_req_q[s]``), because a request can fall in
between. The kind is not enough, because the kind of a session that owes
nothing reads as ``CTL_ACK`` (after the ACK of its FIN, for example). The
decision also drops a pick of the session whose speculative frame started in
the cycle before, by comparing the registered session of the speculative
in-flight bit with the registered pick of each class. An OPEN in the decision
cycle for that same session blocks the decision. The
retransmit head is not taken again for two cycles after a pop, so
``yl_rtx`` must present its next head on ``rtx_req`` within two cycles of
``rtx_req_pop``. The head is picked from the registered copy of ``rtx_req``,
but it wins a decision only while ``rtx_req_valid`` is still high in that
cycle, so an offer that ``yl_rtx`` withdraws is never popped.

Timing
------

.. table:: A data request on an idle port

   ==========  ================================================================
   Cycle       Event
   ==========  ================================================================
   ``r``       ``data_req[s]`` high
   ``r + 1``   ``data_req_q[s]`` high, round-robin pick
   ``r + 2``   decision, ``rtx_req_pop`` for a retransmission
   ``r + 3``   ``in_flight[s]`` high, descriptor built from ``status`` and
               ``unsent``
   ``r + 4``   ``prep_valid``, descriptor accepted by the builder, template read
   ``r + 10``  ``prep_done``
   ``r + 11``  ``tx_start`` (grant register), word 0 on ``tx_word``
   ``r + 12``  /S/ on the 25GMII lane
   ==========  ================================================================

Preparation takes 6 cycles from the accepted descriptor to ``prep_done``
when the bank answers at once. It also waits for the first two payload lines
(one if the payload fits in one line), so a refused bank read, or a read of
the frame on the wire, which has priority, can add a few cycles. The grant
register is set in the cycle after one in which both ``start_ok_next`` and
``prep_done`` are high, and it is high for one cycle. The builder presents
word 0 in the same cycle as ``tx_start``, straight from the prepared header,
and word ``k`` in cycle ``tx_start + k``. ``tx_note`` is driven in the cycle
``tx_end.valid`` is high, with ``tx_end.aborted``.

The prep slot is freed by ``tx_start``, so the next decision is made in the
following cycle and the next frame is prepared 9 cycles after the start of
the current one (more with refused bank reads). The shortest frame occupies
the lane for longer than that, so when another session has a request
waiting, ``tx_start`` follows ``start_ok_next`` with no idle word beyond the
gap. A session cannot be sent back to back with itself because of the
in-flight bit, and its next frame starts about 12 cycles after the end of its
previous one.

The payload starts at bank offset ``seq mod 4096``. The builder reads whole
16-byte lines into a ring of four and realigns them to the payload lane with
one byte rotation, fixed for the frame. The first two lines are read during
preparation and the rest from the start on, while the header words are sent.
A ring slot is read again only after both of its halves have been used, so
the ring holds at least two lines ahead of the word being built and an
isolated refused read (``bank_rd_ready`` low) never delays a word.

.. table:: Signals between the scheduler and the builder

   ====================================  ================  ==================================
   Signal                                From, to          Meaning
   ====================================  ================  ==================================
   ``prep_valid``, ``prep_desc``         scheduler,        next frame, held until
                                         builder           ``prep_ready``
   ``prep_ready``                        builder,          prep slot free. Low in reset and
                                         scheduler         from acceptance to the frame's
                                                           ``tx_start`` or drop
   ``prep_done``                         builder,          word 0 can be presented
                                         scheduler
   ``prep_withdraw``                     scheduler,        drop the frame in the prep slot
                                         builder           (see `Recheck`_)
   ``frame_ack``                         builder,          ACK field of the frame last
                                         scheduler         started
   ``tx_start``                          scheduler,        grant register, one cycle
                                         builder and MAC
   ``tx_start_spec``                     scheduler,        the start is the speculative
                                         builder and MAC   frame, and the prep slot keeps its
                                                           frame
   ``spec_sched.armed``, ``.session``    ``yl_spec_tx``,   a frame of this session in the
                                         builder           prep slot is dropped
   ====================================  ================  ==================================

Speculative path
----------------

The speculative path stages one order frame at a time. ``yl_spec_tpl``
stores the order templates, ``yl_spec_arm`` decides every strategy request
and owns the life cycle of the frame, and ``yl_spec_late`` stages the header,
streams the frame, places late fields and the fixup word and captures the
payload. The staging path drives ``tx_word`` from a ``tx_start_spec`` to the
last word, and ``frame_ack`` carries the staged ACK from a speculative start
to the next start.

Order templates
~~~~~~~~~~~~~~~

The 16 payloads are kept in one ``yl_ram_sp`` of 256 x 128 bits
(``fakeram_256x128`` on ASAP7), payload offset ``o`` in bits
``8 * (o mod 16)`` of row ``o / 16``. The descriptors and two sums per
template are flops. The stored payload sum ``S`` covers offsets 0 to
``LEN - 1``, and the base ``P`` covers the bytes of every used field and the
two fixup bytes, each byte at its payload position. A byte at an even
payload offset is the high byte of its 16-bit word.

Every template write recomputes both sums from the 16 rows of its template,
read in free cycles of the RAM port, and then commits the row, the
descriptor and both sums together in one cycle. ``tpl_rsp`` answers in the
next cycle, 24 cycles after the write with the port free, and the register
file holds the AXI4-Lite response until then. The staging path has priority on the RAM port, and the commit
waits while an ARM is in its request or check cycle, so an ARM sees a write
completely or not at all. The write rules are those of "Order templates" in
:doc:`interface`, and a write is refused when its template belongs to the
frame that is armed or on the wire in the commit cycle.

Arm pipeline
~~~~~~~~~~~~

An ARM taken in cycle ``r`` is checked in ``r + 1``, where the checks read
``status``, ``ing_open``, ``ing_claim``, ``rtx_busy``, ``unsent_valid``,
``bank_free``, ``rec_free`` and the template, and the sequence (commit tail),
ACK (``rcv_nxt``), descriptor and ``S`` are taken. ``spec_busy``,
``spec_sched.armed`` and ``reserve`` rise in ``r + 2``. The header words are
staged without checksums by ``r + 3``, when the frame can start and the
response leaves. The IPv4 checksum is placed in ``r + 4`` and the TCP
checksum in ``r + 5``, ahead of words 3 and 6, which are built at ``r + 6``
and ``r + 9`` at the earliest. The header comes from the staging copy of the
session header template, so an ARM never waits for the builder. The
checksums use the builder's arithmetic, and the frame has flags ACK and PSH, data offset 5 and the window ``cfg.rcv_wnd``.

The refusal reasons are checked in the order of :doc:`interface`. A kill of
the session in the check cycle counts as not ESTABLISHED, and a CLOSE
command in the check cycle or earlier counts as CLOSE pending, even before
``close_pending`` shows it. A CLOSE command is remembered until the next
OPEN of the session. The window check computes
``snd_una + snd_wnd - snd_nxt - LEN`` in 32 bits (one carry-save step and one
add) and refuses when bit 31 of the result is set. The room check refuses
when ``bank_free`` is below ``LEN`` or ``rec_free`` is 0.

Requests on the frame
~~~~~~~~~~~~~~~~~~~~~

A BIND, COMMIT or CANCEL in ``r + 1`` acts on the frame of the ARM in its
check cycle and is refused with ``REFUSE_NOT_ARMED`` if that ARM is refused.
A COMMIT from ``r + 3`` on raises ``spec_sched.go`` in its own cycle, and a
COMMIT in ``r + 1`` or ``r + 2`` is remembered and raises ``go`` in ``r + 3``.
``go`` stays high until ``tx_start_spec`` and is low in a cycle with a
CANCEL, a kill or a CLOSE of the session.

With the frame started in cycle ``c`` and its last word ``L``
(``L = (H + LEN - 1) / 8`` with ``H`` = 54 untagged and 58 tagged):

==============  =====================================================
Cycle           Staging output
==============  =====================================================
``c``           ``tx_start_spec``, word 0 from the staged header
``c + k``       word ``k`` on ``tx_word``, header words then payload
``c + 1 + k``   fixup bytes of word ``k`` on ``late_merge``
``c + 2 + k``   capture beat of word ``k`` on ``cap_wr``
``c + L + 2``   ``tx_end`` from the MAC and ``spec_commit``
==============  =====================================================

Payload rows 0 and 1 are read at the arm, and row ``m`` from 2 on in cycle
``c + k0 + 2m - 3``, where ``k0`` is the first payload word, into a ring of
four rows. The template cannot change while it is armed or on the wire, so
the template RAM itself holds the staged payload.

Late fields
~~~~~~~~~~~

A field ``f`` at payload offset ``o`` of width ``w`` occupies frame bytes
``H + o`` to ``H + o + w - 1``, in one word or two. A BIND is accepted up to and including
the cycle in which the field's first word is on ``tx_word``. In that cycle
the value goes straight from the request into the word's lanes through a
byte mux whose selects are registered, and the next word, built in the same
cycle, takes the value too. Later words use the held value.

If a used field is unbound in the cycle its first word is on ``tx_word`` and
no BIND of it comes in that cycle, ``mac_abort`` is raised in that cycle, and
the MAC puts the abort word in place of the word before the field.

Fixup arithmetic
~~~~~~~~~~~~~~~~

All sums here are ones' complement sums of 16-bit words, taken modulo
0xFFFF, and a byte enters at its payload position. The fixup must keep the
payload sum equal to ``S``, so its contribution is
``X = P - B0 - B1 - B2 - B3``, where ``Bf`` is the contribution of the value
bound to field ``f`` (0 while unbound). The fixup word is ``X`` when ``LEN``
is even and ``X`` with its bytes swapped when ``LEN`` is odd, because the
fixup then starts at an odd offset. ``Bf`` is the sum of the four 16-bit
words of the value with the bytes beyond ``w`` cleared, byte-swapped when the
field's last byte is at an even offset.

The bind cycle cannot afford a five-operand sum after the input delay, so
the unit keeps one register for every subset ``K`` of the fields,
``V(K) = P - (sum of Bf over the fields f not in K)``, which makes
``X = V({})``. At the arm every ``V(K)`` is loaded with ``P``. A BIND of
field ``f`` with contribution ``B`` sets ``V(K) = V(K + f) - B`` for every
``K`` without ``f`` and leaves the others unchanged. The value is reduced for
all four fields in parallel, so the field number of the request only selects
one result. The new fixup is registered, so ``late_merge`` in the next cycle
comes straight from a register, and a field and the fixup in one word reach
the lane in the same cycle.

A zero result is sent as 0xFFFF, the negative zero of this adder, unless
both adder inputs are zero, which gives 0x0000. Either zero leaves the
payload sum unchanged, so the frame verifies.

Cancel and disarm
~~~~~~~~~~~~~~~~~

====================================  ====================  ===================  =========
Phase of the frame                    CANCEL                kill of the session  CLOSE
====================================  ====================  ===================  =========
armed, committed or not, not started  disarmed, ``go`` low  disarmed             disarmed
                                      in that cycle
``tx_start_spec`` cycle ``c``         withdrawn,            withdrawn            completes
                                      ``mac_abort`` high
``c + 1`` to ``c + L + 1``            aborted,              aborted              completes
                                      ``mac_abort`` high
``c + L + 2``, the commit point       refused with          completes with       completes
                                      ``REFUSE_TOO_LATE``   ``spec_commit``
====================================  ====================  ===================  =========

``mac_abort`` is combinational from the request, the kill or the staging
state, and presentation of words stops in the cycle after it. ``spec_busy``
clears in the cycle after a disarm or after the frame's ``tx_end``.

A disarm, withdrawal or abort made by the unit (kill, CLOSE, unbound field)
raises ``strat_disarm`` and its ARM_REFUSED event in the next cycle, as
"Disarm" in :doc:`interface` gives. A refused ARM raises its event in its
response cycle. A refusal that meets a disarm event is held and raised one
cycle later, and the refusals behind it then follow one cycle late until a
cycle without a refused ARM. One held refusal is enough, because the
accepted ARM of every frame leaves a response cycle without an event before
that frame can be disarmed.

Reservation, capture and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``spec_sched.reserve`` is high from ``r + 2`` and falls in the cycle after
the speculative ``tx_start``, a CANCEL, a disarm or the lapse. The lapse
ticks are counted from ``r + 4``, the cycle after the ARM's response, so
with ``RESV_LIMIT`` of 0 the reservation is high in ``r + 2`` and ``r + 3``
only. A lapse leaves the frame armed.

Each payload word is captured with the fixup merged, one beat a cycle from
``c + k0 + 2`` to ``c + L + 2``. The offset of lane 0 of the first beat is
``seq mod 4096`` minus the payload lane, and ``keep`` covers the payload
lanes. At the commit point ``spec_commit`` carries the session, the sequence,
``LEN`` and ``S``.

Verification
------------

Three testbenches check these units, each with its tests named in its
``tests.list``. :doc:`verification` gives the tests that measure targets and
the proofs of ``yl_tx_sched``. ``dv/unit/spec`` runs ``yl_spec_tx`` alone at 32 sessions, with the
session state, the scheduler (a grant in the cycle after ``go``) and the MAC
(late merge into the word in M1, abort and withdrawal, ``tx_end`` two cycles
after the last word) played by the testbench. It rebuilds every frame from
the words and late merges and checks every header field, both checksums,
each payload byte against the template and the accepted binds, the payload
sum, the capture beats, ``spec_commit``, every response and every event.

``dv/unit/tx`` runs ``yl_tx_sched``, ``yl_spec_tx`` and ``yl_mac_tx``
together against a model of the session state, the unsent segments, the
retransmit queue and the banks. It checks every descriptor at the
handshake, every header field and both checksums of every frame, the
payload against the bank, and the preamble, FCS and bytes on the 25GMII
lane. With ``+mac=0`` a model of the MAC timing replaces ``yl_mac_tx``. Half
of the RST requests come with ``rst_answer`` set and a random ``rst_seq``,
and must leave with flags RST only, that sequence number and an ACK field
of 0. The ``rtx_covered`` test ACKs the whole of a resend that waits in the
prep slot, across the 2^32 wrap. Such a resend must not start more than two
cycles after the ACK, and each report on ``rtx_withdrawn`` must name the
covered resend in the slot.

``dv/unit/tx/sched`` runs ``yl_tx_sched``, ``yl_spec_build`` and
``yl_mac_tx`` at four sessions. It drives ``spec_sched``, ``kill`` and
``mac_abort`` itself, stands in for the staging buffer with a fixed 12-word
frame, and checks the lane word by word against cycles taken from the unit
contracts and the 25GMII timing. Its ``recheck`` test changes the requests
of a frame that waits behind a reservation and commits an armed frame at
every offset from a pure ACK of its session. Its ``pick_fall`` test lowers a
control or data request from the cycle before its decision to the cycle
after it, on an idle port and behind a frame in the prep slot, and lowers
the request of a decided pure ACK in each cycle up to its start.

.. table:: Measured results, from ``make test``

   =======================================  ====================  ==================================
   Figure                                   Result                Testbench and test
   =======================================  ====================  ==================================
   data request to ``tx_start``, idle port  11 cycles             ``unit/tx``
   ``tx_start`` to word 0                   same cycle            ``unit/tx``
   preparation                              6 to 22 cycles        ``unit/tx`` random
   idle cycles beyond the gap, saturated    0                     ``unit/tx`` back_to_back
   longest class wait                       4 decisions           ``unit/tx`` aging
   OPEN to ``hdr_valid``, no build queued   12 cycles             ``unit/tx``
   commit to /S/, reserved idle port        2 cycles              ``unit/tx/sched`` sched_go_first
   commit to /S/, busy port                 194 cycles behind a   ``unit/tx/sched`` sched_busy_bound
                                            frame of 191 words
                                            (limit 194)
   =======================================  ====================  ==================================
