Transmit and receive MACs
=========================

``yl_mac_tx`` turns the word stream of the frame builder into a 25GMII
transmit lane, and ``yl_mac_rx`` turns the 25GMII receive lane back into
words with frame byte 0 in lane 0. Both run at one word of 8 bytes a cycle
with no backpressure. Lane 0 is bits 7:0 and is sent first. The CRC-32 trees
of both come from ``yl_crc32_pkg``, which builds the XOR masks of the parallel
update for 1 to 8 bytes from the bit-serial definition at elaboration time.

Transmit MAC
------------

Pipeline
~~~~~~~~

The MAC has two registers. M1 holds the frame word taken from the builder,
and M2 drives ``xgmii_txd_o`` and ``xgmii_txc_o`` directly. Between them, in
one stage, the MAC merges the late bytes, updates the CRC, places the FCS,
/T/ and idles, and selects the next M2 word. The running CRC state is kept in
its own register, so the stage holds one 64-bit XOR tree (with its seven
partial-word variants) and the lane mux behind it.

When you pulse ``tx_start`` in cycle ``c``, you must present frame word 0
(bytes 0 to 7, destination MAC first) in the same cycle with
``tx_word_valid``. After that you present one word a cycle until the word
flagged ``last``, with no gap. Every word but the last has ``keep`` = 0xFF,
and the last has ``keep`` contiguous from lane 0.

.. list-table:: Transmit timing for a frame started in cycle ``c``
   :header-rows: 1

   * - Cycle
     - M1
     - M2 (on the lane)
   * - ``c``
     - previous content
     - idle
   * - ``c + 1``
     - word 0
     - preamble word (/S/ in lane 0, six 0x55, 0xD5)
   * - ``c + 1 + k``
     - word ``k``
     - word ``k - 1``
   * - ``c + 2 + L``
     - empty or padding
     - last builder word ``L`` (``tx_end`` is high)

A byte of ``late_merge.data`` replaces the byte of the word in M1 wherever
``late_merge.mask`` is set, ahead of the CRC. You drive the merge for word
``k`` in cycle ``c + 1 + k``, so it reaches the lane one cycle later. The mask
may only cover bytes that the builder supplied in that word.

Padding, FCS and terminate
~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame shorter than 60 bytes is padded with zero bytes to 60, so the
shortest frame on the lane is 64 bytes with its FCS. The MAC produces the
padding words itself after your last word. The FCS follows the last byte
directly and may spill into the next word. /T/ follows the FCS, and the rest
of its word is idle (0x07 with the control bit set).

Inter-packet gap
~~~~~~~~~~~~~~~~

The gap is counted in bytes from /T/ (included) to the next /S/. Because /S/
is placed in lane 0 only, the gap after a frame is ``12 - n`` or ``20 - n``
bytes, where ``n`` is the padded frame length without its FCS modulo 8, with
0 counted as 8. A frame with ``n`` = 8 (/T/ in lane 4) always gets 12. A
deficit idle count between 0 and 7 picks between them, as in the eight-lane
reconciliation sublayers of IEEE 802.3 (clause 81.3.1.4), so the average gap
stays at 12 bytes with one start lane.

.. list-table:: Gap choice
   :header-rows: 1

   * - Case
     - Gap
     - New deficit ``d``
   * - ``n`` = 8
     - 12
     - ``d``
   * - ``n`` < 8 and ``d + n`` <= 7
     - ``12 - n``
     - ``d + n``
   * - ``n`` < 8 otherwise
     - ``20 - n``
     - ``max(0, d - (8 - n))``

The shortest gap is therefore 5 bytes. The deficit starts at 0 after reset and
is cleared when an allowed start slot goes unused, because the line then
carries at least one idle word more than the gap needs. A start withdrawn in
its own cycle (see `Abort`_) leaves its slot unused in the same way.

``start_ok_next`` high in cycle ``x`` means a ``tx_start`` in cycle ``x + 1``
is legal. Take ``t`` as the cycle in which the final word of a frame (the
last builder word, or the last padding word of a short frame) is in M1. When
the gap is ``12 - n`` the output rises in ``t + 1`` and the next /S/ can be
on the lane in ``t + 3``. When it is 12 or ``20 - n``, both come one cycle
later. The output
then stays high until the next ``tx_start``, and it is low in the cycle of
``tx_start`` itself. That mask is one gate from ``tx_start_i``, the only
path from an input to an output of the MAC. If you start in the first cycle
allowed, consecutive frames leave no idle word beyond what the gap needs, and
at most two idle words separate the word that holds /T/ from the next /S/.

