Erodium-NVMeTCP interface specification
=======================================

The engine offloads the data path of the NVMe/TCP transport binding for one
100 Gb/s port. It sits between a TCP offload engine, which delivers each
connection's payload in order but cut into segments interleaved across
connections, and the host side: host memory over AXI4 and the NVMe queue logic
over two streams. It serves ``CONNS`` connections (1,024) and ``CONTEXTS``
command contexts (4,096), in the initiator and the target role, set per
connection.

The engine covers the data-path subset of NVMe/TCP: CapsuleCmd, CapsuleResp,
H2CData, C2HData and R2T are parsed, checked and placed or built by the
engine. ICReq, ICResp, H2CTermReq, C2HTermReq and every other PDU type are
passed raw to firmware through the exception queue, and firmware sends them
raw. TLS is not supported. Field names and PDU layouts follow the NVMe/TCP
Transport Specification (section "PDU Formats"), and are not repeated here.

Clock and reset
---------------

There is one clock, ``i_clk`` (333 MHz), and one synchronous active-low
reset, ``i_rst_n``. All ports, the AXI4-Lite port included, are synchronous to
``i_clk``. The units take ``i_rst_n`` without a register, so the engine is
reset at each rising edge at which ``i_rst_n`` is low. A reset clears all
control state and every queue. RAM contents are not reset. Instead an init
sweep runs after reset and clears the per-connection tables and the context
table. It takes at most 4,160 cycles at any size. While reset is asserted,
the ready and valid signals of all ports are low, AXI4 and AXI4-Lite
included. Until the sweep ends, no stream port accepts a transfer (every ready
is low, every valid is low), no AXI request is issued, and AXI4-Lite accesses
to registers backed by RAM (the mode table and the per-connection counters)
are held. The other registers answer from the first cycle after reset.
``STATUS.INIT_DONE`` shows the end of the sweep. After reset every connection
is disabled and every context invalid. A reset ends every connection's life on
rxcr and txcr. Receive credit granted before it, and a grant offered when it
came, counts toward no later enable, so the TCP engine clears its receive
windows with the engine's reset. Send-window credit taken on txcr before it
is forgotten.

Parameters
----------

=================  ==========  ================================================
parameter          default     meaning
=================  ==========  ================================================
``CONNS``          1,024       connections; IDs ``0 .. CONNS-1``
``CONTEXTS``       4,096       command contexts
``RXBUF_BYTES``    262,144     receive buffer
``TXLAND_BYTES``   65,536      transmit landing buffer
=================  ==========  ================================================

Ports
-----

All streams use valid/ready handshakes in the AXI4-Stream style: a transfer
happens on a rising edge where both are high, and a source never withdraws or
changes a valid transfer.

==================  =====  ===========  =========================================================
port                dir    width        meaning
==================  =====  ===========  =========================================================
i_clk               in     1            clock
i_rst_n             in     1            synchronous reset, active low
i_rx_tvalid         in     1            receive stream from the TCP engine
o_rx_tready         out    1
i_rx_tdata          in     512          byte i in bits 8i+7..8i
i_rx_tkeep          in     64           contiguous from lane 0
i_rx_tlast          in     1            last beat of a segment
i_rx_tuser          in     11           ``rx_user_t``: bit 10 close, bits 9..0 connection
o_rxcr_valid        out    1            receive-credit grant
i_rxcr_ready        in     1
o_rxcr_data         out    30           ``credit_t``: bits 29..20 connection, 19..0 bytes
o_tx_tvalid         out    1            transmit stream to the TCP engine
i_tx_tready         in     1
o_tx_tdata          out    512
o_tx_tkeep          out    64
o_tx_tlast          out    1            last beat of a segment
o_tx_tuser          out    11           ``rx_user_t`` layout, close always 0
i_txcr_valid        in     1            send-window credit
o_txcr_ready        out    1
i_txcr_data         in     30           ``credit_t``
o_cap_tvalid        out    1            capsule stream to the NVMe queue logic
i_cap_tready        in     1
o_cap_tdata         out    512
o_cap_tkeep         out    64
o_cap_tlast         out    1
o_cap_tuser         out    42           ``cap_user_t``: record 1 in bits 41..21, record 0 in 20..0
i_wr_tvalid         in     1            work requests
o_wr_tready         out    1
i_wr_tdata          in     512
i_wr_tkeep          in     64
i_wr_tlast          in     1            last beat of a request
o_axi_*, i_axi_*    both   various      AXI4 manager, 64-bit address, 512-bit data, 6-bit ID
i_axil_*, o_axil_*  both   various      AXI4-Lite subordinate, 16-bit address, 32-bit data
o_irq               out    1            level interrupt
==================  =====  ===========  =========================================================

