Registers
=========

Software sets up and runs the engine through a 32-bit AXI4-Lite slave with a
16-bit byte address. The register file holds the global configuration, the
configuration of each of the 32 sessions, the session commands, read-only
session state and the statistics counters, and it passes template writes to
the frame builder. The C header ``sw/yl_toe_regs.h`` gives every address,
field position and value on this page under the same names with a ``YL_``
prefix, and the width of every field (names ending in ``_W``).

Access rules
------------

The write address and write data channels are independent. You can present
them in either order or in the same cycle. The slave takes one write and one
read at a time, so ``AWREADY`` and ``WREADY`` stay low from the write's
address or data handshake until its response has been accepted, and
``ARREADY`` stays low until the read data has been accepted. A write and a
read can be in progress together.

Registers are 32 bits wide and the two low address bits are ignored. A write
must have all four ``WSTRB`` bits set. A write with any strobe clear has no
effect and ends with SLVERR. ``AWPROT`` and ``ARPROT`` are ignored.

While reset is asserted every ready and valid output of the slave is low.
``AWREADY``, ``WREADY`` and ``ARREADY`` rise in the first cycle out of reset,
which follows the third rising edge of ``clk_i`` at which ``rst_ni`` is
sampled high (see :doc:`interface`). A transfer offered earlier waits until
that cycle.

Global registers
----------------

With a 1 ms tick the timer reset values are an initial retransmission timeout
of 1 s and a maximum of 60 s (RFC 6298, section 2), a TIME_WAIT of 60 s and a
reservation limit of one tick. The global values should be changed only while
every session is CLOSED, because open sessions may have taken copies.

This is release 1.0 of the block, so ``ID`` reads 0x594C0100.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0000
     - ID
     - [7:0]
     - RO
     - 0
     - Minor release number
   * -
     -
     - [15:8]
     - RO
     - 1
     - Major release number
   * -
     -
     - [31:16]
     - RO
     - 0x594C
     - Block code, "YL" in ASCII
   * - 0x0004
     - STATUS
     - [0]
     - RO
     - 0
     - An event is waiting in the event queue (any session)
   * -
     -
     - [1]
     - RO
     - 0
     - An order packet is open in the ingress (any session)
   * -
     -
     - [2]
     - RO
     - 0
     - The received-payload FIFO holds data
   * - 0x0008
     - LOCAL_MAC_LO
     - [31:0]
     - RW
     - 0
     - Local MAC address bits 31 to 0
   * - 0x000C
     - LOCAL_MAC_HI
     - [15:0]
     - RW
     - 0
     - Local MAC address bits 47 to 32 (bits 47 to 40 are sent first)
   * - 0x0010
     - RCV_WND
     - [15:0]
     - RW
     - 65535
     - Receive window advertised to the peer
   * -
     -
     - [19:16]
     - RW
     - 0
     - Window scale sent in the SYN, for every session without WSCALE_EN.
       A value above 14 is sent and used as 14
   * - 0x0014
     - IP_TTL
     - [7:0]
     - RW
     - 64
     - IPv4 time to live
   * - 0x0018
     - RTO_INIT
     - [15:0]
     - RW
     - 1000
     - Initial retransmission timeout in ticks
   * - 0x001C
     - RTO_MAX
     - [15:0]
     - RW
     - 60000
     - Largest retransmission timeout after backoff, in ticks
   * - 0x0020
     - RETRY_LIMIT
     - [3:0]
     - RW
     - 6
     - Retransmissions of one segment before the session is reset
   * - 0x0024
     - TIME_WAIT
     - [15:0]
     - RW
     - 60000
     - TIME_WAIT duration in ticks
   * - 0x0028
     - RESV_LIMIT
     - [15:0]
     - RW
     - 1
     - Longest port reservation by an armed frame, in ticks. With 0 the
       reservation ends at the ARM's response

Bits not listed read as zero and are ignored on writes.

Counters
--------

Counter ``i`` is read at ``0x0100 + 4 * i``. Counters are read only, count
from zero after reset and wrap at 2^32.

.. list-table::
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - RX_FRAMES
     - Frames that the receive MAC passes on. A start whose preamble holds a
       control character, and a frame with no byte after the SFD, are not
       counted
   * - 1
     - TX_FRAMES
     - Frames sent without an abort
   * - 2 to 13
     - RX_DROP (2 + reason)
     - Received frames dropped, one counter for each reason: FCS (0),
       ERROR (1), RUNT (2), LONG (3), MAC (4), NOT_IPV4 (5), IP_CSUM (6),
       FRAGMENT (7), NOT_TCP (8), NO_MATCH (9), TCP_CSUM (10), MALFORM (11)
   * - 14 to 17
     - ORDER_DROP (14 + reason)
     - Order packets dropped, one counter for each reason in the table below