Abort
~~~~~

``abort`` in the cycle of a ``tx_start`` with ``tx_start_spec`` withdraws
that start. M2 takes no preamble and stays idle, the word you present in that
cycle is dropped, and you must present no word after it. ``tx_end`` is high
with ``aborted`` set in the next cycle, and ``start_ok_next`` is high again
in that cycle, so the next frame can start two cycles after the withdrawn
one. ``abort`` goes through one 2-way select ahead of M2, because it arrives
late in the cycle from the strategy port.

``abort`` in cycle ``a`` acts on M2 in cycle ``a + 1`` when, in cycle ``a``,
M2 holds the frame started with ``tx_start_spec`` and its last builder word
has not yet been in M2. M2 then takes the complement of the FCS of the bytes
sent so far in lanes 0 to 3 (the raw CRC state, LSB first), /E/ (0xFE) in lane
4 and idles in lanes 5 to 7. The word of M1 and every later word are dropped,
and you must stop presenting words from cycle ``a + 1``. An abort in any other
cycle, or during a frame not started as speculative, has no effect. For a
frame started in cycle ``c`` with last word ``L``, the abort is honored for
``a`` from ``c + 1`` (M2 holds the preamble, and the abort word then holds
0xFFFFFFFF in lanes 0 to 3) to ``c + 1 + L``. The next start may follow 12
bytes after the /E/, and the deficit is unchanged.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning and timing
   * - ``tx_start_i``
     - starts a frame, in a cycle after ``start_ok_next_o`` was high
   * - ``tx_start_spec_i``
     - with ``tx_start_i``, the frame is the speculative one, which
       ``abort_i`` can withdraw or abort
   * - ``tx_word_valid_i``, ``tx_word_i``
     - frame words from the builder (``data``, ``keep``, ``last``), one a
       cycle from the ``tx_start_i`` cycle on
   * - ``late_merge_i``
     - late bytes (``mask``, ``data``) for the word in M1
   * - ``abort_i``
     - withdraws or aborts the speculative frame, see `Abort`_
   * - ``xgmii_txd_o``, ``xgmii_txc_o``
     - M2. /E/ in every lane while ``rst_ni`` is low and in the cycle after its
       release, idle from the next cycle
   * - ``start_ok_next_o``
     - a start in the next cycle is legal, registered except for the mask by
       ``tx_start_i``
   * - ``spec_on_wire_o``
     - M2 holds a word of the speculative frame, from its preamble word
       through the word that holds its /T/ or /E/
   * - ``tx_end_o.valid``
     - in the cycle the last builder word is in M2 (the commit point), the
       cycle M2 holds the abort word, or the cycle after a withdrawn start,
       with ``aborted`` set in the last two cases. One pulse a frame

Receive MAC
-----------

Pipeline
~~~~~~~~

The receive MAC has three registers: the input register, a second stage that
holds the previous input word with its CRC checks, and the output register
that drives ``rx_valid_o`` and ``rx_word_o``. From the input register the
MAC finds the first control character, follows the frame and updates the
CRC over 1 to 8 bytes in parallel trees. The second stage keeps the update
that ends where the first control character falls. The output stage
realigns the bytes, looks one word ahead because /T/ may be in lane 0 of
the word after the last FCS byte, and compares the CRC of the frame end with
the good-frame residue 0xDEBB20E3. When a frame that started in lane 4 ends
in lanes 0 to 3 of a word, the output stage takes the update of that word
straight from the trees, which keeps the latency within 3 cycles. Only one
32-bit compare follows the trees, because a compare on every partial update
makes logic synthesis stall on the XOR trees.

Framing
~~~~~~~

A frame starts with /S/ in lane 0 or lane 4, followed by six 0x55 and the
SFD 0xD5. A preamble byte that differs sets ``error`` on the frame, and a
control character inside the preamble drops the start. The frame ends at the
first control character after the SFD. /T/ ends it normally, and any other
control character (/E/, idle, /S/) ends it with ``error`` set. A start in
lane 4 is also accepted in the word where the previous frame ends, if that
end is in lanes 0 to 4.