The AXI4 manager has the five channels with the signals AWID, AWADDR, AWLEN,
AWSIZE, AWBURST, WDATA, WSTRB, WLAST, BID, BRESP, ARID, ARADDR, ARLEN, ARSIZE,
ARBURST, RID, RDATA, RRESP and RLAST. AWSIZE and ARSIZE are always 6 and
AWBURST and ARBURST always INCR. Lock, cache, protection, QoS and user
signals are not driven and not present. The AXI4-Lite subordinate has AWADDR,
WDATA, WSTRB, BRESP, ARADDR, RDATA and RRESP with their handshakes.

Receive stream
--------------

A segment is one or more beats of one connection ending with ``tlast``.
``tkeep`` is all ones on every beat but the last, whose ones start at lane 0.
Segments of different connections may be interleaved only between segments.
The connection in ``tuser`` is the same on every beat of a segment, and the
close flag is read only on a segment's last beat. The close flag, on the last
beat of a connection's final segment or on a single beat with ``tkeep`` all
zero, says that nothing more will arrive for that connection until it has
been enabled again.

The TCP engine sends a connection's bytes only against credit granted on
rxcr. Each grant adds its byte count to the connection's window. The engine
grants G bytes when a connection is enabled and grants again as bytes leave
the receive buffer, including bytes it discards on a connection that is
enabled, not fenced and not closed. A connection never holds more than G + K
bytes of granted and unused credit and buffered records together. Credit
beyond G, up to K, is lent from the shared pool only as the connection frees
bytes, never with the enable. Once the close flag has reached the receive
buffer (CLOSED is set), the engine grants nothing more to that connection
until it is enabled again, and bytes that leave the buffer or are discarded
after it are retired without a grant. A grant decided before that may still
leave rxcr after the close was taken on rx, but once the close has reached the
buffer only the grant offered on rxcr at that moment can leave. The
connection's other queued grants are dropped. The offered grant belongs to the
life that the close ends, and its bytes return to the share or the pool when
the close reaches the buffer, as CLOSED is set. A commit that disables
the connection is refused while a grant of it waits on rxcr (REASON 9), so
every grant of a connection that leaves rxcr before the response to the commit
that disables it belongs to the closed life, none leaves while it is disabled,
and every later grant belongs to the next enable.
Bytes that arrive without credit are a protocol error of the TCP engine and are
not checked.

The grant of an enable is taken from the shared pool, which also holds the
credit lent beyond G to other connections. When the pool holds G, G is granted
on rxcr within 48 cycles of the write to MODE_CMD that commits the enable,
with rxcr ready. When it holds less, the enable grants what the pool holds, and
the rest is granted ahead of any new loan as lent bytes return, which happens
only as the borrowing connections receive and drain bytes. The pool always
holds G when the sum of G + K over the enabled connections, the new one
included, is at most ``RXBUF_BYTES - 128 * CONNS``. Firmware that needs G at
once keeps to that sum.

Once a connection is idle, both of its record lists are drained and the
grant of its enable has been given in full, its unused credit is at least G
and at most G + K. Bytes read from a record list
are freed when the read leaves their 64-byte cell of the buffer, or when the
list has been read to its end and no byte has followed.

Receive behaviour
-----------------

Bytes of an enabled connection are parsed as NVMe/TCP PDUs across segment
boundaries. Per PDU type and role:

===============  =========  ====================================================================
PDU              role       result
===============  =========  ====================================================================
CapsuleResp      initiator  CAP_CQE record on cap, after the command's data (see Ordering)
C2HData          initiator  data placed through the context named by CCCID; with SUCCESS, a CAP_C2H_DONE
R2T              initiator  CAP_R2T record on cap
CapsuleCmd       target     CAP_SQE record on cap with its in-capsule data
H2CData          target     data placed through the context named by TTAG; CAP_H2C_DONE once the R2T's data is all placed
raw types        both       exception queue entry (ICReq, ICResp, H2CTermReq, C2HTermReq, unknown types)
others           both       connection faulted (ERR_HDR_TYPE)
===============  =========  ====================================================================

