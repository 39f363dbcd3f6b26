Guadalupe-FH interface
======================

Guadalupe-FH takes one sequenced market-data feed on two 25 Gb/s multicast lines, A and B, and delivers every message once and in sequence order on a 128-bit output stream. It arbitrates the two lines message by message, so the first copy of each message wins, and it passes a message on before the frame that carries it has ended. A message lost on both lines is requested from replay servers. On a late join the block replays the session from the sequence you ask for while a DRAM spill ring holds the live feed, and it switches to cut-through at the exact message where the replay and the spill meet the live head.

Builds
------

Both builds share the lines, the output, the DRAM port, the registers and the interrupt. They differ only in the replay port.

.. list-table::
   :header-rows: 1
   :widths: 8 14 40 38

   * - Build
     - Top
     - Replay port
     - Recovery
   * - U
     - ``gfh_top_u``
     - A 64-bit AXI4-Stream pair to a unicast MAC
     - Request datagrams over UDP, answered with house datagrams
   * - T
     - ``gfh_top_t``
     - A 64-bit byte stream each way to a TCP offload engine, with open, close and state sideband
     - A replay session over TCP, logged in for the whole feed session

Build T is specified here in full but lands after build U, together with its registers and tests. Sections and fields that belong to it alone say so.

Clock and reset
---------------

The block has one clock, ``clk_i`` at 600 MHz, and one reset domain. ``rst_ni`` is active low and asserts asynchronously. Its release passes a two-flop synchronizer, so the block leaves reset at the second rising edge of ``clk_i`` after ``rst_ni`` rises. "In reset" below covers the whole time from ``rst_ni`` falling to that edge.

While the block is in reset, every ready and valid output, ``tcp_close_o`` and ``irq_o`` are low, and no port accepts a transfer. Reset returns every register to its reset value, counters and configuration included. It discards everything in flight, which covers the line buffers, hold, the spill rings and their pointers, the gap table, the requests, any connection state and the output FIFO. The block comes back IDLE, and you configure it and join again. Data left in DRAM is never read again.

The ready outputs are registered behind the synchronizer, so they rise one edge after the block leaves reset. From the third rising edge after ``rst_ni`` rises, ``line_a_tready_o``, ``line_b_tready_o``, ``dram_bready_o``, ``dram_rready_o`` and, in build U, ``rply_rx_tready_o`` are high for good, and the register port takes accesses. A beat or register access presented in the first cycle after reset is therefore taken a cycle later. The other ready outputs follow the rules of their ports.

A reset in mid-traffic cuts transfers short. An output record that has not reached its tlast is never completed, so the consumer drops a partial record when the block is reset. The same holds for a request frame on ``rply_tx`` and a message on ``tcp_tx``. A MAC may be in mid-frame when the reset ends, so every frame receiver (both lines, and the replay receiver of build U) discards what it receives up to and including the first beat with tlast. The first frame that ends after reset is therefore dropped, whether or not it started before, and it is not counted. In build T the block closes a connection that ``tcp_state_i`` shows as other than CLOSED after reset before it opens its own, and it accepts and discards ``tcp_rx`` bytes until its own connection is established. AXI4 requires both ends of an interface to be reset together, so the DRAM and its interconnect, and the register master, must be reset with the block.

Ports
-----

Every port is synchronous to ``clk_i``. Streams follow AXI4-Stream rules. A beat is taken in a cycle with valid and ready high, and a valid beat that is not taken stays valid with its payload unchanged. A dash in the reset column marks a data output that has no defined value while its valid is low.

Common ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 7 58

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``clk_i``
     - in
     - 1
     -
     - Clock, 600 MHz.
   * - ``rst_ni``
     - in
     - 1
     -
     - Asynchronous reset, active low.
   * - ``time_i``
     - in
     - 64
     -
     - Ingress time. It is sampled on the first beat of every received frame and copied into ``tuser.ingress_time``. The block does not interpret it.
   * - ``line_a_tdata_i``
     - in
     - 64
     -
     - Line A from MAC A. Byte 0 of a frame is in bits 7:0 of its first beat.
   * - ``line_a_tkeep_i``
     - in
     - 8
     -
     - Valid bytes, contiguous from lane 0. Only the last beat of a frame may be partial.
   * - ``line_a_tvalid_i``
     - in
     - 1
     -
     - Beat valid.
   * - ``line_a_tlast_i``
     - in
     - 1
     -
     - Last beat of a frame.
   * - ``line_a_tuser_i``
     - in
     - 1
     -
     - Frame error (bad FCS), valid with tlast.
   * - ``line_a_tready_o``
     - out
     - 1
     - 0
     - Low in reset and in the cycle after it, then high for good. Live ingress never stalls.
   * - ``line_b_tdata_i``
     - in
     - 64
     -
     - Line B from MAC B, as line A.
   * - ``line_b_tkeep_i``
     - in
     - 8
     -
     - As line A.
   * - ``line_b_tvalid_i``
     - in
     - 1
     -
     - As line A.
   * - ``line_b_tlast_i``
     - in
     - 1
     -
     - As line A.
   * - ``line_b_tuser_i``
     - in
     - 1
     -
     - As line A.
   * - ``line_b_tready_o``
     - out
     - 1
     - 0
     - As line A.
   * - ``out_tdata_o``
     - out
     - 128
     - \-
     - Output record bytes, byte 0 of a record in bits 7:0 of its first beat.
   * - ``out_tkeep_o``
     - out
     - 16
     - \-
     - Valid bytes, contiguous from lane 0 (see Output records).
   * - ``out_tvalid_o``
     - out
     - 1
     - 0
     - Beat valid.
   * - ``out_tlast_o``
     - out
     - 1
     - \-
     - Last beat of a record.
   * - ``out_tuser_o``
     - out
     - 140
     - \-
     - Record sideband (``out_user_t``), the same on every beat of a record except for ``flags.aborted``.
   * - ``out_tready_i``
     - in
     - 1
     -
     - Consumer ready.
   * - ``dram_awid_o``
     - out
     - 6
     - \-
     - Write ID.
   * - ``dram_awaddr_o``
     - out
     - 40
     - \-
     - Write byte address.
   * - ``dram_awlen_o``
     - out
     - 8
     - \-
     - Beats minus one, at most 15.
   * - ``dram_awsize_o``
     - out
     - 3
     - \-
     - Always 4 (16 bytes).
   * - ``dram_awburst_o``
     - out
     - 2
     - \-
     - Always 1 (INCR).
   * - ``dram_awvalid_o``
     - out
     - 1
     - 0
     - Write address valid.
   * - ``dram_awready_i``
     - in
     - 1
     -
     - Write address ready.
   * - ``dram_wdata_o``
     - out
     - 128
     - \-
     - Write data.
   * - ``dram_wstrb_o``
     - out
     - 16
     - \-
     - Write strobes. Partial strobes can occur at the end of a block.
   * - ``dram_wlast_o``
     - out
     - 1
     - \-
     - Last beat of a write burst.
   * - ``dram_wvalid_o``
     - out
     - 1
     - 0
     - Write data valid.
   * - ``dram_wready_i``
     - in
     - 1
     -
     - Write data ready.
   * - ``dram_bid_i``
     - in
     - 6
     -
     - Write response ID.
   * - ``dram_bresp_i``
     - in
     - 2
     -
     - Write response. Anything but OKAY is a DRAM error.
   * - ``dram_bvalid_i``
     - in
     - 1
     -
     - Write response valid.
   * - ``dram_bready_o``
     - out
     - 1
     - 0
     - Low in reset and in the cycle after it, then high for good.
   * - ``dram_arid_o``
     - out
     - 6
     - \-
     - Read ID.
   * - ``dram_araddr_o``
     - out
     - 40
     - \-
     - Read byte address.
   * - ``dram_arlen_o``
     - out
     - 8
     - \-
     - Beats minus one, at most 15.
   * - ``dram_arsize_o``
     - out
     - 3
     - \-
     - Always 4 (16 bytes).
   * - ``dram_arburst_o``
     - out
     - 2
     - \-
     - Always 1 (INCR).
   * - ``dram_arvalid_o``
     - out
     - 1
     - 0
     - Read address valid.
   * - ``dram_arready_i``
     - in
     - 1
     -
     - Read address ready.
   * - ``dram_rid_i``
     - in
     - 6
     -
     - Read data ID.
   * - ``dram_rdata_i``
     - in
     - 128
     -
     - Read data.
   * - ``dram_rresp_i``
     - in
     - 2
     -
     - Read response. Anything but OKAY is a DRAM error.
   * - ``dram_rlast_i``
     - in
     - 1
     -
     - Last beat of a read burst.
   * - ``dram_rvalid_i``
     - in
     - 1
     -
     - Read data valid.
   * - ``dram_rready_o``
     - out
     - 1
     - 0
     - Low in reset and in the cycle after it, then high for good.
   * - ``csr_awaddr_i``
     - in
     - 12
     -
     - Register write address.
   * - ``csr_awvalid_i``
     - in
     - 1
     -
     - Write address valid.
   * - ``csr_awready_o``
     - out
     - 1
     - 0
     - Write address ready.
   * - ``csr_wdata_i``
     - in
     - 32
     -
     - Write data.
   * - ``csr_wstrb_i``
     - in
     - 4
     -
     - Write byte strobes.
   * - ``csr_wvalid_i``
     - in
     - 1
     -
     - Write data valid.
   * - ``csr_wready_o``
     - out
     - 1
     - 0
     - Write data ready.
   * - ``csr_bresp_o``
     - out
     - 2
     - \-
     - Write response, OKAY or SLVERR.
   * - ``csr_bvalid_o``
     - out
     - 1
     - 0
     - Write response valid.
   * - ``csr_bready_i``
     - in
     - 1
     -
     - Write response ready.
   * - ``csr_araddr_i``
     - in
     - 12
     -
     - Register read address.
   * - ``csr_arvalid_i``
     - in
     - 1
     -
     - Read address valid.
   * - ``csr_arready_o``
     - out
     - 1
     - 0
     - Read address ready.
   * - ``csr_rdata_o``
     - out
     - 32
     - \-
     - Read data.
   * - ``csr_rresp_o``
     - out
     - 2
     - \-
     - Read response, OKAY or SLVERR.
   * - ``csr_rvalid_o``
     - out
     - 1
     - 0
     - Read data valid.
   * - ``csr_rready_i``
     - in
     - 1
     -
     - Read data ready.
   * - ``irq_o``
     - out
     - 1
     - 0
     - Level interrupt, high while an enabled interrupt status bit is set.

The DRAM port is an AXI4 master with 128-bit data. It issues INCR bursts of at most 16 beats that cross neither a 4 KiB boundary nor the end of a ring, and it reads and writes only inside the two rings set in the registers. It keeps at most 32 reads and 16 writes outstanding. Read data of different IDs may come back in any order and interleaved, and the block never back-pressures the R and B channels.

The register port is an AXI4-Lite slave. It takes a write when both the address and the data are valid, and it may hold ``csr_awready_o`` and ``csr_wready_o`` low until both are. It handles one write and one read at a time, so it takes the next address of a kind only after the response to the previous one has been accepted.

Build U replay port
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 7 58

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``rply_rx_tdata_i``
     - in
     - 64
     -
     - Replay responses from the unicast MAC, framed as a line.
   * - ``rply_rx_tkeep_i``
     - in
     - 8
     -
     - As a line.
   * - ``rply_rx_tvalid_i``
     - in
     - 1
     -
     - As a line.
   * - ``rply_rx_tlast_i``
     - in
     - 1
     -
     - As a line.
   * - ``rply_rx_tuser_i``
     - in
     - 1
     -
     - Frame error (bad FCS), valid with tlast.
   * - ``rply_rx_tready_o``
     - out
     - 1
     - 0
     - Low in reset and in the cycle after it, then high for good. The replay receiver never stalls.
   * - ``rply_tx_tdata_o``
     - out
     - 64
     - \-
     - Request frames to the unicast MAC, whole Ethernet frames without FCS. Byte 0 is in bits 7:0.
   * - ``rply_tx_tkeep_o``
     - out
     - 8
     - \-
     - Valid bytes, contiguous from lane 0, partial only on the last beat.
   * - ``rply_tx_tvalid_o``
     - out
     - 1
     - 0
     - Beat valid.
   * - ``rply_tx_tlast_o``
     - out
     - 1
     - \-
     - Last beat of a frame.
   * - ``rply_tx_tready_i``
     - in
     - 1
     -
     - MAC ready.