An order packet is decided at its first beat. It is dropped whole, counted
once and reported by one ORDER_DROPPED event whose reason has the bit of the
counter set. When several reasons apply, the lowest reason number below is
the one counted. A packet that is taken and then passes the effective MSS, or
breaks the ``tkeep`` rule after its first beat, is cut short in the buffer and
never committed. It is counted and reported a few cycles after the beat that
broke the rule, while the rest of the packet is drained.

.. list-table::
   :header-rows: 1

   * - Reason
     - Name
     - Cause
   * - 0
     - STATE
     - The session is not ESTABLISHED, has a CLOSE pending, or left
       ESTABLISHED (RST, ABORT, retry limit) before the packet was committed
   * - 1
     - SPEC
     - A speculative frame of the session is armed or on the wire
   * - 2
     - ROOM
     - The session's buffer bank has less free space than the effective MSS,
       or its record ring is full
   * - 3
     - OVERMSS
     - The packet is longer than the effective MSS, or its ``tkeep`` is not
       all ones on a beat before the last or not contiguous from lane 0 on the
       last beat

A second block of counters counts the ARM_REFUSED events by reason. Like the
others, they are read only, count from zero after reset and wrap at 2^32.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Counts
   * - 0x0180 + 4 * (r - 1)
     - ARM_REFUSED (r = 1 to 12)
     - ARM_REFUSED events whose reason is the ``refuse_e`` value ``r``

Each event is counted as its unit raises it, before any merge in the event
queue, so a counter already includes every event delivered on ``evt_*``. The
disarms that the block reports as ARM_REFUSED events are counted too. Read
these counters for exact figures per reason, because a merged ARM_REFUSED
event carries the OR of several reason values.

Session registers
-----------------