Every received byte is accounted for exactly once: as a header, digest or pad
byte that is dropped, as a byte of a record on cap or in the exception queue,
or as a byte placed in host memory at the address its context implies.

Header checks, data digest and placement errors are in "Errors and faults".
Data PDUs of one context must arrive in order: DATAO must equal the context's
next expected offset (its first offset plus the DATAL of the PDUs before).
Data of a PDU whose data digest turns out wrong is placed, and so is later data
of a failed command. The command's completion then carries ``CS_FAILED``.
A PDU cut short by the close flag produces nothing beyond its bytes that
reached the receive buffer before the close. Those are still placed or passed
on, so a CAP_SQE cut after its first fragment ends without a last fragment.
Raw types get only the layout check of the common header (HLEN, PDO, PLEN and
the digest flags must describe a possible layout); their digests are not
checked.

In the initiator role the queue logic must choose CIDs whose low 12 bits are
unique among the open commands of all connections, because the context table
is indexed by CID[11:0] with CID[15:12] as the generation. A CapsuleResp closes
its context only when the context is valid, owned by the arriving connection
and of the CID's generation. Otherwise the CQE passes unheld and the context is
untouched.
The PDU data alignment of a connection (``rx_pda``) follows CPDA and HPDA: data
starts at a multiple of (code + 1) x 4 bytes. Codes 0, 1, 3, 7, 15 and 31 are
supported, and other codes are refused when the mode is written. A data PDU's
PDO must be HLEN plus the header digest length, rounded up to that multiple.

Transmit behaviour
------------------

Every accepted work request becomes one or more PDUs in its connection's
transmit byte stream, in request order. The stream is cut into segments on tx
with the receive stream's framing (one connection a segment, ``tkeep`` whole
on every beat but the last, close always 0). PDUs of one connection never
interleave, and several PDUs may share a segment. Bytes outside ``tkeep`` are
zero, so no stale data leaves on tx. Segment boundaries are
otherwise free: a segment may end anywhere in a PDU, its header and digests
included.

=================  ====================================================================================
request            PDUs
=================  ====================================================================================
WR_CAPSULE_CMD     one CapsuleCmd with the SQE of beat 1; without CTX and with ``data_len`` above 0, the
                   ``data_len`` bytes at ``pay_addr`` follow as in-capsule data
WR_CAPSULE_RESP    one CapsuleResp with the CQE of beat 1
WR_R2T             one R2T with CCCID, TTAG, R2TO (``data_off``) and R2TL (``data_len``)
WR_H2C_DATA        H2CData PDUs of at most the connection's maximum H2C data size each, covering
                   ``data_len`` bytes at ``pay_addr`` from DATAO ``data_off``
WR_C2H_DATA        one C2HData PDU of ``data_len`` bytes at ``pay_addr`` with DATAO ``data_off``
WR_RAW             the ``raw_len`` bytes of beats 1 and 2, sent as they are
=================  ====================================================================================

Built PDUs follow the connection's modes. A PDU whose first byte left tx
before a mode write's response takes the old value, and a PDU of a request
accepted on wr after that response takes the new one. For any other PDU the
outcome is free, but each PDU is wholly one or the other. HDGSTF is set on every built PDU when the header digest mode is
on, and the digest follows the header. DDGSTF is set on a PDU with data when
the data digest mode is on, and the digest follows the data. A PDU with data
has PDO equal to HLEN plus the header digest length, rounded up to the
connection's transmit alignment (``tx_pda``), with zero pad bytes. A PDU
without data has PDO 0. PLEN covers the whole PDU. Reserved header bytes are
zero. Only the last PDU of a data request carries LAST_PDU (when the request
has LAST) and SUCCESS (C2HData, when the request has SUCCESS). A data request
with ``data_len`` 0 is not supported. A raw request gets no digests and no
check.

Send window. Each credit on txcr adds its byte count to its connection's
window, and each byte sent takes one from it. The engine never sends a byte
beyond the window or a segment longer than the connection's MSS. A segment is
cut at the MSS in force when the scheduler chose its job, so jobs chosen
before an MSS commit's response may still leave at the old MSS. A
connection's window is zero when it is enabled, and credit for a connection
that is not enabled is taken and dropped. A connection without window does not
hold up the others. Connections with bytes to send and window share tx by
deficit round-robin with the connection's weight times the base quantum
(``QUANTUM``).