Build T replay port
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 7 7 58

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - ``tcp_tx_tdata_o``
     - out
     - 64
     - \-
     - Byte stream to the TCP engine, first byte in bits 7:0. There is no tlast.
   * - ``tcp_tx_tkeep_o``
     - out
     - 8
     - \-
     - Valid bytes, contiguous from lane 0. Any beat may be partial, and a beat carries at least one byte.
   * - ``tcp_tx_tvalid_o``
     - out
     - 1
     - 0
     - Beat valid. A beat that is not taken is withdrawn only when a failed connection is closed, in the cycle ``tcp_close_o`` is high.
   * - ``tcp_tx_tready_i``
     - in
     - 1
     -
     - Engine ready.
   * - ``tcp_rx_tdata_i``
     - in
     - 64
     -
     - Byte stream from the TCP engine, first byte in bits 7:0.
   * - ``tcp_rx_tkeep_i``
     - in
     - 8
     -
     - Valid bytes, contiguous from lane 0. Any beat may be partial.
   * - ``tcp_rx_tvalid_i``
     - in
     - 1
     -
     - Beat valid.
   * - ``tcp_rx_tready_o``
     - out
     - 1
     - 0
     - Low while the session client or its release buffer cannot take more, so the engine closes its window. It is never low for want of hold cells.
   * - ``tcp_open_valid_o``
     - out
     - 1
     - 0
     - Open a connection to ``tcp_open_ip_o`` and ``tcp_open_port_o``, held until ``tcp_open_ready_i``.
   * - ``tcp_open_ready_i``
     - in
     - 1
     -
     - The engine took the open request.
   * - ``tcp_open_ip_o``
     - out
     - 32
     - \-
     - Server IPv4 address (SERVER_n_IP).
   * - ``tcp_open_port_o``
     - out
     - 16
     - \-
     - Server TCP port (SERVER_n_PORT).
   * - ``tcp_close_o``
     - out
     - 1
     - 0
     - One-cycle pulse that closes the connection.
   * - ``tcp_state_i``
     - in
     - 2
     -
     - Connection state: 0 CLOSED, 1 CONNECTING, 2 ESTABLISHED, 3 FAILED.

Framing
-------

Every multi-byte field on the wire is big-endian.

House datagram
~~~~~~~~~~~~~~

The feed, and every replay response, is carried in house datagrams, one per UDP payload.

.. list-table::
   :header-rows: 1
   :widths: 10 10 20 60

   * - Offset
     - Bytes
     - Field
     - Meaning
   * - 0
     - 10
     - session
     - Session name, compared as 80 bits.
   * - 10
     - 8
     - sequence
     - Sequence of the first message, or the next sequence for a heartbeat and an end of session.
   * - 18
     - 2
     - count
     - Number of messages. 0 marks a heartbeat and 0xFFFF an end of session.
   * - 20
     - 2
     - length
     - Length L of the first message, 1 or more.
   * - 22
     - L
     - message
     - Message bytes, followed by the length and bytes of each further message.

Sequences start at 1 in every session, and message i of a datagram (counting from 0) has sequence + i. A datagram fits an IPv4 packet of at most 1,500 bytes, so it is at most 1,472 bytes long and a message is at most 1,450 bytes. The layout is that of MoldUDP64, so tshark decodes it with ``-d udp.port==N,moldudp64``.

A heartbeat is the 20-byte header alone, and its sequence is the next sequence the publisher will send, which is the live head. An end of session is the header alone, and its sequence is one past the last message of the session. A datagram must end exactly after its last counted message, or after the header for a heartbeat or an end of session. Anything else is a framing error (see Frame acceptance).

Build U request datagram
~~~~~~~~~~~~~~~~~~~~~~~~

Build U sends each request to one server as a 62-byte Ethernet frame. The frame goes out without FCS and without padding, in eight beats, the last with tkeep 0x3F. It carries no VLAN tag.