Session ``s`` has a block of 64 bytes at ``0x1000 + 64 * s``. The offsets
below are within that block. The configuration words (offsets 0x00 to 0x1C)
can be written only while the session is CLOSED and no OPEN is pending. Read
them at any time.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x00
     - REMOTE_MAC_LO
     - [31:0]
     - RW
     - 0
     - Next-hop MAC address bits 31 to 0
   * - 0x04
     - REMOTE_MAC_HI
     - [15:0]
     - RW
     - 0
     - Next-hop MAC address bits 47 to 32
   * - 0x08
     - LOCAL_IP
     - [31:0]
     - RW
     - 0
     - Local IPv4 address
   * - 0x0C
     - REMOTE_IP
     - [31:0]
     - RW
     - 0
     - Peer IPv4 address
   * - 0x10
     - PORTS
     - [15:0]
     - RW
     - 0
     - Local TCP port
   * -
     -
     - [31:16]
     - RW
     - 0
     - Peer TCP port
   * - 0x14
     - VLAN
     - [15:0]
     - RW
     - 0
     - 802.1Q tag control information
   * -
     -
     - [16]
     - RW
     - 0
     - Send and expect the 802.1Q tag
   * - 0x18
     - MSS
     - [15:0]
     - RW
     - 1460
     - MSS sent in the SYN
   * -
     -
     - [19:16]
     - RW
     - 0
     - WSCALE, the session's own window scale. A value above 14 is sent and
       used as 14
   * -
     -
     - [20]
     - RW
     - 0
     - WSCALE_EN, send WSCALE in the SYN and scale the receive window by it
       instead of the global shift in RCV_WND
   * - 0x1C
     - ISS
     - [31:0]
     - RW
     - 0
     - Initial send sequence number used by the next OPEN
   * - 0x20
     - CMD
     - [1:0]
     - WO
     - 0
     - Command: OPEN (1), CLOSE (2), ABORT (3)
   * - 0x24
     - STATE
     - [3:0]
     - RO
     - 0
     - Connection state: CLOSED (0), SYN_SENT (1), ESTABLISHED (2),
       FIN_WAIT_1 (3), FIN_WAIT_2 (4), CLOSING (5), TIME_WAIT (6),
       CLOSE_WAIT (7), LAST_ACK (8)
   * -
     -
     - [8]
     - RO
     - 0
     - A speculative frame is armed or on the wire
   * -
     -
     - [9]
     - RO
     - 0
     - A frame of the session is granted and not yet complete
   * -
     -
     - [10]
     - RO
     - 0
     - An order packet of the session is open in the ingress
   * -
     -
     - [11]
     - RO
     - 0
     - CLOSE is pending: set by an accepted CLOSE and held until the session
       is CLOSED
   * -
     -
     - [12]
     - RO
     - 0
     - The session has an event that has not been read from the event queue
   * -
     -
     - [13]
     - RO
     - 0
     - OPEN has been accepted and the session is still CLOSED
   * - 0x28
     - ROOM
     - [12:0]
     - RO
     - 4096
     - Free bytes in the session's buffer bank
   * -
     -
     - [21:16]
     - RO
     - 32
     - Free segment records
   * - 0x2C
     - SND_UNA
     - [31:0]
     - RO
     - 0
     - Oldest unacknowledged sequence number
   * - 0x30
     - SND_NXT
     - [31:0]
     - RO
     - 0
     - Next sequence number to send
   * - 0x34
     - RCV_NXT
     - [31:0]
     - RO
     - 0
     - Next sequence number expected from the peer
   * - 0x38
     - SND_WND
     - [31:0]
     - RO
     - 0
     - Peer window after scaling
   * - 0x3C
     - PEER
     - [15:0]
     - RO
     - 0
     - Effective MSS (the smaller of the two sides' MSS)
   * -
     -
     - [19:16]
     - RO
     - 0
     - Peer window scale

An order packet is admitted only while ROOM shows at least the effective MSS
of free bytes and at least one free record, so you can read ROOM to pace the
order path of one session.

Commands
--------

A command write is checked against the session in the cycle it is executed.
An accepted command is passed to the other units as a one-cycle pulse and the
write ends with OKAY. A refused command has no effect and ends with SLVERR.

.. list-table::
   :header-rows: 1

   * - Command
     - Accepted when
   * - OPEN
     - The session is CLOSED with no OPEN pending, no speculative frame armed
       or on the wire, no frame granted, no RST of the session waiting to be
       sent, no order packet open in the ingress, and no CLOSED or RESET
       event of the session waiting in the event queue (including the output
       register)
   * - CLOSE
     - The session is ESTABLISHED or CLOSE_WAIT
   * - ABORT
     - The session is not CLOSED

After an OPEN is accepted, bit 13 of STATE stays set until the session is seen
out of CLOSED. Until then the session counts as busy: a second OPEN, an ABORT
and configuration writes end with SLVERR. Read the event queue dry of the
session's CLOSED and RESET events before you open it again, so that its
events always leave the queue in the order they happened.

The order path sees an accepted CLOSE from the second cycle after its write
response or, when a frame of the session was arriving, after that frame's
receive event (:doc:`tcp`, Requests that meet on one session).

Templates
---------

Each of the 16 order templates has a 32-byte descriptor at
``0x3000 + 32 * t`` and a 256-byte payload at ``0x4000 + 256 * t``. Both are
write only. The register file forwards each write to the frame builder as a
one-cycle pulse carrying a 13-bit byte address and the data. The address is
the write address minus 0x3000, so descriptors land at 0x0000 to 0x01FF and
payloads at 0x1000 to 0x1FFF (bit 12 marks the payload). The write response
waits for the builder's answer and is SLVERR when the builder refuses the
write, for example because the template is armed or on the wire.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Meaning
   * - 0x00
     - LEN
     - [8:0]
     - Payload length in bytes (1 to 256)
   * - 0x04 + 4 * f
     - FIELDf (f = 0 to 3)
     - [7:0]
     - Payload offset of late field ``f``
   * -
     -
     - [11:8]
     - Width of the field in bytes (1 to 8)
   * -
     -
     - [15]
     - The field is used
   * - 0x14
     - VALID
     - [0]
     - The template may be armed

Descriptor offsets 0x18 and 0x1C are not mapped.

Error responses
---------------

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - Any write with a ``WSTRB`` bit clear
     - SLVERR, no effect
   * - Read or write of an address not listed on this page (0x002C to 0x00FF,
       0x0148 to 0x017F, 0x01B0 to 0x0FFF, 0x1800 to 0x2FFF, descriptor offsets 0x18 and 0x1C,
       0x3200 to 0x3FFF, 0x5000 to 0xFFFF)
     - SLVERR, read data zero
   * - Write to ID, STATUS, a counter or a read-only session register
       (offsets 0x24 to 0x3C)
     - SLVERR, no effect
   * - Read of a session CMD register or of the template space
     - SLVERR, read data zero
   * - Write to a session configuration register while the session is not
       CLOSED or an OPEN is pending
     - SLVERR, no effect
   * - Command refused by the rules above, or command value 0
     - SLVERR, no command issued
   * - Template write refused by the frame builder
     - SLVERR