Payload reads. Payload is read over AXI4 in bursts of whole 64-byte beats
from 64-byte aligned addresses, at most 4 KiB and never across a 4 KiB
boundary. A read may cover bytes just before and after the payload within its
first and last 64-byte blocks. Read IDs 4 to 63 carry payload and IDs 0 to 3
extent lists, each ID with one read outstanding, so read data of different
reads may return interleaved. Payload is read after the request was accepted
and before its PDU is sent. The queue logic must keep it unchanged until the
request's own CAP_WR_DONE, or a CAP_WR_DONE of a later request of that
connection, because PDUs leave in request order. CAP_RETRY and CAP_FLUSHED
release no payload.

A request with NOTIFY produces a CAP_WR_DONE after the last byte of its last
PDU has been accepted on tx. The CAP_WR_DONE notices of one connection keep
request order. A CAP_RETRY or CAP_FLUSHED is returned at once, so it can come
before the CAP_WR_DONE of an earlier request of its connection, and it may
leave cap before its request's last beat is taken on wr.

Capsule stream
--------------

Every record on cap has a descriptor in ``tuser`` (``cap_rec_t``: valid,
connection, type, status, first, last). Short records (at most 32 bytes) are
one-beat packets with ``tlast`` set, and two of them may share a beat: record 0
in bytes 0..31, record 1 in bytes 32..63. ``tkeep`` marks the bytes of each.
A long record (CAP_SQE) is sent as one or more fragments, each fragment a
packet whose last beat may be partial, with record 0 valid on every beat.
``first`` is set on the record's first fragment, ``last`` and the final status on its last
fragment, and both stay the same on every beat of a fragment. A fragment is
at most 5 beats long, so another record waits at most 4 cycles for the cap
port behind a fragment it did not join. Fragments of different connections
may interleave. Fragments of one connection keep their order.

===============  =====  ==================================================================
type             bytes  content
===============  =====  ==================================================================
CAP_SQE          64+    bytes 0..63 the SQE, then the in-capsule data
CAP_CQE          16     the CQE
CAP_R2T          16     bytes 8..23 of the R2T PDU (CCCID, TTAG, R2TO, R2TL, reserved)
CAP_C2H_DONE     2      CCCID
CAP_H2C_DONE     8      TTAG (0..1), CCCID (2..3), bytes placed (4..7)
CAP_WR_DONE      11     cookie (0..7), connection (8..9), opcode (10)
CAP_RETRY        11     same as CAP_WR_DONE
CAP_FLUSHED      11     same as CAP_WR_DONE
===============  =====  ==================================================================

Status bits: ``CS_FAILED`` (bit 0) on a completion (CAP_CQE, CAP_C2H_DONE,
CAP_H2C_DONE) whose command failed in the engine (data digest error, data
outside the context, or a write error), and ``CS_DIGEST_ERR`` (bit 1) on a
CAP_SQE whose in-capsule data digest was wrong (also logged as ERR_DDGST
with the CID). The engine never rewrites a CQE; the queue logic must treat
``CS_FAILED`` as an error completion.

In the target role, data outside an R2T's context ends that transfer at once:
the PDU's data is dropped, and once the context's earlier writes have their
responses a CAP_H2C_DONE with ``CS_FAILED`` is sent and the context closes.
Later H2CData naming it then finds no valid context. In the initiator role the
context is marked failed and stays open until its CapsuleResp.

Work requests
-------------

A work request is a packet of one to three beats on wr. The first beat is
``wr_hdr_t`` (little-endian fields from byte 0):

=======  =============  ===============================================================
bytes    field          use
=======  =============  ===============================================================
0        op             WR_CAPSULE_CMD 1, WR_CAPSULE_RESP 2, WR_H2C_DATA 3, WR_C2H_DATA 4, WR_R2T 5, WR_RAW 6
1        flags          bit 0 NOTIFY, 1 RESTART, 2 SUCCESS, 3 CTX, 4 LAST
2        raw_len        WR_RAW: header bytes in beats 1..2 (8..128)
4..5     conn           connection
8..15    cookie         returned in notices
16..23   pay_addr       host address of the payload (data or in-capsule data)
24..25   cccid          command identifier
26..27   ttag           transfer tag
28..31   data_off       DATAO, or R2TO for WR_R2T
32..35   data_len       DATAL, R2TL, in-capsule data length, or context length with CTX
37       inline_cnt     inline extents in the last beat, 0..4
38..39   list_cnt       extents in the host-memory list
40..47   list_addr      host address of the extent list
=======  =============  ===============================================================