.. list-table::
   :header-rows: 1
   :widths: 8 7 25 60

   * - Offset
     - Bytes
     - Field
     - Value
   * - 0
     - 6
     - destination MAC
     - SERVER_n_MAC of the server.
   * - 6
     - 6
     - source MAC
     - LOCAL_MAC.
   * - 12
     - 2
     - EtherType
     - 0x0800.
   * - 14
     - 1
     - version and IHL
     - 0x45.
   * - 15
     - 1
     - DSCP and ECN
     - 0x00.
   * - 16
     - 2
     - total length
     - 48
   * - 18
     - 2
     - identification
     - 0x0000.
   * - 20
     - 2
     - flags and fragment offset
     - 0x4000 (don't fragment).
   * - 22
     - 1
     - TTL
     - 64
   * - 23
     - 1
     - protocol
     - 17 (UDP).
   * - 24
     - 2
     - header checksum
     - Ones' complement of the ones' complement sum of the ten header words, taken with this field zero.
   * - 26
     - 4
     - source address
     - LOCAL_IP.
   * - 30
     - 4
     - destination address
     - SERVER_n_IP.
   * - 34
     - 2
     - source port
     - LOCAL_PORT.
   * - 36
     - 2
     - destination port
     - SERVER_n_PORT.
   * - 38
     - 2
     - UDP length
     - 28
   * - 40
     - 2
     - UDP checksum
     - Ones' complement of the ones' complement sum over the pseudo-header (source address, destination address, zero byte, protocol 17, UDP length 28), the UDP header with this field zero and the payload. A result of 0x0000 is sent as 0xFFFF.
   * - 42
     - 10
     - session
     - Current session.
   * - 52
     - 8
     - first sequence
     - First sequence requested.
   * - 60
     - 2
     - count
     - Messages requested, 1 to PACE_BURST.

The server answers with house datagrams of the same session, addressed to LOCAL_IP and LOCAL_PORT, in any order and possibly repeated. The block does not match a response to a request. It takes every message that fills a listed gap and drops the rest.

Build T session messages
~~~~~~~~~~~~~~~~~~~~~~~~

Each message in either direction is a 2-byte length, then a 1-byte type, then the payload, where the length counts the type byte and the payload. Messages follow one another in the byte stream without padding.

.. list-table::
   :header-rows: 1
   :widths: 9 17 9 9 26 30

   * - Dir
     - Message
     - Type
     - Length
     - Payload
     - When
   * - client
     - Login
     - 0x4C
     - 11
     - session (10 bytes)
     - Once the connection is established and the session is known.
   * - client
     - Request
     - 0x52
     - 21
     - session (10), first sequence (8), count (2)
     - For each request, once logged in.
   * - client
     - Logout
     - 0x4F
     - 1
     - none
     - At leave, at end of session, at a session change and before a failover, each time followed by ``tcp_close_o``.
   * - server
     - Login accepted
     - 0x41
     - 11
     - session (10 bytes)
     - In answer to Login.
   * - server
     - Login rejected
     - 0x4A
     - 2
     - reason (1 byte, not interpreted)
     - In answer to Login.
   * - server
     - Data
     - 0x53
     - 21 to 1,473
     - one house datagram
     - Replayed messages, in the order the server sends them.
   * - server
     - Heartbeat
     - 0x48
     - 1
     - none
     - At the server's discretion. It has no effect.
   * - server
     - End of session
     - 0x5A
     - 1
     - none
     - The server will send nothing more for this session.

At a join the block opens a connection to the current server. When ``tcp_state_i`` shows ESTABLISHED and the session is known, it sends Login, and it sends requests only after Login accepted has come back with the same session. It then stays logged in for the whole session, so a request never waits for a connection. It logs out only at leave, at end of session, at a session change (after which it connects and logs in again for the new session) and before a failover.

The block connects to the server that new requests go to, which is the lowest usable server at a join. Usable servers are those enabled and in the join set.

Each of these counts as a connection failure: Login rejected, Login accepted with another session, no Login accepted within REQUEST_TIMEOUT of the Login, ``tcp_state_i`` showing FAILED, or CLOSED when the block did not close it, a server End of session, a message type not in the table, and a length other than the one the table gives for its type. The block closes a failed connection at once with ``tcp_close_o``, and a client message that it had not finished sending is dropped with it. Every request in flight on the connection times out at once, as in Gaps and requests, and the login counts as one failure of the server. The block then waits BACKOFF × 2\ :sup:`k-1` cycles after the k-th failure on the server and opens the connection again, to the same server until it has failed ATTEMPTS times there, and then to the next usable server in index order. A login accepted sets the count of failures back to zero. When every usable server has failed since the last login accepted, REPLAY_DOWN is raised, the ranges of the requests in flight are declared lost, and the block starts again at the lowest usable server after the backoff.

Logout is sent only on a connection whose Login has been sent and that has not failed. A connection left before its Login is sent is closed without Logout, and one left while its Login awaits an answer is closed after a Logout. A failed connection is never logged out, so a Login rejected, a Login accepted with another session and a Login left unanswered for REQUEST_TIMEOUT each end in ``tcp_close_o`` alone. Until ``tcp_close_o`` the block goes on taking server messages on a connection that has not failed, so a Data message that arrives whole while a Logout waits to go out is taken as usual. Between a failure and its close, and in the cycle of ``tcp_close_o``, ``tcp_rx_tready_o`` is low, so no byte is taken that the block would drop.

When a range fails over, new requests go to its new server, so the block logs out, closes and connects to that server at once, without a backoff. FAILOVER is raised and FAILOVERS counts one each time the connection opens to a server other than the one before. Requests in flight on the old connection keep their deadlines, and a failure of the new connection does not time them out. Parts re-sent on a new connection are sent in sequence order. Data messages are checked for framing like a replay datagram of build U. A Data message that arrives before Login accepted is skipped whole without a count, and the connection stays up.

The block releases replayed messages from a buffer of 256 beats of 16 bytes, in which a message of L bytes takes (L - 1) / 16 + 1 beats. It takes the bytes of a Data message past its count only once the buffer has room for every message of it, with ``tcp_rx_tready_o`` low while it waits. A Data message whose messages need more than 256 beats, such as one of more than 256 one-byte messages, can never fit. It is taken without waiting and dropped whole, like a replay datagram that fails a check, and its range is requested again.

Frame acceptance
----------------

Each receiver parses Ethernet II with at most one 802.1Q tag, IPv4 with or without options, and UDP. It decides whether a frame may pass before it releases any message, and a frame dropped at this stage has no effect except its counter. A frame passes when every condition below holds, and it is counted under the first one that fails.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Condition
   * - runt
     - The frame reaches the end of its UDP header before tlast. A frame that fails the protocol check has no UDP header as described here, so a short one may count here or under protocol.
   * - protocol
     - The EtherType is 0x0800, or 0x8100 followed by a tag and the EtherType 0x0800. The IPv4 version is 4, the IHL is 5 to 15, and the protocol is 17.
   * - VLAN
     - With VLAN_CHECK set, the frame carries a tag with VLAN_ID. The priority and DEI bits are ignored. The replay receiver does not check the VLAN.
   * - header checksum
     - The IPv4 header checksum, options included, is correct.
   * - fragment
     - The more-fragments flag and the fragment offset are zero.
   * - length
     - The IPv4 total length is at most 1,500 and at least the header length plus 28. The UDP length is at least 28 and at most the total length less the header length. Bytes after the UDP length are ignored.
   * - address
     - Line A needs destination address LINE_A_GROUP and destination port LINE_A_PORT, line B likewise. The replay receiver needs destination LOCAL_IP and LOCAL_PORT and a source address equal to SERVER_n_IP of a server that is enabled and in the join set. The join set is the one copied at the last accepted JOIN, and is empty after reset. The destination MAC is not checked.

A frame that passes has its header decoded, and a line frame's messages are released as their bytes arrive. At tlast the frame is checked again, and it fails when any of these holds:

* the frame-error bit (``tuser``) is set on the tlast beat,
* the UDP checksum is not zero and does not verify,
* the frame ends before its UDP length is reached,
* a framing error: a length prefix overruns the datagram, the datagram ends before its count of messages, bytes follow the last counted message, a length is zero, or a heartbeat or end of session is longer than its header.

A line frame that fails has the messages it released retracted, and its sequences are refilled from the other line or reopened as a gap, as Speculation and failed frames describes. A message that its datagram ends before completing makes its frame fail, and a record of it that has begun to leave is closed with ``flags.aborted``. A message cut short by its frame none of which has left when the frame fails is discarded with the frame. A replay frame releases nothing before it has passed every check, so a replay frame that fails is dropped whole.

A datagram that passed every check and carries a session other than the current one is dropped and counted (OTHER_SESSION), unless it starts a session change. While the block is IDLE every datagram is dropped after its checks. Such a datagram counts under DATAGRAMS, and a heartbeat also under HEARTBEATS. Whether it also counts under OTHER_SESSION, or its messages under REPLAY_DROPS, is free. The same holds while the block is leaving. The checks still keep the line state up to date.

Short messages
~~~~~~~~~~~~~~

Each receiver has its own datagram decoder (gfh_dgram), which sends one step a cycle: a datagram header, a 16-byte beat of a message, or a datagram result. A message of L bytes takes (L - 1) / 16 + 1 steps. A line beat can complete three messages of one byte, so messages of one or two bytes can arrive faster than the decoder sends them. The line is never stalled for this. Messages that cannot leave at once wait in the decoder, which holds the following.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Store
     - Size
     - Taken up by
   * - Message queue
     - 520
     - Each message from its length prefix until its last beat has been sent.
   * - Beat buffer
     - 512 beats
     - Each line beat from its arrival until every message in it has been sent. Only beats behind the oldest waiting message count.
   * - Datagram records
     - 32
     - Each datagram from its header until its result has been sent.

A datagram that finds the message queue or the records full fails as a framing error and counts under FAIL_FRAMING, and the messages it queued before are still sent. When the oldest waiting message falls 510 line beats behind the newest beat, its bytes are about to be written over. Every message that waits at that moment is then sent closed with ``flags.aborted``, each datagram it belongs to fails in the same way, and no further message is queued until the queue is empty.

A decoder that holds nothing takes any datagram of up to 1,472 bytes whole, since every message has at least one byte. The largest case is 484 one-byte messages in 184 line beats, of which about 300 wait at once when the beats arrive back to back. Over a longer run the decoder sends at most one message a cycle. A line that carries full-size datagrams of one-byte messages at 25 Gb/s brings about 1.6 messages a cycle, so two such datagrams in a row are taken and a longer run overflows the decoder. Messages of 3 bytes or more arrive at less than one a cycle on average at 25 Gb/s.

Every message keeps the ``ingress_time`` of its own frame and the ``frame`` of its own datagram while it waits. A message of 8 bytes or more that does not follow a waiting message leaves the decoder within the latency budget, which the Live latency target relies on.

Because the decoder and the arbiter each pass at most one message a cycle, a message that follows a run of waiting messages also carries every wait that the run met in the arbiter, for example behind the other line's decoder (see Arbitration). The frame of a late run resolves once its datagram result leaves the decoder, which can be while later messages of the frame still wait in the arbiter. The line then presents nothing for about five cycles, while its claims in flight are answered and the resolution is classified.

Output records
--------------

The output carries records. Every record starts on a new beat with its byte 0 in lane 0, and ends with tlast. A MESSAGE record carries exactly one message, and every other record is one beat. ``out_tuser_o`` is the same on every beat of a record, except that ``flags.aborted`` can first be set on the last beat. The output never drops anything because ``out_tready_i`` is low. Messages then wait in hold or in the spill ring.

.. list-table::
   :header-rows: 1
   :widths: 6 18 10 28 14 24

   * - Kind
     - Record
     - Beats
     - ``tdata``
     - ``tkeep``
     - ``tuser.seq``
   * - 0
     - MESSAGE
     - ceil(L / 16)
     - The message bytes, without their length prefix
     - see below
     - The message's sequence.
   * - 1
     - COMMIT
     - 1
     - Bits 63:0 hold the last sequence committed
     - 0x00FF
     - The first sequence committed.
   * - 2
     - RETRACT
     - 1
     - Bits 63:0 hold the last sequence retracted
     - 0x00FF
     - The first sequence retracted.
   * - 3
     - LOSS
     - 1
     - Bits 63:0 hold the last sequence lost
     - 0x00FF
     - The first sequence lost.
   * - 4
     - SESSION
     - 1
     - Bytes 0 to 9 hold the session in wire order
     - 0x03FF
     - The first sequence that the session will deliver.
   * - 5
     - END_OF_SESSION
     - 1
     - Bytes 0 to 9 hold the session in wire order
     - 0x03FF
     - One past the last message of the session.

A MESSAGE record of L bytes has tkeep 0xFFFF on every beat but the last. The last beat has the low (L mod 16) tkeep bits set, or all 16 when L is a multiple of 16. An aborted message has the length it was cut to. A sequence in ``tdata[63:0]`` is a binary value with bit 0 in ``tdata[0]``. Bytes whose tkeep bit is low carry no meaning.

The sideband is the packed ``out_user_t``. Its fields, from the most significant bit down, are these.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Meaning
   * - 139:76
     - ``seq``
     - Sequence, as in the record table.
   * - 75:12
     - ``ingress_time``
     - For a MESSAGE, ``time_i`` sampled on the first beat of the frame that carried the delivered copy (in build T, on the ``tcp_rx`` beat holding the first byte of its Data message). A stored message keeps its time exactly. For COMMIT and RETRACT, the time of their frame. For SESSION and END_OF_SESSION, the time of the datagram they come from. Zero for LOSS.
   * - 11:10
     - ``source``
     - 0 line A, 1 line B, 2 replay. For a MESSAGE, where the delivered copy came from. For COMMIT and RETRACT, the line of their frame. For SESSION and END_OF_SESSION, the line of their datagram. Zero for LOSS.
   * - 9:7
     - ``kind``
     - Record kind.
   * - 6
     - ``flags.speculative``
     - The message left while its frame was still open.
   * - 5
     - ``flags.aborted``
     - The message was cut short by the end of its datagram. When the frame ends after the message's first beat has left, aborted is set from the beat that closes the record, and that beat carries only the bytes that are there. Such a message is always speculative, and a RETRACT covering it always follows.
   * - 4
     - ``flags.replayed``
     - The message came from a replay server.
   * - 3
     - ``flags.stored``
     - The message was delivered from hold or from the spill ring.
   * - 2
     - ``commit``
     - Set on a COMMIT record and on a speculative message whose frame's commit rides on it. Zero elsewhere.
   * - 1:0
     - ``epoch``
     - Epoch of the session that the record belongs to.

The flags are zero on every record other than MESSAGE. The epoch is 0 after reset and goes up by one, modulo 4, each time a session is adopted, so the first SESSION record after reset carries epoch 1. A JOIN alone does not move it, so a join that is left before its session is adopted leaves the epoch as it was.

A frame's commit either rides on its last speculative message, which then has ``commit`` set, or comes as a COMMIT record of its own right after that message. Both forms mean the same thing, and a reference model must accept either.

Ordering guarantees
-------------------

The output stream obeys these rules, which a checker can apply record by record. Call N the sequence the current epoch expects next.

1. After a join, the first record is a SESSION record, and N starts at its ``seq``.
2. A MESSAGE has ``seq`` equal to N, and N then goes up by one.
3. A LOSS covers N to its last sequence, and N then goes past it. A LOSS covers only sequences that the block stored nowhere, so every message the block accepted is delivered once or dropped as a copy of a delivered one. The exceptions are messages dropped for a full spill ring and those discarded by a leave or a reset.
4. A speculative MESSAGE opens a run of its frame or continues the open run. Until the run is resolved, the output carries nothing but further messages of that frame. The run ends with exactly one resolution, which is either a commit (a COMMIT record covering exactly the run, or ``commit`` set on the run's last message) or a RETRACT covering exactly the run.
5. After a RETRACT the output continues from its first sequence, so N goes back to it. A RETRACT never appears without a run before it, and a failed frame that released nothing to the output leaves no record.
6. END_OF_SESSION has ``seq`` equal to N. Nothing follows it until the SESSION record of a new join.
7. At a session change, every record of the old epoch comes before the SESSION record of the new epoch, and every record after it belongs to the new epoch.

RETRACT, LOSS and SESSION are the recovery records. Between two of them the sequences of the committed stream are strictly consecutive. A sequence that has been committed, or sent without speculation, is never sent again in its epoch.

Of the latency and throughput figures, the block promises the four in Performance targets, under the conditions given there, and no others. Besides them, each line is taken at one 64-bit beat per cycle and never stalled, the replay receiver of build U never stalls, and the output can carry one beat per cycle.

Predicting the output
~~~~~~~~~~~~~~~~~~~~~

A reference model takes the stimulus (both lines, replay responses, commands and register writes) and predicts the output. These parts of the output follow exactly from the stimulus and the rules of this page:

* which sequences each epoch delivers and reports lost, in order, and the bytes of every message,
* the committed stream, which is the MESSAGE records left after every retracted run is removed,
* the source of each copy that wins by its arrival stamp, and every field of SESSION, END_OF_SESSION and LOSS.

These parts depend on timing that a transaction-level model does not carry, so the model checks them against the rules instead of predicting them:

* which messages of a frame that passes leave speculative, whether its commit rides or comes alone, and whether a message comes from hold or spill (``flags.stored``),
* whether a copy that arrives close to the moment its range is declared lost is delivered or reported lost,
* the cycle of each request and, where tokens or hold cells limit it, its count (each request must obey the bucket, outstanding and window rules),
* where the output stops after a leave.

Operation
---------

Joining a session
~~~~~~~~~~~~~~~~~

Configure the line filters, the local and server addresses and the spill rings while the block is IDLE, then set the pacing and timers and join. A restart during pre-open looks like this, with servers A and B set up as servers 0 and 1.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Step
     - Register writes
   * - join session=any from=1 servers=A,B
     - JOIN_CTRL with SESSION_ANY = 1 and SERVERS = 0x3, JOIN_FIRST = 1, then CMD with JOIN = 1
   * - pace rate=6/us burst=512 outstanding=8
     - TICK_CYCLES = 600, PACE_RATE = 6, PACE_BURST = 512, PACE_OUTSTANDING = 8
   * - gapwait 2us
     - GAP_WAIT = 1200
   * - status
     - Read STATUS, NEXT, HEAD, SPILLED, REQUESTS, RETRIES and LIVE_SINCE

A join takes the session (a value, or any when SESSION_ANY is set), the first sequence you want and the server set. The block leaves IDLE for WAIT_LIVE, sets REQUESTS and RETRIES to zero and records JOIN_TIME. It then waits for the first datagram or heartbeat, on either line, that passes every check including FCS, UDP checksum and framing, and that carries the join's session when one was given. A datagram is never used for this before its frame has ended, and its messages wait in the line buffer until then. Datagrams of another session are dropped and counted. An end-of-session datagram does not start a session.

From that datagram the block learns the session and the live head. The head is one past the datagram's last message, or a heartbeat's sequence. The block adopts the session, sends a SESSION record whose ``seq`` is the first sequence F, raises SESSION, and enters CATCHUP. If F is below the head, the backlog from F to one below the head is listed as one gap that may be requested at once. If F is at or above the head, there is no backlog, the head is moved up to F, and line messages below F are dropped as copies.

From the adoption on, the merge keeps live messages in hold while hold takes them and spills those that hold refuses. Once it spills, it spills every live message until the low-water rule stops it. Replay at N goes straight to the output, replay above N and inside the hold window (N to N + 1,023) goes to hold, and replay at or above the live head is dropped, since the lines deliver those messages. Replay beyond the hold window is dropped too, and its gap stays listed. The output delivers replay in order, then drains the spill. When the spill holds fewer than SPILL_LOW_WATER messages, the merge stops spilling at the next frame boundary and keeps new live messages on chip while the last spilled ones drain. A line message is spilled only if its sequence is above the last one written to the spill ring. Otherwise it goes to hold if the window and the cells that live messages may use allow it, and a copy of a sequence that hold already contains is dropped. A line message at or below the last spilled sequence that hold cannot take is dropped, and its sequence is listed again as a gap, which waits GAP_WAIT like any other. This is usually a fill, but it can also be a first copy that waited in its line buffer while the other line's fills of the gap above it reached the merge first and were spilled. No counter counts the drop, and its frame does not count under DROP_BUFFER_FULL even when none of its messages is delivered from it.

The block switches to cut-through when N equals the head, no gap is listed and nothing is stored, at the start of a live message whose sequence is N. That message is the first one cut through, and the switch may fall inside a frame. The switch is made only while the merge holds, never straight from spilling, and a retract takes the merge from cut-through back to holding. STATE becomes LIVE, LIVE_SINCE takes ``time_i`` and LIVE is raised. In build T the block has also connected and logged in during this time.

A loss on both lines later in the day uses the same machinery. The block leaves cut-through, STATE reads CATCHUP, and it switches back in the same exact way.

Arbitration
~~~~~~~~~~~

Each line's messages receive an arrival stamp, which is the cycle their first 16 bytes (or the whole message, if shorter) are complete. Both lines have the same pipeline, so the stamp is a fixed delay after the line beat that completes those bytes. A message that waits in its decoder behind earlier messages is stamped as if it had left with that line beat. The decoder counts its wait up to 15 cycles, and a longer wait makes the stamp later by the cycles beyond 15. Copies are classified in stamp order, and line A goes first on equal stamps, then line B, then replay. A message is classified against the head and the gap table:

* NEW, when its sequence is the head. It is claimed and the head moves past it.
* AHEAD, when its sequence is above the head. It is claimed, the head moves past it, and the range from the old head to one below it is listed as a gap at once, with the message's stamp as its first sighting.
* FILL, when its sequence lies in a listed gap inside the sequence window. It is claimed and the gap shrinks or splits.
* PENDING, when its sequence is claimed by a frame that is still open. It waits, and is dropped once that frame commits or is classified again once it fails.
* DUPLICATE, when its sequence is below the head and neither listed nor claimed by an open frame, or lies beyond the sequence window. It is dropped and counted, in one cycle. A buffered frame whose sequences are all committed is skipped whole.

The first copy of each sequence therefore wins, and two copies in one cycle give one claim and one PENDING, never a DUPLICATE before the claim commits.

A frame that claims first holds the other line's later copies of its range until it resolves, so when both lines carry a datagram, the line whose copy of its first message came first delivers the whole datagram, line A on equal stamps. The later messages of a datagram are therefore ordered by the stamp of its first message, also when they reach classification after their frame has resolved. A copy waits while an earlier copy of the other line waits anywhere in that line's buffer, for example behind a held message or for room to leave, unless its sequence lies below the sequence of that copy. It does not wait either when that copy belongs to the newest datagram the other line has taken and the datagram's last sequence lies below the copy's own sequence and at or below the last sequence that the copy's own line has delivered or dropped. The other line's copies of a datagram already delivered therefore hold a live message back only while that line has taken a later datagram behind them, until they have left its buffer, for example when those copies waited for the frame that delivered their datagram to resolve. A message of a frame whose speculative run is on the output does not wait for the other line, also after the frame has resolved, because the other line can send nothing before that run's COMMIT or RETRACT.

A decoder is behind its line from the cycle it sends the first beat of any message two or more cycles after that message's line beat, until it sends nothing for a cycle. The message need not be the first of its datagram. A decoder that is late on a run of short messages can already hold the first message of its next datagram, whose stamp is earlier than the cycle it will leave, so the decoder counts as behind before that message leaves. While it is behind, a copy of the other line also waits when its stamp is later than the earliest stamp a message still in that decoder can carry (or equal to it, for a copy on line B), unless its sequence lies below that of the last message the decoder started. That earliest stamp is the stamp of the last message started, or 15 cycles before the current cycle if that is later. A first message can therefore wait up to 15 cycles for the other line's decoder while that decoder works off a run whose datagrams all started on time.

Each line shows the other the order of its oldest entry still to be classified, from a register, and the lines compare two orders by the distance of their low 18 bits, whose sign gives the order. The compare is exact while the two orders lie less than 2\ :sup:`17` (131,072) cycles apart. An entry waits behind a held AHEAD message of its line for at most SKEW_WINDOW cycles (at most 65,535) from that message's stamp, and once it goes on, the 1,024 beats of the line buffer leave within 2,048 cycles even when the other line takes every other output cycle. A later message of a datagram carries the order of its first message, which is at most one datagram's length (about 600 cycles) older. The oldest waiting order of each line is therefore less than 70,000 cycles old, provided the merge takes the live stream, and gfh_arb checks the bound with an assertion on every order compare whose result it uses.

An AHEAD message is held, with the rest of its line behind it, until one of these happens: the other line fills the gap below it, SKEW_WINDOW cycles pass from its stamp, its line buffer holds 768 or more of its 1,024 beats or of its 1,024 message entries, or 28 or more of its 32 frame slots, the other line is down, or the other line has delivered a sequence beyond the gap. While it waits, the other line's copies that fill the gap pass it, so a loss on one line never leaves cut-through. When it goes on with the gap still open, the merge leaves cut-through and the gap waits for its request. Because copies are classified in stamp order, the held message is forwarded before any message of the other line above it is classified.

A line is up from the cycle a datagram or heartbeat on it passes every check, whatever its session, and it goes down after LINE_DOWN_TIMEOUT cycles without one. Both lines are down after reset. When a line goes down, LINE_A_DOWN or LINE_B_DOWN is raised and the line drops out of every wait, so messages no longer wait for it in the skew window, gaps become requestable at once, and a new session is not held for it.

A heartbeat or end of session takes effect only once its frame has passed every check, every datagram ahead of it on its line has been classified, and no frame of the other line is open. With nothing waiting ahead of it, that is within six cycles of its tlast. Behind a held AHEAD message it waits with the rest of its line, so a copy on the other line can take effect first. When its sequence is above the head, the gap below is listed with that cycle as its first sighting and the head moves up to it.

Speculation and failed frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line frame's messages are released before the frame has ended, and each one leaves with ``flags.speculative`` set while its frame is open. The frame resolves within six cycles of its tlast, before the next frame of its line claims anything. A frame that fails after it has sent a message resolves once its messages have left the arbiter and its line holds no entry of it, so that its RETRACT follows the failure within a few cycles. When one of its messages is leaving hold as a speculative record at that point, the RETRACT follows the last beat of that record. While a frame is open, every copy of a sequence at or above its lowest claim, from the other line or from replay, waits at the head of its stream until the frame resolves. Copies below that point are classified as usual, so the other line can still fill a gap beneath the open frame. A message of the other line whose own frame has not resolved waits too, even below that point, so at most one frame is open at a time. Replay messages are never speculative.

The merge enforces the output rule itself. Once a speculative message is on the output, hold, the spill ring, replay and the other line all wait until that frame's COMMIT or RETRACT has been sent, and only the frame's own messages may follow it there.

A frame that fails leaves no trace beyond its counters and the RETRACT of what it had sent. Every gap listing and head advance is tagged with the frame that caused it. When the frame fails:

* the head returns to the value it had when the frame made its first claim, or to one past the highest sequence that another source claimed while the frame was open, whichever is higher,
* every gap listed at or above the new head is removed,
* every sequence the frame claimed as a FILL is listed again,
* messages of the frame that reached the output are voided by one RETRACT, and the output continues from the first retracted sequence,
* messages of the frame in hold or in the spill writer are discarded.

The waiting copies are then classified as usual and refill the range without a request. A sequence is listed as a gap again only where a frame that did not fail has claimed something above it. Otherwise the head stays below it, and the next message beyond it lists it. A gap listed while a frame is open, at or above the point to which the frame's failure would return the head, is neither requested nor declared lost before the frame has resolved, so a frame that fails never causes a request. A gap listed by a heartbeat just before the frame opened lies below that point and stays listed.

Gaps and requests
~~~~~~~~~~~~~~~~~

A gap may be requested GAP_WAIT cycles after its first sighting, or at once when both lines are past it, when the other line is down, for the backlog of a join and after a DRAM error. Only the part of a gap inside the request window, N to N + 1,023, is requested, and a gap beyond the window is requested when the window reaches it. Gaps are requested lowest sequence first.

A range that is listed where it touches or overlaps a listed gap joins that gap, as does one that a full gap table merges into its nearest entry. The joined gap keeps the first sighting of the gap it joins, the earlier one where it joins two, and it may be requested at once when either part was listed to be requested at once. A gap that may be requested therefore stays so through every merge, however often ranges are listed next to it.

The token bucket holds up to PACE_BURST tokens, starts empty at reset and gains PACE_RATE tokens every TICK_CYCLES cycles. A request takes the lowest unrequested part of the lowest requestable gap, and its count is the smallest of that part, PACE_BURST and the tokens held. It is sent when that count is at least one and fewer than PACE_OUTSTANDING requests are in flight, and the count is also kept to what hold can store whatever the order in which the answer's datagrams arrive. The block sizes every message it has to store by the largest message seen lately, which is the larger of the largest message that the line and replay decoders started in the current window of 32,768 cycles and the largest of the last window that saw a message (one 64-byte cell before the first message). Hold then has room for its free cells divided by the cells of that message, and a request is sent only for as many messages as that room holds beyond the messages still owed to the requests in flight. A request whose first sequence is N may ask for one message more, since its first message goes straight to the output while the others can arrive ahead of it. A request also asks only for sequences that hold could store together with every sequence between N and them, so its last sequence lies no more than 1,024 cells divided by the cells of that message above N (a part that would start beyond that waits until N has moved). The room follows the free cells with a delay. It is taken from the free cells as hold reported them up to 30 cycles before the request is decided, not counting the cycles in which the request waits for the replay port. When hold takes cells in that time, a request can ask for more messages than hold then has room for, by at most the cells taken divided by the cells of that message and rounded up, and hold refuses the excess as given below. The count is debited from the bucket when the request is sent. An offered gap can wait behind the gap offered before it, and a line can fill it meanwhile, so a part that has waited more than 16 cycles since its offer is checked against the gap table first, and only what the table still lists is requested.

A request is in flight from the cycle it is decided, before its first byte leaves the replay port, until it retires or its deadline passes. Each request in flight has a deadline REQUEST_TIMEOUT cycles after it was sent, and every fill inside its range pushes the deadline to REQUEST_TIMEOUT cycles after the fill. A server answers its requests in order, so a fill also pushes, in the same way, the deadline of every request in flight that was sent to the same server after the request whose range holds the fill. This holds whether or not a store takes the filling message, because a deadline measures the server and not the block's own refusals. A replay copy that a full gap table drops as a split (see Full gap table) has also been sent by its server, so it pushes the deadlines as a fill does, and the rules below on the timeouts of refused messages count it as a message that a store refused. It does not show that hold has no cell, so it never stops a deadline. A line copy dropped as a split changes no request. A request whose own answer is lost is not pushed by the answers to later requests, so it still times out on time. Every answer reaches the block on one replay port, so the answer to the request whose range covers N can wait behind answers from other servers. A fill inside any request sent before it therefore pushes that request's deadline too, whatever its server. The deadline stops running while the block itself refuses or back-pressures replay. This happens while the output is stalled, while a checked replay datagram waits to enter the block (in build T also while ``tcp_rx_tready_o`` is low), and while hold has no cell for a replay message, which it then refuses. Hold has no cell from the cycle a store refuses a message until hold next frees a cell, and this stops the deadlines only while a request in flight covers N. Without such a request hold may never free a cell, so the deadlines run, and the requests above N time out and give up their entries. Such time never counts as an attempt, and neither does the timeout of a request from whose range a store refused a message while the request did not cover N, because its server has answered it. A refusal inside the request that covers N marks it only once N reaches the refused sequence, which shows that the server has sent what lies below it. That request then times out once its deadline has run REQUEST_TIMEOUT cycles since it was sent, however often fills have pushed it, and the timeout counts no attempt. A sequence that no server has holds N below every refused sequence, so it is still given up. The deadline of the request whose range covers N is the exception. It stops only while the output is stalled, never because hold is full or a store has refused a message. A request retires when the gap table lists nothing in its range.

When a deadline passes, the request waits BACKOFF × 2\ :sup:`k-1` cycles after its k-th timeout on its server, saturating at 2\ :sup:`32` - 1. It then re-sends one request for each part of its range that is still listed, so a retry asks for exactly the unfilled range. Each part takes its own table entry and its own tokens, so PACE_OUTSTANDING is never exceeded. Every sequence has at most one owner among the table entries: the request in flight, the retry work, the next level or the range being declared lost that holds it. A part stops below a range that another entry owns, and a part that starts inside another entry's request in flight waits until that request ends. A fresh part that starts inside another entry's retry work, next level or lost range moves past it, since that entry asks for what is still listed there. A range is therefore never declared lost while another entry still asks for part of it. A next level joins its entry's retry work only where the two touch, so a joined range never takes in the sequences between them, which another entry may own. Two gap entries that touch are two parts. Entries touch only where a range was listed right above an entry that had already been requested, since the new range then keeps an entry of its own.

The gap at N always gets a request of its own, even while hold has no cell and every table entry holds work that cells block. Retry work whose range holds N is sent before all other retry work, whatever its age. So is a next level that holds N once its backoff has passed. Its entry sends none of its retry work above N from the timeout that leaves the level, so the level is sent from the entry's own slot, with its own attempts, as soon as its backoff has passed. While such work is ready and waits for a slot, and no request in flight covers N, a part above N is sent only if it leaves one of the PACE_OUTSTANDING slots free, so the part at N takes the next slot that frees. When N has not moved for GAP_WAIT + 1,024 cycles and no request in flight covers it, the block looks for the entry that holds N in its retry work, in a next level still in its backoff or in a range being declared lost, and leaves N to that entry if one does. A next level over N whose backoff has passed, and whose entry still has a request in flight, is moved into a free entry and sent at once. With no free entry it waits for its entry's request to end. Otherwise the block takes the listed part that starts at N from the gap table and sends it from a free entry, or from the slot of an entry with no request in flight. Once that part is found, no other part is sent before it, so it takes the next slot that frees. Such a request owns no range. Its timeout ends it and counts no attempt, and the part at N is asked for again after the same wait rather than after BACKOFF.

Replay never waits for a hold cell. A replay message at N goes straight to the output and needs no cell. A replay message above N that hold has no cell for is dropped as it arrives, counted under REPLAY_REFUSALS and listed again as a refused fill, and one beyond the hold window is dropped, counted under REPLAY_DROPS and listed again in the same way. In build U the answer at N therefore never waits behind answers that the block cannot store. In build T the answers come in order on one connection, so the answer at N follows every answer that the server owes to earlier requests, also those that hold refuses. The session client closes the TCP window for its own parser and release buffer, never for hold cells.

A fill that a store refuses is dropped, and its sequence is listed again some cycles after the refusal, not in the cycle of the refusal. Refusals of consecutive sequences are gathered into one range first, and the range waits for the gap table to be free of other work. Until the sequence is listed again, a copy of it is dropped as a DUPLICATE and the output waits at it. A request whose range held the sequence may retire in that time, since the gap table then lists nothing in its range, and the sequence is requested again as a new gap once it has waited GAP_WAIT. When the sequence is listed next to a gap, it joins that gap and is requested with it.

After ATTEMPTS timeouts on one server, the parts fail over at once, with no backoff, to the next server in index order, wrapping around, among the servers that are enabled and in the join set and that this range has not yet used up. FAILOVER is raised, and new requests go to that server from then on. When a range has used up every usable server, it is declared lost.

Each part of a range counts its own timeouts. A part that times out while its entry holds a next level with a different count is placed in a free entry as a next level of its own. With no free entry it joins the level, and the level keeps the lower count, which is the one with fewer servers used up or, with as many, fewer timeouts on its server. In a full table a part can therefore be asked of a server more than ATTEMPTS times, but it never fails over or is declared lost before it has timed out ATTEMPTS times on each server it has used up.

The part at N keeps its own count even in a full table, because a server that never answers would otherwise hold N for good. When a request whose range covers N times out, the block keeps that range with the request's count, and the next request that starts at N from retry work or a next level takes that count and ends where that range ends. The part at N therefore fails over after ATTEMPTS timeouts on its server and is declared lost once it has used up every usable server, whatever count the level that it joined keeps.

When a range is declared lost, its sequences stay listed and are never requested again, and the output steps through them in order once it reaches the range. It delivers every sequence that hold or the spill ring contains, waits for every message that a line buffer holds claimed, wherever it waits in that buffer, and sends one LOSS record for each run of sequences stored nowhere. LOSS is raised for each record. A copy that arrives after the declaration is dropped. A sequence is never both delivered and covered by a LOSS, because the output steps over a listed sequence only in a cycle in which nothing claims it.

Special cases
-------------

Session change
~~~~~~~~~~~~~~

With SESSION_ANY set, a datagram or heartbeat that passed every check, and whose session is neither the current one nor one adopted since the join, starts a session change. It waits, with the frames behind it on its line, until every line that is up has delivered a frame of the new session that passed every check, or until SKEW_WINDOW cycles have passed since it passed its checks. This lets a lagging line finish the old session. Then the new session is adopted, with the next epoch, and the block acts as for a join from sequence 1 with the same server set. The head of the new session is learned from that datagram, its backlog is listed as one gap that may be requested at once, and its live messages are spilled.

The two sessions keep their own N and head while the old one drains, and STATUS.DRAINING is set meanwhile. For the old session, requests in flight are cancelled and not re-sent, late responses and datagrams of it are dropped and counted, and every sequence from its N to one below its head is stepped through as for a declared loss. Stored messages are delivered, and each run stored nowhere becomes one LOSS record. The SESSION record of the new epoch follows, then the new session's records. The old session's N never trims or windows the new session's gaps. Build T logs out, closes, and connects and logs in again with the new session.

Hold belongs to the old session until its drain has ended. Meanwhile every live message of the new session is spilled, and no gap of the new session is requested. A copy of the new session that would need hold (a replay response, or a line message at or below the last one spilled) is dropped, and its sequence stays listed. The backlog of the new session is requested once its SESSION record has been sent.

A further new session that appears while an old session is still draining is not adopted until the drain has ended. Its datagrams are dropped and counted (OTHER_SESSION) meanwhile, and it is adopted from the first of its datagrams that passes every check after the drain. With SESSION_ANY clear there is no session change, and datagrams of other sessions are always dropped and counted.

Session names cannot be ordered, so the block keeps the sessions adopted since the join in a table. It holds the three sessions adopted before the current one, which together with the current one are as many as the four epochs that ``tuser.epoch`` can tell apart. At the fourth session change of a join the oldest entry is forgotten, and a late datagram of that session then starts a session change like any new one. A join empties the table.

End of session
~~~~~~~~~~~~~~

An end-of-session datagram that passed every check fixes the end E of the session at its sequence, or at the head if that is higher. When its sequence is above the head, the gap below is listed as for a heartbeat. Recovery goes on, and line or replay messages at or above E are dropped. When N reaches E, so that every sequence below it has been delivered or reported lost, the block sends END_OF_SESSION with ``seq`` E and raises END_OF_SESSION. Its time and line are those of the end-of-session datagram that fixed E, which is the first one to take effect (see Arbitration). A repeat that takes effect later changes neither E nor the time and line. Build T logs out and closes. STATUS.LEAVING is set from then until the output has sent every record and hold has been discarded. The block then returns to IDLE and raises IDLE, and you join again for the next session.

Leaving
~~~~~~~

A LEAVE sets STATUS.LEAVING. The block stops taking line datagrams and replay, cancels every request (build T logs out and closes), and discards hold, the spill ring and the gap table. The spill ring is emptied by reading back what it holds without delivering it, so LEAVING can stay set for the time the DRAM takes to return the backlog, and no LOSS, SPILL_LOSS or DRAM_ERROR comes from what is discarded. The output ends at a record boundary. A record partly sent is completed, and a speculative run already on the output gets its resolution, but nothing else follows. The output up to the leave is thus a prefix of what it would have been without it. STATE keeps the value it had at the LEAVE, and LEAVING reads 1 from the first access after the LEAVE write is answered. When the output is empty, the DRAM has answered every transaction and hold has been discarded, STATE becomes IDLE, LEAVING clears and IDLE is raised. Hold is discarded by a walk over its 1,024-sequence window at one sequence a cycle, which starts once the output no longer reads from hold. LEAVING therefore stays set for about 1,030 cycles even when nothing is in flight. With hold empty it clears within 1,040 cycles of the output and the DRAM going idle. Each message still in hold adds about six cycles to the walk, and long messages add two cycles for each further 64-byte cell.

Spill ring full
~~~~~~~~~~~~~~~

When a live message must be spilled and the message ring or the index ring has no room for it, the message is dropped. This is the only way a live message can be lost. The first drop while IRQ_STATUS.SPILL_LOSS is clear captures the message's sequence in SPILL_LOSS_SEQ and sets SPILL_LOSS, which is the unrecoverable event. A dropped sequence is recorded as lost and never requested, and a copy of it from the other line is dropped. When the output reaches it, one LOSS record covers the run of lost sequences starting at it, limited to sequences stored nowhere. Live messages are spilled again as soon as the ring has room.

A run of drops ends at the first message the ring stores again. It covers only sequences that were sent to the ring, so once N has passed every sequence sent there, the run covers nothing at or above N. A sequence that then reaches N without a copy is a gap like any other and is requested, even though the ring has not stored a message since the run began. If the ring goes on dropping from the next message sent to it, the run continues from that message. A run belongs to its session, so the first message of a new epoch that the ring drops starts a run of its own, with its own LOSS record, even if the ring has stored nothing since the last run began. Runs of a session that changes are dropped when its drain ends, because the drain has stepped through their sequences, and they never cover sequences of the new session.

The spill ring takes live messages only as fast as the DRAM accepts its writes. The spill writer buffers 4 KiB on chip. Once that buffer is full, the merge holds back the live stream until the DRAM takes more, and the live copies wait in the line buffers. The lines are never stalled, so a message that arrives while its line buffer lacks room for a whole message is lost. That is the case with 896 or more of the buffer's 1,024 beats in use or more than 1,016 of its 1,024 message entries, and a whole datagram is lost when all 32 frame slots are taken. The frame of a lost message then fails, as in Speculation and failed frames, so none of its messages is delivered from it, and what it released is retracted. A frame that passed every check of its receiver and lost its datagram or a message this way counts under DATAGRAMS and DROP_BUFFER_FULL of its line (see Counters). A message of it that was classified before the frame ended counts under DUPLICATES as in any frame that fails, and the rest count under no counter. The other line's copies are classified as usual and win even when they came later, and a sequence whose copies are both lost is a gap like any other. The first copy of each message therefore wins only while the DRAM keeps up. Plan the DRAM so that, over any stretch of a catch-up, it takes the live feed's message bytes plus 4 bytes for each message with less than about 20 KiB left behind, which the spill buffer and one line buffer hold between them. A write channel that is ready on a quarter of the cycles, for example, takes 4 bytes a cycle and falls behind a feed of 5 bytes a cycle by 20 KiB in about 20,000 cycles.

DRAM errors
~~~~~~~~~~~

A DRAM response other than OKAY raises DRAM_ERROR. After a write error, the block that the write belongs to is never published. After a read error on either ring, nothing read in that burst reaches the output, because a message is sent only once every read that carries part of it has returned OKAY. Either way, the messages of the affected block that have not been delivered are discarded, and their sequences are listed as one gap that may be requested at once. The output waits at N until replay fills the gap.

Sequence window
~~~~~~~~~~~~~~~

A copy is looked up in the gap table only inside the sequence window. The window is made of aligned blocks of 4,096 sequences. It covers the block that held N two cycles before the copy is classified and the block above it, so it contains every sequence from that N to N + 4,096 and ends below N + 8,192. The request window and the hold window lie inside it, so every replay response to a request is looked up, and so is every line copy while the head is less than 4,096 above N.

A copy outside the window is classified against N and the head alone:

* below N, it is a DUPLICATE, as inside the window,
* at or above the head, it is NEW or AHEAD on a line and dropped on replay, as inside the window,
* above the window and below the head, it is a DUPLICATE, whether or not its sequence is listed, and it is counted in DUPLICATES of its line or in REPLAY_DROPS,
* below the window and at or above N, which happens only after a RETRACT has taken N back across a block boundary, it waits at the head of its stream for one cycle, until the window has followed N.

A gap is listed whole whatever its size, so a join backlog, a gap that a heartbeat reveals and the gap of an AHEAD claim with a corrupted sequence may reach far beyond the window. Such a gap is trimmed, merged, undone by a failed frame, requested and declared lost exactly as a small one, and the part of it that the window reaches is filled by copies as usual. A sequence beyond the window that is dropped keeps its gap listed, and it is requested once the request window reaches it. During a catch-up in which the head is 4,096 or more above N, a message lost on one line only is therefore not taken from the other line but requested, as for a loss on both lines.

Full gap table
~~~~~~~~~~~~~~

An insert into a full gap table merges the new range with its nearest entry (GAP_MERGES). A merged entry may cover stored sequences, so a request may ask for messages that the block already holds, and their copies are then dropped. Inside a merged range a sequence can be stored twice, once in hold and once in the spill ring, and whichever store drains it second discards it as below N. A LOSS still covers only sequences stored nowhere.

A copy whose sequence lies inside an entry of a full table, at neither end, would split that entry. The copy is dropped instead, whether it comes from a line or from replay, and counted under GAP_SPLITS_REFUSED. Its sequence stays listed, so a later copy fills it once the table has room, or it is requested like any listed sequence. Neither a store nor the output therefore takes a copy whose sequence stays listed, apart from the merged ranges above. How a replay copy dropped in this way counts for the requests is given in Gaps and requests.

Concurrent events
-----------------

The table gives the outcome wherever two events meet on one sequence, store or register, or states that the order between them is free.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Events
     - Outcome
   * - Two copies of one sequence in the same cycle, or back to back in classification
     - One claim and one PENDING. The lower stamp wins, then line A, line B and replay in that order. The PENDING copy is dropped if the claiming frame commits and claims the sequence if it fails.
   * - A live copy and a replay copy of one sequence
     - The same rule, and whichever is claimed first is delivered. A replay copy of a sequence claimed by an open line frame waits for that frame. A replay copy at or above the head is dropped.
   * - A replay response that overlaps the live head
     - The part below the head fills listed gaps, and the rest is dropped and left to the lines.
   * - A frame fails while the other line's copies of its sequences wait
     - The RETRACT is sent, and then the waiting copies are classified in stamp order and refill the range from its first sequence without a request.
   * - A frame fails after the other line filled a gap below it
     - The fill stands. The head returns to one past that fill if this is above where the frame found the head, and gaps below the head stay listed.
   * - A frame fails for a range that the other line already delivered
     - Only sequences that the failed frame itself sent are retracted. Its copies of the other line's sequences were DUPLICATE or PENDING and are dropped. If it sent nothing, there is no RETRACT.
   * - A timeout and a response for the same range
     - A fill classified before the re-send is taken first, so the re-send asks only for what is still listed. A response after the re-send fills as usual, and the copies that follow are dropped. A response from a server that the range has left still fills.
   * - Replay answers above N that hold has no cell for arrive ahead of the answer at N
     - Each is dropped as it arrives, counted under REPLAY_REFUSALS and listed again. The replay stream does not wait for a cell, so the answer at N reaches the output right behind them.
   * - A request is sent as a fill of its range arrives
     - The order is free. The request goes out as decided, and its redundant copies are dropped.
   * - A copy arrives as its range is declared lost
     - A copy stored before the output reaches its sequence is delivered. A copy that arrives after the declaration is dropped. A model must accept either outcome for a copy that arrives in the same cycle.
   * - A response of a cancelled old-session request
     - Dropped by its session and counted (REPLAY_DROPS).
   * - A DRAM error on a block being drained
     - Messages already sent stand. The undelivered messages of the block are discarded and listed as one gap from the first undelivered sequence, which may be requested at once, and the output waits at N.
   * - The spill ring is full as the reader frees room
     - The drop is decided by the room at the start of the cycle. Room freed in a cycle can be used from the next.
   * - The line-down timeout ends in the cycle a datagram on that line passes
     - The line stays up.
   * - A session change while a frame of the old session is open
     - The adoption takes effect after that frame has resolved.
   * - JOIN while joined or leaving, or JOIN and LEAVE in one write
     - Refused, CMD_ERROR raised, no other effect.
   * - LEAVE during catch-up
     - As Leaving describes. Requests are cancelled, and the output ends at a record boundary with every speculative run resolved.
   * - LEAVE and an end of session at the same time
     - The order is free and both end in IDLE. END_OF_SESSION is sent only if it was complete before the leave.
   * - A write to a pacing register during catch-up
     - A new rate counts from the next tick. A lower burst caps the bucket at the next tick and limits requests from the next decision on. A new outstanding limit applies to the next request, and requests already in flight above it complete.
   * - A write to a timer register while timers run
     - A timer takes its length when it starts, so the change applies to timers started after the write.
   * - A W1C write and a hardware set of the same bit in one cycle
     - The bit stays set.
   * - A counter read and an increment in one cycle
     - The read returns the old value, and the increment is kept.
   * - A read and a write of one register taken in the same cycle
     - The read returns the value before the write.
   * - A status update between the low and high reads of a 64-bit value
     - The high read returns the value latched by the low read, so the update shows only at the next low read.
   * - A write to an IRQ_ENABLE bit while its status bit is set
     - ``irq_o`` follows from the next cycle.

Registers
---------

The register file is an AXI4-Lite slave with a 12-bit byte address and 32-bit data. Every register is 32 bits wide at a 4-byte-aligned offset, and address bits 1:0 are ignored. An access to an offset that is not listed below is answered with SLVERR, and such a read returns zero. Reserved bits read as zero and ignore writes. A write honours ``csr_wstrb_i``, so a byte whose strobe is low keeps its value (in a W1C or WO register that byte has no effect). A write to a read-only register is ignored and answered with OKAY. A read of a write-only register returns zero.

A write is performed in the cycle after the one in which the register port takes both its address and its data. The access types are these.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Access
     - Meaning
   * - RW
     - Read and write at any time. A new value is used from the next cycle on.
   * - RW idle
     - Read and write, but a write is performed only while STATUS.STATE is IDLE and STATUS.LEAVING is 0. Otherwise the write is dropped and answered with SLVERR.
   * - RO
     - Read only.
   * - W1C
     - Read, and write 1 to clear. A hardware set in the same cycle as the clear wins, so the bit stays set.
   * - WO
     - Write only. A write of 1 starts an action, and a read returns zero.

A 64-bit value takes two registers, the low half at the lower offset. For a read-only 64-bit value, a read of the low half latches the high half, and the next read of the high half returns the latched value, so the two reads give one consistent value. Every such value has its own latch. Read the low half first. The 80-bit session in SESSION_0 to SESSION_2 works the same way, with SESSION_0 latching the other two. Read-write 64-bit values are only used at a join or while the block is idle, so you write both halves before the command that uses them.

Times and timeouts are counted in ``clk_i`` cycles (1.667 ns at 600 MHz). Addresses are written as their 32-bit big-endian value, so IPv4 address 10.0.0.1 is 0x0A000001. A MAC address sits in a LO and HI pair with its first byte on the wire in HI bits 15:8 and its last byte in LO bits 7:0. A session sits in three registers with its first byte (byte 0) in bits 15:8 of the highest register and its last byte (byte 9) in bits 7:0 of the lowest.

Identification and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - 31:0
     - ID
     - RO
     - see text
     - 0x47464855 ("GFHU") in build U, 0x47464854 ("GFHT") in build T.
   * - 0x004
     - VERSION
     - 31:16
     - MAJOR
     - RO
     - 1
     - Interface version. It changes when a register or record changes incompatibly.
   * -
     -
     - 15:0
     - MINOR
     - RO
     - 0
     - Compatible revision.
   * - 0x010
     - CMD
     - 0
     - JOIN
     - WO
     - 0
     - Join with JOIN_CTRL, JOIN_SESSION and JOIN_FIRST (see Joining a session).
   * -
     -
     - 1
     - LEAVE
     - WO
     - 0
     - Leave the session and return to IDLE (see Leaving).
   * - 0x014
     - JOIN_CTRL
     - 0
     - SESSION_ANY
     - RW
     - 0
     - 1 joins whatever session the lines carry. 0 joins the session in JOIN_SESSION.
   * -
     -
     - 11:8
     - SERVERS
     - RW
     - 0x0
     - Server set of the join, bit n for server n. Only servers that are also enabled in SERVER_n_CTRL are used.
   * - 0x018
     - JOIN_SESSION_0
     - 31:0
     - SESSION
     - RW
     - 0
     - Session bytes 6 to 9 (session bits 31:0).
   * - 0x01C
     - JOIN_SESSION_1
     - 31:0
     - SESSION
     - RW
     - 0
     - Session bytes 2 to 5 (session bits 63:32).
   * - 0x020
     - JOIN_SESSION_2
     - 15:0
     - SESSION
     - RW
     - 0
     - Session bytes 0 and 1 (session bits 79:64).
   * - 0x028
     - JOIN_FIRST_LO
     - 31:0
     - FIRST
     - RW
     - 1
     - First sequence wanted, bits 31:0. A value of 0 acts as 1.
   * - 0x02C
     - JOIN_FIRST_HI
     - 31:0
     - FIRST
     - RW
     - 0
     - First sequence wanted, bits 63:32.

A write of CMD with both bits set, a JOIN while STATUS.STATE is not IDLE or STATUS.LEAVING is 1, and a JOIN whose server set holds no enabled server or whose data or index ring size is zero are refused. A refused command has no effect, sets IRQ_STATUS.CMD_ERROR and is answered with OKAY. A LEAVE while the block is IDLE and not leaving is ignored.

Status
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x040
     - STATUS
     - 1:0
     - STATE
     - RO
     - 0
     - 0 IDLE, 1 WAIT_LIVE (joined, no session learned yet), 2 CATCHUP (session learned, not cutting through), 3 LIVE (cutting through). An accepted JOIN reads WAIT_LIVE from the first access after its write is answered.
   * -
     -
     - 3:2
     - MODE
     - RO
     - 0
     - Merge mode: 0 CUT_THROUGH, 1 HOLDING, 2 SPILLING.
   * -
     -
     - 4
     - LINE_A_UP
     - RO
     - 0
     - Line A is up.
   * -
     -
     - 5
     - LINE_B_UP
     - RO
     - 0
     - Line B is up.
   * -
     -
     - 7:6
     - EPOCH
     - RO
     - 0
     - Epoch of the current session, as in ``tuser.epoch``.
   * -
     -
     - 8
     - LEAVING
     - RO
     - 0
     - A leave or an end of session is being carried out.
   * -
     -
     - 9
     - DRAINING
     - RO
     - 0
     - The previous session is still being drained after a session change.
   * -
     -
     - 13:12
     - SERVER
     - RO
     - 0
     - Current server, to which new requests go. In build U it is the lowest usable server of the join and moves at each failover, while a retry goes to the server of its own range. In build T it is the server of the connection.
   * -
     -
     - 17:16
     - TCP_STATE
     - RO
     - 0
     - Build T only: ``tcp_state_i`` as sampled. Reads 0 in build U.
   * - 0x048
     - NEXT_LO
     - 31:0
     - NEXT
     - RO
     - 0
     - ``next``, the sequence the output carries next, bits 31:0.
   * - 0x04C
     - NEXT_HI
     - 31:0
     - NEXT
     - RO
     - 0
     - ``next``, bits 63:32.
   * - 0x050
     - HEAD_LO
     - 31:0
     - HEAD
     - RO
     - 0
     - Live head, one past the highest sequence claimed from the lines, bits 31:0.
   * - 0x054
     - HEAD_HI
     - 31:0
     - HEAD
     - RO
     - 0
     - Live head, bits 63:32.
   * - 0x058
     - SPILLED
     - 31:0
     - SPILLED
     - RO
     - 0
     - Messages now stored in the spill ring.
   * - 0x05C
     - REQUESTS
     - 31:0
     - REQUESTS
     - RO
     - 0
     - Requests sent since the last join, retries included. It is cleared by each accepted JOIN and wraps at 2\ :sup:`32`.
   * - 0x060
     - RETRIES
     - 31:0
     - RETRIES
     - RO
     - 0
     - Requests sent since the last join after a timeout or a failover that ask again for part of an earlier request's range. It is cleared and wraps as REQUESTS does.
   * - 0x064
     - RECOVERY
     - 5:0
     - GAPS
     - RO
     - 0
     - Gap table entries in use, 0 to 32.
   * -
     -
     - 11:8
     - IN_FLIGHT
     - RO
     - 0
     - Requests in flight, 0 to 8, as Gaps and requests defines them. A request that has timed out and waits for its retry is not in flight.
   * -
     -
     - 31:16
     - TOKENS
     - RO
     - 0
     - Whole tokens in the bucket, never more than PACE_BURST.
   * - 0x068
     - SESSION_0
     - 31:0
     - SESSION
     - RO
     - 0
     - Current session, bytes 6 to 9. Reading it latches SESSION_1 and SESSION_2.
   * - 0x06C
     - SESSION_1
     - 31:0
     - SESSION
     - RO
     - 0
     - Current session, bytes 2 to 5.
   * - 0x070
     - SESSION_2
     - 15:0
     - SESSION
     - RO
     - 0
     - Current session, bytes 0 and 1.
   * - 0x078
     - LIVE_SINCE_LO
     - 31:0
     - TIME
     - RO
     - 0
     - ``time_i`` in the cycle the block last entered LIVE, bits 31:0 (the cut-through-since time).
   * - 0x07C
     - LIVE_SINCE_HI
     - 31:0
     - TIME
     - RO
     - 0
     - Bits 63:32.
   * - 0x080
     - JOIN_TIME_LO
     - 31:0
     - TIME
     - RO
     - 0
     - ``time_i`` in the cycle in which the write of the last accepted JOIN is performed, bits 31:0.
   * - 0x084
     - JOIN_TIME_HI
     - 31:0
     - TIME
     - RO
     - 0
     - Bits 63:32.
   * - 0x088
     - SPILL_LOSS_SEQ_LO
     - 31:0
     - SEQ
     - RO
     - 0
     - First sequence dropped for a full spill ring, bits 31:0. It is captured when a drop sets IRQ_STATUS.SPILL_LOSS while the bit is clear or is being cleared in the same cycle.
   * - 0x08C
     - SPILL_LOSS_SEQ_HI
     - 31:0
     - SEQ
     - RO
     - 0
     - Bits 63:32.
   * - 0x090
     - LOSS_SEQ_LO
     - 31:0
     - SEQ
     - RO
     - 0
     - First sequence of the LOSS record that set IRQ_STATUS.LOSS, bits 31:0. It is captured under the same rule as SPILL_LOSS_SEQ.
   * - 0x094
     - LOSS_SEQ_HI
     - 31:0
     - SEQ
     - RO
     - 0
     - Bits 63:32.
   * - 0x098
     - LINE_SKEW
     - 15:0
     - CYCLES
     - RO
     - 0
     - Line skew of the last message seen on both lines: its arrival on the later line less its arrival on the earlier line, saturating at 65,535.
   * -
     -
     - 16
     - LATE_B
     - RO
     - 0
     - 1 when line B was the later line of that message, 0 when line A was. On equal arrival, line B counts as the later line.
   * -
     -
     - 31
     - VALID
     - RO
     - 0
     - A skew has been measured since reset.

NEXT and HEAD belong to the current epoch. While an old session drains they keep describing the new one.

The skew is measured on one sequence at a time, from the arrival stamps (see Arbitration) of its two copies as they leave the decoders. While no measurement is open, a message is sampled when the other line's decoder has passed on no message since reset, or when the message's sequence lies above that of the last message it passed on, by the distance of their low 32 bits. The measurement ends when the other line's decoder passes on the same sequence, whatever the classification then makes of that copy, or is abandoned after 65,535 cycles without it. Two copies of one sequence that leave the decoders in the same cycle are measured at once.

Interrupts
~~~~~~~~~~

``irq_o`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE, from the cycle after the bits meet. The status bits are set by hardware whether or not they are enabled.

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x0A0
     - IRQ_STATUS
     - 0
     - LINE_A_DOWN
     - W1C
     - 0
     - Line A went from up to down.
   * -
     -
     - 1
     - LINE_B_DOWN
     - W1C
     - 0
     - Line B went from up to down.
   * -
     -
     - 2
     - LIVE
     - W1C
     - 0
     - The block entered LIVE.
   * -
     -
     - 3
     - SESSION
     - W1C
     - 0
     - A session was adopted (at a join or a session change).
   * -
     -
     - 4
     - END_OF_SESSION
     - W1C
     - 0
     - An END_OF_SESSION record was sent.
   * -
     -
     - 5
     - LOSS
     - W1C
     - 0
     - A LOSS record was sent. LOSS_SEQ holds its first sequence.
   * -
     -
     - 6
     - SPILL_LOSS
     - W1C
     - 0
     - A live message was dropped because the spill ring was full. This is the unrecoverable event.
   * -
     -
     - 7
     - DRAM_ERROR
     - W1C
     - 0
     - A DRAM response other than OKAY arrived.
   * -
     -
     - 8
     - FAILOVER
     - W1C
     - 0
     - A range moved to another server. In build T only a move of the connection raises it.
   * -
     -
     - 9
     - CMD_ERROR
     - W1C
     - 0
     - A command was refused.
   * -
     -
     - 10
     - IDLE
     - W1C
     - 0
     - STATE went to IDLE after a leave or an end of session.
   * -
     -
     - 11
     - REPLAY_DOWN
     - W1C
     - 0
     - Build T only: no usable server accepted a connection and a login.
   * -
     -
     - 12
     - LINE_A_UP
     - W1C
     - 0
     - Line A went from down to up, which includes the first valid datagram after reset.
   * -
     -
     - 13
     - LINE_B_UP
     - W1C
     - 0
     - Line B went from down to up.
   * - 0x0A4
     - IRQ_ENABLE
     - 13:0
     - ENABLE
     - RW
     - 0
     - One enable per IRQ_STATUS bit.

Line filters and replay addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x100
     - LINE_A_GROUP
     - 31:0
     - GROUP
     - RW idle
     - 0
     - IPv4 destination (multicast group) of line A.
   * - 0x104
     - LINE_A_PORT
     - 15:0
     - PORT
     - RW idle
     - 0
     - UDP destination port of line A.
   * - 0x108
     - LINE_B_GROUP
     - 31:0
     - GROUP
     - RW idle
     - 0
     - IPv4 destination of line B.
   * - 0x10C
     - LINE_B_PORT
     - 15:0
     - PORT
     - RW idle
     - 0
     - UDP destination port of line B.
   * - 0x110
     - VLAN
     - 11:0
     - VLAN_ID
     - RW idle
     - 0
     - VLAN both lines must carry when VLAN_CHECK is 1.
   * -
     -
     - 16
     - VLAN_CHECK
     - RW idle
     - 0
     - 1 drops line frames without an 802.1Q tag or with another VLAN. 0 accepts frames with or without a tag, with any VLAN.
   * - 0x120
     - LOCAL_MAC_LO
     - 31:0
     - MAC
     - RW idle
     - 0
     - Source MAC of request datagrams, bytes 2 to 5 (build U).
   * - 0x124
     - LOCAL_MAC_HI
     - 15:0
     - MAC
     - RW idle
     - 0
     - Bytes 0 and 1.
   * - 0x128
     - LOCAL_IP
     - 31:0
     - IP
     - RW idle
     - 0
     - Source IPv4 address of requests, and the destination that replay responses must carry (build U).
   * - 0x12C
     - LOCAL_PORT
     - 15:0
     - PORT
     - RW idle
     - 0
     - Source UDP port of requests, and the destination port of replay responses (build U).

Pacing and timers
~~~~~~~~~~~~~~~~~

These registers may be written at any time. The rules for a change in mid-recovery are in Concurrent events.

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x140
     - TICK_CYCLES
     - 15:0
     - CYCLES
     - RW
     - 600
     - Cycles per token tick (600 is 1 us). 0 stops the ticks.
   * - 0x144
     - PACE_RATE
     - 15:0
     - RATE
     - RW
     - 6
     - Tokens added per tick. A token allows one requested message.
   * - 0x148
     - PACE_BURST
     - 15:0
     - BURST
     - RW
     - 512
     - Bucket capacity and largest request count. 0 stops new requests.
   * - 0x14C
     - PACE_OUTSTANDING
     - 3:0
     - OUTSTANDING
     - RW
     - 8
     - Requests in flight at most. Values above 8 act as 8, and 0 stops new requests.
   * - 0x160
     - GAP_WAIT
     - 31:0
     - CYCLES
     - RW
     - 1200
     - Wait from a gap's first sighting before it may be requested.
   * - 0x164
     - SKEW_WINDOW
     - 15:0
     - CYCLES
     - RW
     - 1200
     - Longest wait of a message beyond a gap for the other line to fill the gap, and of a new session for the other line.
   * - 0x168
     - LINE_DOWN_TIMEOUT
     - 31:0
     - CYCLES
     - RW
     - 600000
     - A line with no valid datagram for this long is down. 0 disables the detection, so lines are never down.
   * - 0x16C
     - REQUEST_TIMEOUT
     - 31:0
     - CYCLES
     - RW
     - 60000
     - Time allowed to a request without a fill in its range.
   * - 0x170
     - BACKOFF
     - 31:0
     - CYCLES
     - RW
     - 6000
     - Wait after the first timeout on a server, doubled after each further timeout there.
   * - 0x174
     - ATTEMPTS
     - 3:0
     - ATTEMPTS
     - RW
     - 3
     - Attempts per server before failover. 0 acts as 1.

Spill rings
~~~~~~~~~~~

Ring bases and sizes are 4 KiB aligned, so bits 11:0 of their low registers read as zero and ignore writes. The two rings must not overlap.

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0x180
     - DATA_RING_BASE_LO
     - 31:12
     - BASE
     - RW idle
     - 0
     - DRAM byte address of the message ring, bits 31:12.
   * - 0x184
     - DATA_RING_BASE_HI
     - 7:0
     - BASE
     - RW idle
     - 0
     - Bits 39:32.
   * - 0x188
     - DATA_RING_SIZE_LO
     - 31:12
     - SIZE
     - RW idle
     - 0
     - Size of the message ring in bytes, bits 31:12. A join is refused while the size is 0.
   * - 0x18C
     - DATA_RING_SIZE_HI
     - 7:0
     - SIZE
     - RW idle
     - 0
     - Bits 39:32.
   * - 0x190
     - INDEX_RING_BASE_LO
     - 31:12
     - BASE
     - RW idle
     - 0
     - DRAM byte address of the index ring, bits 31:12.
   * - 0x194
     - INDEX_RING_BASE_HI
     - 7:0
     - BASE
     - RW idle
     - 0
     - Bits 39:32.
   * - 0x198
     - INDEX_RING_SIZE_LO
     - 31:12
     - SIZE
     - RW idle
     - 0
     - Size of the index ring in bytes, bits 31:12. A join is refused while the size is 0.
   * - 0x19C
     - INDEX_RING_SIZE_HI
     - 7:0
     - SIZE
     - RW idle
     - 0
     - Bits 39:32.
   * - 0x1A0
     - SPILL_LOW_WATER
     - 15:0
     - MESSAGES
     - RW
     - 256
     - The merge stops spilling once fewer than this many messages are in the spill ring.

Size the rings for the largest backlog you expect. Each message takes its length plus a 4-byte prefix in the message ring, and each block of at most 64 messages takes a 32-byte entry in the index ring. A block starts on a 16-byte boundary, so up to 15 bytes after its last record stay unused. A block closes at a sequence break, at 64 messages, when the time offset overflows, when the merge stops spilling, and when the spill input has been quiet for 64 cycles while the reader has nothing left to read.

The message ring counts as full before its last byte is used. Besides the unused bytes at the end of each block, a record is counted from the moment the block accepts it, in whole 16-byte words plus one, and 128 bytes are kept free for records on their way to DRAM. A message is dropped when its record does not fit in what is left.

Servers
~~~~~~~

Server n (0 to 3) has five registers at 0x200 + 0x20 × n. Build T uses only the enable, IP address and port.

.. list-table::
   :header-rows: 1
   :widths: 8 17 7 15 9 12 32

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - +0x00
     - SERVER_n_CTRL
     - 0
     - ENABLE
     - RW idle
     - 0
     - The server may be used.
   * - +0x04
     - SERVER_n_MAC_LO
     - 31:0
     - MAC
     - RW idle
     - 0
     - Destination MAC of requests to this server (next hop), bytes 2 to 5.
   * - +0x08
     - SERVER_n_MAC_HI
     - 15:0
     - MAC
     - RW idle
     - 0
     - Bytes 0 and 1.
   * - +0x0C
     - SERVER_n_IP
     - 31:0
     - IP
     - RW idle
     - 0
     - Server IPv4 address. In build U replay responses must come from it.
   * - +0x10
     - SERVER_n_PORT
     - 15:0
     - PORT
     - RW idle
     - 0
     - Server UDP port (build U) or TCP port (build T).

Counters
~~~~~~~~

Each counter is a 32-bit read-only event count that is zero after reset, is never cleared otherwise and wraps at 2\ :sup:`32`. A read in the same cycle as an increment returns the value before the increment, and the increment is kept. Take differences between two reads to measure a period. A record on the output is counted, and sets its IRQ_STATUS bit, within three cycles of the cycle in which its last beat is taken.

Each receiver has a block of counters, line A at 0x400, line B at 0x440 and the replay receiver at 0x480. A frame that is dropped or fails is counted once, under the first cause in the order of the table. The causes from OTHER_SESSION on apply only to a frame that passed every check of its receiver, which also counts under DATAGRAMS. In build T the replay block counts as its frames the Data messages that it receives whole from the TCP stream, and its header, checksum and filter counters stay zero. A Data message that a close cuts short, whichever end closed the connection, counts in no counter.

Replayed messages enter the block through the release buffer of 256 beats of 16 bytes. A replay datagram (in build T, a Data message) that has passed every check but that the release buffer cannot take is dropped whole. This happens in build U when the buffer lacks room as the datagram arrives, since the replay receiver never stalls, and in either build when its messages need more than 256 beats. Such a datagram counts under DATAGRAMS, each of its messages counts once under REPLAY_REFUSALS, and none of them counts under DUPLICATES or REPLAY_DROPS, because none was classified.

Every other message of a replay data datagram that passed every check is delivered, or counted once under REPLAY_DROPS or once under REPLAY_REFUSALS. A message dropped because another copy of its sequence was accepted first also counts under replay DUPLICATES. A copy dropped because it would split an entry of a full gap table counts under GAP_SPLITS_REFUSED and, from replay, under REPLAY_DROPS. It never counts under DUPLICATES, even when an earlier copy of its sequence was accepted, which happens inside a merged range because the merge lists accepted sequences again (see Full gap table).

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Offset
     - Counter
     - Counts
   * - +0x00
     - FRAMES
     - Frames received, whether kept, dropped or failed.
   * - +0x04
     - DROP_RUNT
     - Frames that ended before the end of the UDP header.
   * - +0x08
     - DROP_PROTOCOL
     - Frames that are not IPv4 over UDP in Ethernet II with at most one 802.1Q tag.
   * - +0x0C
     - DROP_VLAN
     - Frames dropped by the VLAN check.
   * - +0x10
     - DROP_HEADER_CHECKSUM
     - Frames with a bad IPv4 header checksum.
   * - +0x14
     - DROP_FRAGMENT
     - IPv4 fragments.
   * - +0x18
     - DROP_LENGTH
     - Frames whose IPv4 or UDP length fields are inconsistent or too large.
   * - +0x1C
     - DROP_ADDRESS
     - Frames with the wrong destination address or port (in the replay receiver also the wrong source).
   * - +0x20
     - FAIL_FCS
     - Frames with the frame-error bit set on tlast.
   * - +0x24
     - FAIL_CHECKSUM
     - Frames with a bad UDP checksum.
   * - +0x28
     - FAIL_FRAMING
     - Frames that failed the datagram framing checks. A line frame that ends before its UDP length counts under FAIL_FRAMING, and a replay frame under DROP_LENGTH.
   * - +0x2C
     - DATAGRAMS
     - Datagrams that passed every check.
   * - +0x30
     - HEARTBEATS
     - Heartbeat datagrams that passed every check.
   * - +0x34
     - DUPLICATES
     - Messages dropped because another copy of their sequence was accepted first, whether that copy has left or still waits in a store. Every message of a frame that is skipped whole is counted, and so is a replay copy of a delivered sequence that the merge drops. A copy that waits for an open frame is counted only if that frame commits. A copy of a sequence for which no copy has been accepted is never counted here. A replay copy at or above the live head is therefore counted only under REPLAY_DROPS, and a late copy of a sequence that was declared lost and stored nowhere is not a duplicate either.
   * - +0x38
     - OTHER_SESSION
     - Datagrams dropped because they carried a session other than the current one.
   * - +0x3C
     - DROP_BUFFER_FULL
     - Frames that failed or were dropped because their line buffer had no room for their datagram or one of its messages, as Spill ring full gives it. The buffer fills when the spill or the output holds the live stream back for longer than the buffer covers. Always zero in the replay block.

The recovery counters sit at 0x500.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Offset
     - Counter
     - Counts
   * - 0x500
     - GAPS_OPENED
     - Ranges listed in the gap table.
   * - 0x504
     - GAP_MERGES
     - Inserts into a full gap table that merged with the nearest entry.
   * - 0x508
     - GAP_SPLITS_REFUSED
     - Copies dropped because they would have split an entry of a full gap table.
   * - 0x50C
     - REQUESTS
     - Requests sent.
   * - 0x510
     - RETRIES
     - Requests sent after a timeout or a failover that ask again for part of an earlier request's range.
   * - 0x514
     - TIMEOUTS
     - Request timeouts. A request counts when its deadline passes, and in build T each request in flight on a connection counts once when the connection fails. A request sent before the connection moved is not on the new connection and counts only when its own deadline passes or REPLAY_DOWN declares its range lost.
   * - 0x518
     - FAILOVERS
     - Moves of a range to another server. In build T, moves of the connection.
   * - 0x51C
     - LOSSES
     - LOSS records sent.
   * - 0x520
     - LOST_MESSAGES
     - Sequences covered by LOSS records. Each LOSS record adds its last sequence less its first plus one, modulo 2\ :sup:`32`.
   * - 0x524
     - SPILL_DROPS
     - Live messages dropped because the spill ring was full.
   * - 0x528
     - RETRACTS
     - RETRACT records sent.
   * - 0x52C
     - FRAMES_FAILED
     - Line frames that failed at frame end after releasing at least one message.
   * - 0x530
     - REPLAY_DROPS
     - Replay messages dropped (at or above the live head, outside the hold window, already delivered or stored, declared lost, or of an old session).
   * - 0x534
     - REPLAY_REFUSALS
     - Replay messages refused because hold had no cell for them, or because the release buffer could not take their datagram. A replay copy that arrives after a store refused an earlier copy of its sequence, and before that sequence is listed again, is dropped and counted here too, since no copy of it has been accepted. A copy of a sequence that hold already contains is a duplicate and is not counted here, even when a full gap table still lists that sequence.
   * - 0x538
     - DRAM_ERRORS
     - DRAM responses other than OKAY. Each write response and each read data beat is one response.
   * - 0x53C
     - SESSION_CHANGES
     - Sessions adopted after the first one of a join.

Reset and configuration rules
-----------------------------

Reset returns every register to the value in its table. The registers marked RW idle, which are the line filters, the VLAN, the local addresses, the servers and the rings, change only while STATE is IDLE and LEAVING is 0, so you leave before you change them. A write to one of them at another time is dropped and answered with SLVERR. The pacing and timer registers, SPILL_LOW_WATER and IRQ_ENABLE may be written at any time, with the effects that Concurrent events gives. The join registers may also be written at any time. The block copies them at each accepted JOIN, so a later write has no effect until the next join.

Performance targets
-------------------

The block meets these four targets under the conditions given. ``make test`` measures each of them at the top level and fails when a figure is above its bound.

.. list-table::
   :header-rows: 1
   :widths: 13 37 50

   * - Target
     - Requirement
     - Conditions and measurement
   * - Live latency
     - Every message reaches the output within 10 cycles of the ingress beat holding its last byte.
     - No gap open, the output ready and the block in LIVE, for messages of 8 to 512 bytes on either line. The figure runs from the cycle the line beat holding the message's last byte is taken to the cycle the output beat holding that byte is valid. A message cannot leave before its predecessor. Where the delivered copy of a message's predecessor is still arriving, the wait for it is not part of the figure.
   * - Gap request
     - After a message is lost on both lines, the first byte of the request leaves within the gap wait plus 16 cycles.
     - Counted from the line beat holding the first byte of the first message beyond the gap to the cycle the first beat of the request is taken by the replay port. It holds when the bucket holds a token, a request slot is free, the gap lies in the request window, the replay port is ready (build T logged in), and the frame of that message has committed before GAP_WAIT runs out, since a gap listed by an open frame is not requested.
   * - Catch-up
     - The block reaches cut-through within 1.1 × backlog / (pace - live) plus one round trip.
     - A late join with a 10,000-message backlog, live at 2 messages per microsecond, pace at 6 per microsecond (TICK_CYCLES 600, PACE_RATE 6, PACE_BURST 512, PACE_OUTSTANDING 8) and a 20 us server round trip. The bound is 2,770 us (1,662,000 cycles). The figure is counted at the ports, from the cycle in which the register port takes both the address and the data of the CMD write with JOIN set to the cycle in which the first message cut through after the switchover is valid on the output. That message is the first MESSAGE record after the join whose ``source`` is line A or line B and whose ``flags.stored`` is clear, because every line message before the switchover is delivered from hold or the spill ring. LIVE_SINCE less JOIN_TIME must agree with the figure within 32 cycles.
   * - Drain
     - At least 90% of output beats carry data while the spill drains 64-byte messages from DRAM at 120-cycle latency.
     - The output is ready throughout. The figure is the share of cycles with a valid output beat, from the first to the last message drained from the spill ring.

Timing between units
--------------------

The block is built from units that are synthesized and timed on their own. A signal between two units leaves a flop in the unit that drives it or enters a flop in the unit that takes it, except on the paths in the table below. On each such path the 1,667 ps period is split between the two units. Most of them run through logic in both units. A path that leaves or enters a register is listed as well when the unit on the other side needs more of the period than the 1,167 ps that the 500 ps of every other port (30 percent of the period) leaves it. Each share is counted from the clock edge as it reaches the registers of the unit, because every unit hangs off one balanced clock tree, and a unit run gives the port on each side of the path the other side's share as its external delay. For hold, every output of a unit changes no earlier than the 20 ps hold uncertainty of the clock after that edge, and every input of a unit may rely on that.

.. list-table::
   :header-rows: 1
   :widths: 22 26 24 14 14

   * - Path
     - Driving unit
     - Taking unit
     - Driver's share
     - Taker's share
   * - Learned session (``learn_valid``, ``learn``)
     - gfh_arb, from the oldest stored datagram of each line through the compares with its copy of the join session
     - gfh_rcv, into its state, the learned session and the cancel of its request engine
     - 1,100 ps
     - 567 ps
   * - Live message (``live_valid``, ``live``)
     - gfh_arb, from the head of its two-entry output queue
     - gfh_merge, into the start of the next message, the lane and the live ready
     - 350 ps
     - 1,317 ps
   * - Hold drain (``hold_drain_valid``, ``hold_drain``)
     - gfh_hold, from the head of the drain buffer
     - gfh_merge, into the start of the next message and the test for a missing sequence
     - 350 ps
     - 1,317 ps
   * - Live ready (``live_ready``)
     - gfh_merge, from the steering of the live message
     - gfh_arb, into the pop of its output queue
     - 1,167 ps
     - 500 ps
   * - Frame ready (``frame_ready``)
     - gfh_merge, from the take of a frame event
     - gfh_arb, into its frame event register
     - 1,167 ps
     - 500 ps
   * - Hold drain ready (``hold_drain_ready``)
     - gfh_merge, from the start of a message from hold
     - gfh_hold, into the pop of the drain buffer
     - 1,167 ps
     - 500 ps
   * - Step and load of N (``hold_step``, ``hold_load``)
     - gfh_merge, from the step of N
     - gfh_hold, into the sweep of the slot at N and the drain flush
     - 1,167 ps
     - 500 ps
   * - Hold write (``hold_live_valid``, ``hold_live_window`` and the same of ``hold_replay``)
     - gfh_merge, from the steering of its live and replay lanes and their positions
     - gfh_hold, into its write ports
     - 850 ps
     - 817 ps
   * - Hold refusal (``hold_live_refuse``, ``hold_live_stored`` and the same of ``hold_replay``)
     - gfh_hold, from the decisions it made a cycle ahead, picked by the moved flag of gfh_merge
     - gfh_merge, into the lane readies, the spill of a refused message and the merge mode
     - 700 ps
     - 967 ps
   * - Hold write ready (``hold_live_ready``, ``hold_replay_ready``)
     - gfh_hold, from the framing of the offered beat and the cell offer of its free lists
     - gfh_merge, into the lane readies and the pops of its lanes
     - 870 ps
     - 797 ps
   * - Head ahead (``hold_live_ahead``, ``hold_replay_ahead``)
     - gfh_merge, from the spare of each lane or the message entering it, the live message from its port and the replay message from the register ahead of the replay lane
     - gfh_hold, into the decisions for the next cycle
     - 700 ps
     - 967 ps
   * - Output position (``next``)
     - gfh_merge, from the register of next, with no logic behind it
     - gfh_seq, into the compare with next of the last cycle and the hold of its ports
     - 300 ps
     - 1,367 ps
   * - Classification result (``result``)
     - gfh_seq, from the decision of its ports, gated by the hold
     - gfh_arb, into the rewind and the claim of the reader that asked, and the claim tickets
     - 1,167 ps
     - 500 ps
   * - Offer mark (``mark_valid``, ``mark_index``)
     - gfh_seq_offer, from its ready entries through the pick of the lowest
     - gfh_seq, into the place and the loss of the marked entry in the edit of the gap table
     - 700 ps
     - 967 ps
   * - Offer edits (``mark_taken``, ``mark_range``, ``edit``, ``moved_down``, ``moved_up``, ``renewed``, ``joined``)
     - gfh_seq, from the decision of its ports and the edit of the gap table, picked by the hold
     - gfh_seq_offer, straight into registers
     - 1,450 ps
     - 217 ps

The learned session is kept combinational so that recovery starts in the cycle after the datagram it is learned from is judged. A registered learn moves every later step of the join by a cycle.

The live message and the hold drain are taken into the start of a message in the cycle they arrive, and the merge answers each with its ready in the same cycle. A register on the live message or its ready would add a cycle to the live latency, which is already at its bound of 10 cycles, and a register on the hold drain would add a cycle to each start from hold. The step and load of N reach hold in the cycle N moves, so hold drops the slot at N and restarts its drain before it offers the next message.

gfh_hold decides a cycle ahead whether it would take each head that a lane of gfh_merge can offer next. There are two such heads per lane: the one offered now, which stays if gfh_merge keeps it, and the one that moves in, which gfh_merge names a cycle ahead (``hold_live_ahead``, ``hold_replay_ahead``). A replay beat passes a register before it enters the replay lane, so the replay head is named from registers alone and the replay port reaches no output of gfh_merge in the same cycle. The decision uses the slot bits, the map writes and the free cells as they will stand in the next cycle. In the cycle of the write, gfh_hold picks one decision by the moved flag (``hold_live_moved``, ``hold_replay_moved``), which leaves a register of gfh_merge. gfh_merge then applies its own window, the clash of a replay write with a live write of the same slot, and the wait for the end of a retract. The refusal therefore waits on no part of the write, and the write valids and windows, which gfh_merge works out late from its lane positions, feed only the write ports of gfh_hold. The write readies come from the framing of the offered beats and the cells that hold offers in the cycle. gfh_merge spills or drops a live message that hold refuses in the cycle of the refusal, so a refusal adds no cycle to the live stream. gfh_merge compares the spill count with SPILL_LOW_WATER a cycle before it uses the result.

Next leaves a register of gfh_merge with no logic behind it, so the share of gfh_merge is the clock-to-output of that register and the route. gfh_seq compares next with its value of the last cycle to find whether next moved by more than one or past a message that claims it, and holds its ports if so. The hold gates the results, and gfh_arb takes each result in the cycle it is given, the cycle after its query, to rewind or claim the message that asked. The other units that take next keep 500 ps for it.

gfh_seq_offer sits beside gfh_seq in gfh_arb_seq, and the two are synthesized and timed as separate units. The gap table marks the entry that gfh_seq_offer asks for in the same cycle as any other edit, so the mark goes from gfh_seq_offer to gfh_seq and the edits that follow from it come back in the same cycle. The loop fits the period with the pick of gfh_seq_offer by 700 ps and the place of the marked entry and the edits in gfh_seq by 1,450 ps, because gfh_seq_offer takes the edits straight into registers. It follows its ready entries through them in the next cycle, ahead of the pick. A register on the mark would add a cycle to every offer.