Words follow one a cycle with no gap from ``sof`` to ``eof``. Frame byte 0
is in lane 0 of the ``sof`` word. The FCS bytes are part of the stream. The
``eof`` word has ``keep`` contiguous from lane 0, and every other word has
``keep`` = 0xFF. Bytes outside ``keep`` are zero. A frame with no byte after
the SFD gives no word.

Verdict
~~~~~~~

The verdict bits are valid on the ``eof`` word only and are zero elsewhere.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``fcs_bad``
     - the CRC over the whole frame, FCS included, is not the residue, or the
       frame was cut for length
   * - ``error``
     - a preamble byte was wrong, or the frame ended on a control character
       other than /T/
   * - ``runt``
     - the frame has fewer than 64 bytes, FCS included
   * - ``too_long``
     - the frame has more than 1522 bytes. The MAC passes bytes 0 to 1521,
       ends the frame there with ``eof`` and ``fcs_bad``, and drops the
       rest. ``error`` then reflects the preamble only

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``xgmii_rxd_i``, ``xgmii_rxc_i``
     - 25GMII receive lane, taken into the input register every cycle
   * - ``rx_valid_o``
     - ``rx_word_o`` holds a frame word, one a cycle from ``sof`` to ``eof``
   * - ``rx_word_o``
     - ``data`` and ``keep`` realigned to lane 0, ``sof`` and ``eof``, and
       the verdict bits on the ``eof`` word

Latency
~~~~~~~

If the last FCS byte is on ``xgmii_rxd_i`` in cycle 0, the ``eof`` word is
on ``rx_word_o`` in cycle 3 at the latest. A frame that started in lane 4 and
ends in lanes 0 to 3 of a word arrives in cycle 2.

Verification
------------

The unit testbench in ``dv/unit/mac`` drives both MACs and a second
``yl_mac_rx`` fed from the transmit lane. It draws frames of 1 to 1514 builder
bytes with late merges and aborts (in the start cycle, on the preamble,
mid-frame, in the last cycle that is honored, one cycle too late, and on
frames that are not speculative), starts each frame as soon as
``start_ok_next`` allows or after a random delay, and resets both MACs in
mid-traffic. A table-driven CRC-32, written apart from the RTL, checks every
FCS. The transmit monitor checks the preamble, padding, FCS, /T/, the abort
ending, ``tx_end``, ``spec_on_wire``, and every gap against its own deficit
count. A frame started in the first cycle allowed must get exactly the gap of
that count, and within a run of such frames the gaps may fall at most 7 bytes
short of 12 each in total. The receive driver places /S/ in lane 0 or lane 4
with random gaps and inserts the faults listed below. Every output word and
verdict is compared, and the receive latency is measured for every frame that
is not cut for length. Tests with a ``_v`` suffix repeat a test on another
random stream (``+variant``).

.. list-table:: Tests in ``tests.list``
   :header-rows: 1

   * - Test
     - Content
   * - ``tx_b2b``
     - 800 frames back to back, 30 percent shorter than 73 bytes, late merges
   * - ``tx_spec``
     - 600 frames, speculative frames with aborts and withdrawn starts, random
       start delays. Fails unless both a withdrawn start and an abort on the
       preamble occur
   * - ``rx_mix``
     - 1500 starts with bad FCS, /E/, bad preamble, runts, over-length frames,
       empty frames and control characters in the preamble, at gaps from
       1 byte (/T/ and /S/ in one word)
   * - ``rx_line``
     - 3000 frames of 64 bytes at gaps of 5 to 12 bytes
   * - ``rx_long``
     - frames of 1 to 64 bytes and of 1520 to 1602 bytes
   * - ``loop``
     - both lanes at once, transmit looped into the second receiver
   * - ``reset``
     - both lanes with six resets in mid-traffic and a start in the first
       cycle after each

The figures below are from one run of every test on its fixed seed, in which
every test passed.

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Result
   * - eof after the last FCS byte, every test
     - 3 cycles at worst (limit 3)
   * - idle words between back-to-back frames (``tx_b2b``, seed 1)
     - 661, equal to the 661 the gaps need
   * - average back-to-back gap (``tx_b2b``, seed 1)
     - 11.995 bytes over 799 gaps
   * - shortest gap
     - 5 bytes