Further beats: WR_CAPSULE_CMD has the 64-byte SQE in beat 1 and, with CTX,
the inline extents in beat 2. WR_CAPSULE_RESP has the CQE in bytes 0..15 of
beat 1. WR_R2T has the inline extents in beat 1 (two beats always).
WR_RAW has its header bytes in beats 1 and 2. WR_H2C_DATA and WR_C2H_DATA are
one beat. ``tkeep`` on wr is ignored, and every beat is whole. An extent is 16
bytes: address (0..7), length (8..11) and four reserved bytes. Extent lists
in host memory use the same format and are read 64 bytes at a time.

The extent list holds ``list_cnt`` extents at ``list_addr``, which must be
64-byte aligned, and is used after the inline extents. The context index is
the tag's low bits, as many as ``CONTEXTS`` needs, and the generation is
tag[15:12]. At reduced sizes the bits in between must be zero. A request
returned at intake, as CAP_RETRY or as CAP_FLUSHED of a connection that is
disabled or fenced when its last beat is taken, has no effect and sets up no
context. A request that a fence flushes after it was accepted may have set up
its context, and data placed through that context before the fence stays
placed. The pool holds 512 requests. A request holds
its entry from its acceptance until the header of its last PDU has been built,
which is before that PDU's last byte leaves tx.

A WR_CAPSULE_CMD with CTX sets up the receive context named by CCCID (the
command reads data, which arrives in C2HData) with ``data_len`` bytes to place
from offset 0. A WR_R2T sets up the context named by TTAG with R2TL bytes
from offset R2TO. The context is written before the PDU is built, so a data
PDU that answers it always finds it. The queue logic reuses a tag only after
its completion has left cap, or after its connection's fence-complete. A setup
of a context that is still open is not supported, because the old command's
extent fetches and writes could still land in it.

Intake never stalls wr on one connection. A request over its connection's
pool cap, or one that finds the pool full, is returned at once as CAP_RETRY,
and so is every later request of that connection until one arrives with
RESTART set. The last 128 free entries of the pool are kept for connections
that hold fewer than 4 requests in it, so a request of a connection holding 4
or more that finds 128 or fewer free entries is returned as well. The queue
logic resends the returned requests in order, the first with RESTART. A request of a connection that is disabled or fenced is
returned as CAP_FLUSHED.

Host memory
-----------

Writes place data. Every burst is INCR, at most 4 KiB, never crosses a 4 KiB
boundary, and ends at a 64-byte host address boundary, with three exceptions: a
burst may end inside a 64-byte block at the end of a PDU's data, at the end of
an extent, and at the connection's last granted byte when all of its granted
credit has arrived. Place judges that from the receive buffer's state when it
plans the burst, at least 9 cycles before the burst's AW, so credit granted
after that may still be arriving. The next burst of that data then starts
inside the same block. Strobes mark the bytes written. Writes of one connection
carry one AXI ID while it has writes outstanding, and different connections
never share an ID. At most 32 writes are outstanding, and at most ``WR_CAP`` of
one connection, a write counting from when place plans it until its response. A
new ``WR_CAP``, ``BURST_MIN`` or ``HOLD_CAP`` applies from the register write's
response, at each connection's next planned or answered write, burst plan or
record read respectively. Nothing planned is recalled, so after the response a
connection whose planned and outstanding writes together reach a lowered
``WR_CAP`` still issues the writes it had planned (up to nine wait for AW, and
at most one while AWREADY stays high) and one more. A connection stopped at an
old cap may wait for its next write response or for one of its held completions
to leave. Reads fetch extent lists and, on transmit, payload. At most 64 reads
are outstanding. Each read has its own ID, so read data may return in any order
across IDs.

The targets hold for a write-response latency of up to 400 cycles. Beyond it
the receive rate falls, and nothing is lost.

Credit and ordering rules
-------------------------

Where two requests meet on one resource the outcome is as follows.

- Records of one connection on cap keep their order within each kind:
  capsules and R2Ts in arrival order, completions of one command after all of
  its data writes have their responses. A CAP_CQE is held only while its own
  command still has received data not yet placed or its last write
  unacknowledged. It may overtake earlier data of other commands, and it
  does not hold back later capsules and R2Ts of its connection. The order
  of records of different connections is free.
