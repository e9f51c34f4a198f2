Yellowlegs-TOE
==============

Yellowlegs-TOE is a TCP offload engine for order entry. It keeps 32 IPv4 TCP
client sessions on one 25 Gb/s Ethernet port and sends three kinds of data
frame: speculative order frames that start on the wire before their price and
quantity are known, ordinary orders that you write over AXI4-Stream, and
retransmissions. It runs on one clock of 390.625 MHz and is written to close
timing at 425 MHz on ASAP7.

Design
------

Receive frames enter ``yl_mac_rx``, which checks the FCS and realigns each
frame to lane 0. ``yl_rx_parse`` checks Ethernet, IPv4 and TCP, matches the
4-tuple against every session in one cycle, streams the payload into the
egress FIFO and hands one receive event per frame to ``yl_tcp_state``. The
session state unit applies the TCP rules in arrival order and decides whether
the payload is delivered good or bad at its last beat.

On the transmit side ``yl_tx_sched`` chooses the next frame while the current
one is still on the wire: the armed speculative frame first, then
retransmissions, then new orders, then control frames. ``yl_spec_tx`` builds
every frame from the session's header template and its precomputed checksum
sums, and ``yl_mac_tx`` appends the FCS and places /S/ and /T/ on the 25GMII
lane.

Every committed payload byte is kept in the session's 4 KiB bank of
``yl_rtx`` with a record of its segment and payload sum, so a retransmission
never rereads the payload to compute a checksum. ``yl_rtx`` also runs the RTO,
probe and TIME_WAIT timers. ``yl_host`` holds the register file, the order
ingress, the payload egress and the event queue.

.. code-block:: text

   25GMII rx -> yl_mac_rx -> yl_rx_parse -> yl_tcp_state -> yl_tx_sched
                                 |               |              |
                                 v               v              v
   AXI4-Stream rx <---------- yl_host ------> yl_rtx -----> yl_spec_tx -> yl_mac_tx -> 25GMII tx
   AXI4-Lite, orders, events ----^                              ^
   strategy port -----------------------------------------------+

Using the block
---------------

You configure each session over AXI4-Lite, open it with the OPEN command and
wait for its ESTABLISHED event. Ordinary orders are then written as packets
on the order stream, one packet a segment. For the lowest latency you write
an order template ahead of time, ARM it on the strategy port, BIND the late
fields and COMMIT when the trading decision is made. The pages below give the
rules in that order. How the block is tested, and how each target is
measured, is described in :doc:`verification`. The README at the top of the
repository gives the make targets, the measured results and the known
issues, which are listed there only.

.. toctree::
   :maxdepth: 1

   interface
   registers
   tcp
   units
   mac
   rx_parse
   tcp_state
   tx
   rtx
   verification
   model
   synthesis
   design_review