- A context setup and a data PDU naming it: the setup wins if the request was
  accepted on wr before the PDU's first byte arrived on rx. Otherwise the order
  is free.
- A mode write during a PDU: receive fields take effect at the next PDU
  header of that connection, transmit fields at the next PDU built.
- A credit grant and a fence on one connection: granted credit stays
  reserved through the fence and is retired by discarded bytes or the close
  flag, exactly once.
- Two fences of one connection: the second is ignored while the first is
  open.

Capsule latency
---------------

A capsule record (CAP_SQE first fragment, CAP_CQE, CAP_R2T) reaches cap at
most 24 cycles after its last byte arrives. The latency is counted from the
cycle in which the record's last byte is accepted on rx, or in which the write
response of its own command's last write is accepted if that is later, to the
cycle in which its first beat is valid on cap. Cap must be ready in every cycle
of that interval, and every other wait counts.

Errors and faults
-----------------

==================================================  ==========================================================
event                                               action
==================================================  ==========================================================
bad header, header digest error, framing error      connection faulted, header digest counter where it applies
data digest error                                   command fails (CS_FAILED), data digest counter, error log
data offset or length outside the context           command fails, the PDU's data dropped, error log
tag of another connection or a stale generation     data dropped, context untouched, connection faulted
tag of an invalid context                           data dropped, connection faulted
AXI write error                                     command fails
AXI read error                                      connection faulted
request over the pool cap, or pool full             CAP_RETRY
==================================================  ==========================================================

A fatal event (every row above marked "connection faulted") opens a fence on
its connection. The event is logged with its FATAL bit, and the fence runs
even when the error log is full. Events of a connection whose fence is
already open are logged and open nothing. Every other event is logged too.
An AXI write error is logged once for each failed write. Notices carry status
0. A CAP_H2C_DONE counts every byte placed, including those of a PDU whose
data digest was wrong.

Fencing
-------

A fence opens on a fatal event of an enabled connection, or when firmware
writes the connection to FENCE while it is enabled. A FENCE write or a fatal
event of a connection that has had a fence since its enable opens nothing,
and a FENCE write naming a disabled connection or an ID at or above ``CONNS``
is ignored. The fence opens when the engine marks the connection, which
happens at most P + 5 cycles after the fatal event is valid on its unit's
error port or the FENCE write is taken, where P is the number of marks still
waiting. CONN_STATUS.FENCING reads set from then on (it may rise up to P + 3
cycles before the mark), and a FENCE write's response leaves only after its
mark. The fault-FIFO entry carries the code of
the event that opened the fence. When events of one connection meet in one
cycle, the code of ingress wins over parse, parse over place, place over the
transmit builder, and any of them over a FENCE write (``ERR_FENCE_CMD``).

Once the fence is open, the connection stops:

- Receive discards its bytes. For a FENCE write, that is every byte taken on
  rx after the write's response. For a fault raised by ingress or parse, it
  is every byte after the PDU that raised it. For a fault raised by place or
  the transmit builder, PDUs taken before CONN_STATUS.FENCING reads set may
  still be passed on or discarded.
- A request whose last beat is taken on wr after the fence opens is returned
  as CAP_FLUSHED and sets up no context.
- Place commits no new write burst of the connection after the mark. Bursts it
  committed before the mark are still issued on AW, behind the writes queued
  ahead of them, and finish their W beats before the fence completes. No
  received record of the connection reaches cap after 64 cycles in which cap
  was ready, counted from the mark. A raw record of the connection that is
  being written into the exception queue is dropped, and further beats of the
  connection are discarded there until it is enabled again. A CAP_SQE whose
  first fragments have left may end without its last fragment, and the queue
  logic drops it when firmware reports the connection fenced.
- From the mark on, a segment of the connection starts on tx only within the
  first 227 beats that tx takes. A segment that has started is finished.

The fence then completes in the background. When it completes, no AXI transfer
of the connection is outstanding, no context owned by it is valid, its records
are gone from the receive buffer, and each of its requests accepted on wr has
exactly one answer: CAP_WR_DONE for a request sent whole with NOTIFY,
CAP_FLUSHED for one not sent whole, and nothing for one sent whole without
NOTIFY. No byte of the connection leaves tx after it completes. The fault FIFO
then gets the fence-complete entry and IRQ_STATUS.FAULT is set. Notices
(CAP_WR_DONE, CAP_FLUSHED, CAP_RETRY) of the connection may leave cap until
then.

Fences complete one at a time, in any order. One fence takes about
1,100 + 2 x POOL_CAP cycles once its connection's write responses, extent
fetches and payload reads have returned, with cap, tx and rxcr ready, plus a
cycle for every 64 bytes the connection holds in the receive buffer (up to
nine while the buffer's drain is busy). While rxcr is held low with more than
eight grants waiting, the receive buffer takes no close or drained bytes, so
a fence waits for rxcr. A fence whose AXI transfers never return holds back
the completion of every later fence, though their marks and the stop above
are not delayed.

Data already placed before the fence opens stays placed, and no completion
claims success for data that was not all placed. Credit granted and not yet
used stays reserved through the fence. The connection's buffered bytes are
retired without a grant when its lists are flushed, except the bytes of its
two partly filled tail cells, which the close flag retires with the credit
that never arrived. Every byte discarded after the fence is retired as it is
parsed. CLOSED is set once the close flag has passed the
receive pipeline to the buffer, which takes a few tens of cycles after the
beat that carries it is taken. Once the fence has completed and CLOSED is
set, the connection holds no credit, although the grant offered at the close
may still wait on rxcr (see "Receive stream"). Firmware then pops its fault entry and
disables the connection, which returns its G to GUAR_FREE. The disable is
refused while that grant waits, and firmware retries it. An enable after
that starts with fresh receive and transmit state and cleared digest-error
counters. Its grant of G follows the enable rules of "Receive stream", and no
byte of it leaves tx before txcr credit that arrived after the enable.

A commit that keeps ENABLE set on a connection that is FENCING or FENCED is
refused, so between the fence and the disable the modes don't change. A
reset ends every fence at once, with every connection disabled.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. Writes to read-only
fields are ignored, reads of reserved bits return zero, and an access to an
unmapped address returns OKAY with zero data.

=========  ===============  ====  ===========================================================
address    name             type  fields
=========  ===============  ====  ===========================================================
0x000      ID               RO    0x45524F31
0x004      PARAMS           RO    CONNS (15..0), CONTEXTS / 16 (31..16)
0x008      STATUS           RO    INIT_DONE (0)
0x010      WR_CAP           RW    writes planned or outstanding per connection (5..0), 1..32, reset 4; other values are ignored
0x014      BURST_MIN        RW    minimum write burst in bytes (12..0), reset 512
0x018      QUANTUM          RW    DRR base quantum in bytes (15..0), reset 512
0x01C      POOL_CAP         RW    work requests per connection in the pool (9..0), reset 64
0x020      HOLD_CAP         RW    held completions per connection (6..0), reset 8
0x100      MODE_CONN        RW    connection selected for mode access (9..0; bits at and above log2(CONNS) read as zero)
0x104      MODE_CTRL        RW    ENABLE (0), ROLE (1, 1 = target), HDGST (2), DDGST (3), RX_PDA (12..8), TX_PDA (20..16), WEIGHT (27..24)
0x108      MODE_MAXH2C      RW    maximum H2C data size in bytes (23..0)
0x10C      MODE_ICD         RW    in-capsule data size in bytes (15..0)
0x110      MODE_MSS         RW    maximum segment size in bytes (15..0)
0x114      MODE_G           RW    guaranteed share G in bytes (19..0), multiple of 64
0x118      MODE_K           RW    cap K in bytes (19..0), multiple of 64
0x11C      MODE_CMD         RW    write 1: commit the staged fields to MODE_CONN; write 2: load MODE_CONN's entry into the staged fields. Read: BUSY (0), REFUSED (1), REASON (7..4)
0x120      GUAR_FREE        RO    bytes of the buffer not yet given out as G (19..0)
0x124      FENCE            WO    connection to fence (9..0); held while a mode command runs
0x128      CONN_STATUS      RO    MODE_CONN's connection: ENABLED (0), FENCING (1), FENCED (2), CLOSED (3), REPORTED (4)
0x12C      DIGEST_ERRS      RO    MODE_CONN's connection: header digest errors (15..0), data digest errors (31..16)
0x140      FAULT_STATUS     RO    entries in the fault FIFO (10..0)
0x144      FAULT_HEAD       RO    oldest entry: connection (9..0), code (20..16), VALID (31)
0x148      FAULT_POP        WO    any write removes the oldest entry
0x180      ERR_STATUS       RO    entries in the error log (7..0)
0x184      ERR_HEAD         RO    oldest entry: connection (9..0), code (20..16), FATAL (24), VALID (31)
0x188      ERR_TAG          RO    oldest entry: CID or TTAG (15..0)
0x18C      ERR_POP          WO    any write removes the oldest entry
0x190      ERR_OVERFLOW     RW    reports lost because the log was full (15..0); a write clears it
0x1C0      IRQ_STATUS       RO    EXQ (0): exception queue not empty, FAULT (1): fault FIFO not empty, ERR (2): error log not empty
0x1C4      IRQ_ENABLE       RW    one enable per IRQ_STATUS bit, reset 0
0x200      EXQ_STATUS       RO    head record: connection (9..0), length in bytes (24..16), records (30..26), VALID (31)
0x204      EXQ_POP          WO    any write removes the head record
0x400      EXQ_DATA         RO    64 words, 0x400..0x4FC: the head record's bytes, byte 0 in bits 7..0 of 0x400
=========  ===============  ====  ===========================================================

``o_irq`` is high while any bit of IRQ_STATUS is set together with its
enable. It follows the status one cycle later.

CONN_STATUS shows the connection selected in MODE_CONN. FENCING is set from
the mark until the fence completes, and FENCED from then until the next
enable, so the two are never set together. CLOSED is set once the close flag
has reached the buffer since the enable, and REPORTED while the connection's
fence-complete entry is in the fault FIFO. All four clear at an enable.
DIGEST_ERRS counts ERR_HDGST and ERR_DDGST events of that connection, each
saturating at 65,535, and is cleared when the connection is enabled. It is
backed by RAM, so a read waits for the init sweep. The fault FIFO holds 1,024
entries and can't overflow, because a connection has at most one entry in it.

The error log holds 64 entries. Each entry is one event of the table in
"Errors and faults", with the code of ``err_code_e``. The log takes one report
a cycle, and each unit's reports wait for it in a queue of four. A report that
finds the log full, or its unit's queue full, is counted in ERR_OVERFLOW and
dropped.

The exception queue holds 16 raw records. A raw record of a PDU with PLEN
bytes is n = min(PLEN, 256) bytes long, and EXQ_STATUS shows n as its length:

==========  ============================================================
bytes       content
==========  ============================================================
0           5 (the raw record type)
1           PDU type (byte 0 of the PDU)
2           PDU flags (byte 1 of the PDU)
3           HLEN (byte 2 of the PDU)
4 .. n-1    bytes 4 .. n-1 of the PDU, digests and pad as received
==========  ============================================================

PDO (byte 3 of the PDU) is not kept, and bytes beyond the first 256 are
dropped. Record byte i is in bits 8(i mod 4)+7..8(i mod 4) of EXQ_DATA word
i / 4, and every EXQ_DATA byte at or beyond the length reads as zero. A record
takes its place in the queue when its first bytes reach the queue and becomes
visible when it is complete. While the queue has no free place, raw records
wait in their connection's receive buffer and only that connection is held
up.

Mode commits. A commit writes the whole entry. It is refused, with the entry
left as it was and REFUSED set until the next command, when:

========  ===================================================================
REASON    cause
========  ===================================================================
1         ROLE, G or K changed while the connection is enabled
2         G below 128 bytes, or G or K not a multiple of 64
3         the connection is being enabled and GUAR_FREE is less than its G
4         an alignment code other than 0, 1, 3, 7, 15 or 31
5         WEIGHT zero, or MSS below 128
6         ENABLE cleared on an enabled connection unless it is FENCED, CLOSED and not REPORTED
7         MODE_MAXH2C below 4,096 or not a multiple of 4
8         ENABLE kept set on an enabled connection that is FENCING or FENCED
9         ENABLE cleared on a connection that has a grant waiting on rxcr
========  ===================================================================

When several causes apply, REASON gives the lowest of them.

A MODE_CMD write gets its response once the command has ended, and BUSY reads
1 until then, so the next read shows REFUSED and REASON. A commit makes its
checks and writes the entry to the units only when the receive buffer can
queue the write. That queue holds four writes. The buffer's credit engine
takes none of them while it is held up, as it can be while rxcr is held low
with grants waiting, so the response of a commit can wait as long as rxcr
does.

A commit that keeps ENABLE set may change every field but the role, G and K.
An enabled connection's G stays given out until it is disabled.
