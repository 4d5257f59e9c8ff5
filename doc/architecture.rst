Erodium-NVMeTCP microarchitecture
=================================

The engine runs on one clock (``i_clk``, 333 MHz) with one synchronous
active-low reset (``i_rst_n``). Every unit owns the per-connection state it
needs and reads and writes it at its own pipeline stage, so no two units write
the same RAM. Types, record formats and constants are in ``ero_pkg``. The
ports and registers seen by users are in the interface specification; this
note covers what passes between units.

Receive path::

  rx -> ero_rx_ingress -> ero_crc (rx) -> ero_rx_parse -> ero_rx_buf -> ero_place -> axi writes
                                                                            |-> cap (via ero_cap_arb)
                                                                            '-> exception queue (ero_ctl)

Transmit path::

  wr -> ero_tx_intake -> request pool -> ero_tx_sched -> ero_tx_build -> ero_crc (tx) -> tx
                 '-> context setup (ero_place), notices (ero_cap_arb)

``ero_ctl`` owns the registers and the mode table and writes each mode field
into the units over the configuration bus (``cfg_wr_t``). Units keep their own
copy of the fields they read, in their own RAM, apart from any state they
write back, so a mode write is never lost to a write-back.

Sizes
-----

The top parameters are ``CONNS`` (1,024), ``CONTEXTS`` (4,096),
``RXBUF_BYTES`` (256 KiB) and ``TXLAND_BYTES`` (64 KiB). Connection and
context IDs in types are always ``CONN_ID_W`` (10) and ``CTX_ID_W`` (12) bits
wide, and RAMs are ``CONNS`` or ``CONTEXTS`` deep. A connection ID must be
below ``CONNS``. Every unit also builds and passes its tests with 4
connections, 16 contexts and a 2 KiB buffer.

Reset and initialisation
------------------------

Control flops are reset. RAM contents are not. After reset each unit that
keeps per-connection or per-context state in RAM runs an init sweep that writes
every entry (at most ``CONTEXTS`` cycles, all units in parallel) and then
raises ``o_init_done``. The top ANDs these into the init-done status. No
stream port asserts ready before init-done, and no mode commit writes to the
units before it, because some units drop configuration writes that arrive
during their sweep. The CRC state table needs no
sweep, because ingress seeds every region before it continues one.

Slices
------

Ingress cuts each rx beat into one or more slices (``slice_t``). A slice
belongs to one connection and one beat, and carries:

- the beat's data, unmodified, with bytes outside the slice don't-care;
- up to four pieces (``piece_t``). A piece is the part of one PDU that lies in
  the slice, with the byte counts of each region in it (header, header digest,
  pad, data, data digest). Pieces are in byte order and do not overlap;
- up to three CRC regions (``crc_region_t``) in byte order. A region covers
  the header bytes or the data bytes of one PDU within the slice. Only region 0
  may continue a CRC from an earlier slice (``seed`` clear);
- up to three digest checks (``crc_check_t``). A check names the region that
  closed the CRC in this slice, or the CRC held from an earlier slice;
- up to two completed headers (``hdr_t``), each whole from byte 0, with its
  received header digest when present. A header is complete when its last
  header digest byte (or its last header byte, without a digest) has arrived;
- the flags ``seg_end`` (last slice of the segment), ``close`` and ``fence``.
  A fence marker or a close on an empty beat is a slice with no pieces.

A slice holds at most three PDU ends, three regions, three checks and two
completed headers. When a beat needs more, ingress cuts it into two or more
slices and takes one cycle each. Data traffic with 4 KiB PDUs has one slice
per beat.

Ingress reads a PDU's layout from its common header (HLEN, PDO, PLEN, and the
HDGSTF and DDGSTF flags) and marks the regions:

=============  ====================================================
region         bytes of the PDU
=============  ====================================================
header         0 .. HLEN-1
header digest  HLEN .. HLEN+3, when HDGSTF is set
pad            HLEN+hd .. PDO-1, when PDO is not zero
data           PDO .. PLEN-dd-1, or HLEN+hd .. PLEN-dd-1 when PDO is zero
data digest    PLEN-4 .. PLEN-1, when DDGSTF is set
=============  ====================================================

Here hd and dd are 4 when the digest is present, else 0. Ingress raises a
framing fault (``ERR_FRAMING``) and discards the rest of the connection's bytes
when the layout is impossible: HLEN below 8 or above 128, PLEN below HLEN+hd,
PDO not zero and below HLEN+hd or above PLEN-dd, or DDGSTF set without a data
byte (PDO zero, or PDO + 4 not below PLEN).
The check is made once the eight common header bytes are in, so a PDU never
ends inside its own common header and every PDU moves the position forward.
Parse checks everything else.

Pieces of a disabled or fenced connection are marked ``discard`` and carry no
regions or headers.

CRC
---

``ero_crc`` computes CRC32C (reflected, initial value and final XOR all ones)
for up to three regions of a 64-byte slice in a four-stage pipeline with no
stall. Stages one to three compute each region's contribution from the data
alone. Stage four combines it with the connection's state, read from a
1,024 x 32-bit one-read-one-write table (read address issued in stage three,
forwarded from stage four when the same connection follows). At the end of a
slice the table holds either the running CRC of an open region or the final CRC
of a closed region whose digest has not yet arrived. A check with source
``HELD`` compares against that stored value. Outputs are the slice, one
``ok`` bit per check and the final CRC of each closed region (used by
transmit to insert digests).

Parse
-----

``ero_rx_parse`` takes slices from the receive CRC, keeps a small
per-connection state (the current PDU's record kind, bytes captured, drop
flag), validates each completed header and turns every PDU into a record in
one of the connection's two lists in the receive buffer.

=========  ========  ==================================================================
record     list      layout (little-endian fields)
=========  ========  ==================================================================
REC_DATA   data      16-byte descriptor, DATAL data bytes, 4-byte trailer when DDGSTF
REC_CQE    control   4-byte record header, 16-byte CQE
REC_R2T    control   4-byte record header, PDU bytes 8..23
REC_SQE    control   4-byte record header, 64-byte SQE, in-capsule data, trailer when DDGSTF and data
REC_RAW    control   4-byte record header, PDU bytes 4 .. n-1, n = min(PLEN, 256)
=========  ========  ==================================================================

The record header is byte 0 the record type, byte 1 flags (``RF_*``), bytes
2..3 a type-specific field. For REC_DATA the descriptor is the record header
(type, flags, CCCID in bytes 2..3), then TTAG (4..5, as received), two zero
bytes, DATAO (8..11) and DATAL (12..15). For REC_CQE bytes 2..3 hold a stamp and
flag ``RF_HOLD`` says whether it applies. Parse counts the REC_DATA records of
each connection since its enable, modulo 2^16, and keeps per context index the
connection, generation and count of the last data record that named it. A CQE
whose CID finds an entry of its own connection and generation carries that
count with ``RF_HOLD`` set, and place holds it until the connection's data list
has drained that many records. Any other CQE has ``RF_HOLD`` clear and waits for
no data record. For REC_SQE bytes
2..3 hold the in-capsule data length. For REC_RAW the header bytes are the
record type, the PDU type, the PDU flags and HLEN, so PDO is not kept, and the
digests stay as received. The trailer takes the place of the data digest,
byte 0 bit 0 set when the digest was wrong and the other bytes zero.

A record is never longer than the wire bytes it stands for. Credit is settled
per PDU: the first header bytes, as many as the record header and descriptor
are long (all captured bytes for a raw PDU), stay reserved until the drain
frees their cell or reads their list to its end. Every other byte that does
not become a record byte (the rest of the header, the header digest, pad,
bytes beyond the raw capture limit) is freed as soon as it is parsed
(``credit_free``). Discarded bytes (``credit_retire``) are granted again like
freed bytes while the connection is enabled, not fenced and not closed, and
retired without a new grant otherwise.

The hold stamps come from a table of ``CONTEXTS`` entries (valid, connection,
generation, record number), swept at reset in ``CONTEXTS`` cycles. A C2HData
header writes its context's entry with its own record number, and a
CapsuleResp header reads the entry of its CID. The table has two copies, so
both headers of a slice are looked up in the cycle the slice enters stage one,
at the CID bytes that the input FIFO queues beside the connection ID, and a
slice with two C2HData headers takes a second cycle in stage one for the second
write. An entry numbered beyond the records counted so far is left from
before an enable and gives no hold.

Parse writes record bytes as chunks (``rxb_chunk_t``, up to 64 bytes of one
list of one connection) into a FIFO of at least 4 chunks in front of the
buffer, which takes one chunk a cycle. Data-list bytes are packed across the
slices of a segment, so a segment never costs more chunks than beats, and the
rest is flushed at the segment's end. ``rec_end`` marks a chunk in which a
record ends. Credit of a slice rides on its last chunk, and ``seg_end``,
``close`` and ``fence`` too. Its input FIFO holds at least 8 slices,
and ingress sends a slice only with a credit, returned by parse as
``o_slice_credit`` when a slice leaves that FIFO. A slice that finds the FIFO
empty and stage one free enters stage one in its arrival cycle, through a
register beside the FIFO's RAM.

The pipeline has two stages after the input FIFO. A slice reads the mode
copy, the connection state and the hold table as it leaves the FIFO. Stage one
checks the completed headers, walks the pieces in byte order to plan each
piece's record bytes and credit, writes the connection state back and lays
out the packer's job. The packer then sends up to two chunks a cycle into its
output FIFO. When the packer is idle, a record that ends in a slice's first
chunk is valid at the output three cycles after the slice arrived.

Header checks, made for every type but the raw ones (a failure faults the
connection with the code given; when several fail, the first in this list is
reported):

- type allowed for the role (initiator: CapsuleResp, C2HData, R2T and the raw
  types; target: CapsuleCmd, H2CData and the raw types) (``ERR_HDR_TYPE``);
- HLEN equals the type's length (``ERR_HDR_HLEN``);
- HDGSTF equals the header digest mode and DDGSTF equals the data digest mode
  whenever the PDU has data, for every non-raw type (``ERR_HDR_FLAGS``);
- header digest matches (``ERR_HDGST``);
- PDO is zero for types without data, and for a PDU with data equals HLEN+hd
  rounded up to the connection's receive alignment (``ERR_HDR_PDO``);
- PLEN equals HLEN+hd for types without data, and PDO+DATAL+dd for data PDUs
  (``ERR_HDR_PLEN``);
- H2CData DATAL is at most the maximum H2C data size (``ERR_HDR_DATAL``);
- CapsuleCmd in-capsule data is at most the in-capsule data size
  (``ERR_HDR_ICD``);
- SUCCESS only on C2HData with LAST_PDU set; LAST_PDU only on data PDUs
  (``ERR_HDR_FLAGS``).

A data digest mismatch does not fault; it is reported (``ERR_DDGST``) and
marked in the trailer.

Receive buffer
--------------

``ero_rx_buf`` keeps 256 KiB in 64-byte cells, four banks of single-port RAM
with no write mask. Each connection has two byte streams of records, a data
list and a control list, each a linked list of cells packed across segments
and PDUs. Writes wait in a short queue that issues to any free bank. A byte
becomes readable only when its cell's write has issued. A cell is written when
it fills, at the end of a segment (data list), at the end of a record (control
list, for capsule latency), at a close or fence marker, and when the next chunk
in the write side's pipeline is not of the same list, so no byte waits for
later bytes to become readable. The next
chunk of a list whose tail cell is partly filled reads the tail back
(prefetched, with forwarding from the write queue) and rewrites it whole. A
successor cell is taken from the free-cell FIFO only when a cell fills, and
its pointer is stored with the cell.

List rewind. The ready logic tells the drain, for every request in order,
whether it takes every readable byte of its list. A control request gets this
flag with its length and the stream position where the request ends. A data
request does not wait for them, and the end of a data read is paired with its
flag and position after the read. The drain reports every such read that ends
inside a cell (connection, list, cell, offset and end position) to the write
side, which queues up to eight and runs each through its pipeline like a chunk
without bytes. A report takes a cycle without a chunk, and goes ahead of
chunks once four reports wait or the oldest has waited 15 cycles. If the cell
is still the list's tail, its fill equals the offset and the list's stream
position equals the end position, the list is empty: its fill is set to zero,
the offset's bytes are freed in a credit event, and the answer to the drain
sets the head of that list to byte 0 of the same cell. The position is
compared because requests of the connection are still loaded while a report
waits, so the cell can be left, freed and taken again as the same list's tail
with the same fill. The next chunk then writes the cell from byte 0 and needs
no read-back. The drain applies the answer through its head write register,
after one cycle of the head RAM's read port. The head word is taken from the
walker, the head write register or the last write when one of them holds the
connection, and the rewind waits while the walker works on the connection. A
held first cell of the list is dropped with it. From the answer until it is
applied, no request of the connection is loaded, so none starts from the old
head. A request is loaded only while the open reports and the data ends
waiting for their flags leave room for two more in the answer queue (8), so
the drain holds a read rather than drop its report. A report leaves at least
one cycle after the bank read of its last cell was granted, so the next chunk
can't rewrite the cell ahead of that read. A close or fence marker chunk sets
a stop bit in the tail word as it leaves the fill stage. A report behind it
finds the bit through the same forwarding as the fill and rewinds nothing, and
the close releases the fill left by a report ahead of it. A list reset waits
until every report that was queued when it arrived has left, and those reports
go ahead of chunks meanwhile, while no chunk passes the reset. A report of the
previous life is thus decided before the reset clears the stop bit and the
fill. A report that arrives after the reset finds the fill at zero, and it
could match again only after the list's stream position, which the reset
keeps, has wrapped (2 MiB). The reset also sets the drain's heads of both
lists to byte 0 of the kept tail cells. Without the rewind a connection whose
G is one header long could hold G in two partly filled tail cells whose bytes
were read, and no byte could arrive to fill them.

The write side is a three-stage pipeline: the tail RAM read (a chunk that
finds the input queue empty is read in its arrival cycle), the read-back
decision, made on the RAM's read data and sent to the banks in the same cycle,
and the fill, which takes the read-back data. A filled cell whose bank is not
read in that cycle is written at once from the fill stage when no queued write
waits for its bank, or, for a control cell, when none waits for the same cell.
Other cells wait in the write queue, where a control cell write goes ahead of
older data writes of its bank (a control cell never shares a cell with data).
Data entries make the readable position of their list move as they leave the
queue in age order. Control entries announce their readable position in the
cycle their write issues, oldest first, through a queue of their own that the
ready logic serves ahead of data positions and of drain requests. When both
cells of a control chunk that crosses a cell boundary are written at once, one
event announces both.

Each bank serves one access a cycle, in this order:

1. claims, decided early in the cycle from registers and the tail RAM's read
   data: a queued control cell write, the oldest entry of the write queue, a
   read-back that the fill stage waits for, and a control chunk in the
   read-back stage (its tail cell) or in the fill stage (the cells it will
   write);
2. the drain read;
3. a read-back asked for by the read-back stage;
4. one queued write, the oldest control cell write ahead of older data writes.

A claim may be spent on a chunk that reads or writes no cell, which costs the
drain a cycle. A capsule cell therefore never waits for a drain read, and for
another control cell write of its bank at most one cycle. The oldest entry
claims its bank because entries leave the queue in age order, so without the
claim a run of drain reads on one bank fills the queue and stalls the fill
stage in front of a capsule chunk. The drain walker holds for a cycle when its
bank is claimed.

Control records are offered whole. The ready logic keeps, per control list,
the start of the newest record that is not wholly readable, which moves to the
announced position of every cell write that ends a record. The list offers
its bytes up to that start, and of a record longer than one cap beat the bytes
up to its newest beat end (record start + 4 + 64k, so 68 bytes for the first
beat). Once every granted byte of the connection has arrived, no byte can
follow until some are freed, so the list then offers every readable byte.
Offered bytes stay offered when that flag clears, so the offered position never
moves back. An enable starts the control list at a record start. A control list whose need is
one byte (the default after an enable) is ready with a whole record, so its
ready bit rises in the cycle the cell write that ends the record issues, ahead
of the readable position's update in the ready RAM. The status port takes
readable positions that are not yet in its RAM copy from the update pipeline,
so a status asked for after the rise shows the record.

All-arrived flag. The credit engine sends the ready logic a message when a
connection's all-arrived flag changes (nothing granted is outstanding) and on
every list reset. Only an arrival or a close lowers what is outstanding, and
both come as chunk events. The write side gives every chunk event the sum of
the data and control tail positions after its chunk (modulo 2^21), and two
chunk events that merge in the admission queue keep the newer sum. The message
that raises the flag carries that sum, which the ready logic stores with the
flag as the arrived end. Readable positions come from the store by another
path and may reach the ready logic after the message. The flag therefore
counts only while the two readable positions add up to the arrived end. The
sum matches only when both lists are readable to their tails, because each
readable position lags its write position by less than half the position
range, and no readable position passes the arrived end while the flag is set
(the message that clears the flag leaves with the grant). The data list's
ready rule, the control list's offer and ready rules and the all-arrived bit
of the status take the flag in this form. The status applies the messages and
readable events still in the update pipeline before it compares, so place
never sees the flag with an older readable end.

Credit engine. Per connection it keeps the bytes reserved (granted and not
yet freed) against a guaranteed share G and a cap K from the shared pool. G
and K are multiples of 64. Enabling a connection grants min(G, pool). A
shortfall is owed, and the connection waits in the wait FIFO, where a debt is
served from returning pool bytes before any loan. A cell freed by the drain
frees its 64 record bytes, a rewound list the bytes of its tail cell, and
``credit_free`` bytes free at once, as do
``credit_retire`` bytes on a connection that is enabled, not fenced and not
closed. Freed bytes are granted again, from the connection's own share first
and then from the pool up to K. The pool lends beyond G only against bytes the
connection has freed, never with the enable. A connection that could not be
topped up waits in a FIFO for pool space, so no loop scans the connections.
Granted bytes go out on rxcr through a queue of 16 grants. A grant joins the
queue's newest entry when that entry is of its connection and the queue holds
at least two entries, so the entry offered on rxcr never changes. Events enter
the engine through short queues (``ero_rx_buf_admit``), and an event waits
while one of its own connection is still in the engine's pipeline. Only a
configuration write waits for room in the list reset queue. The write side
takes a reset only as its pipeline advances, which can need room in the chunk
queue, so a chunk event that waited for the reset queue could close a loop in
which nothing moves. Configuration writes therefore back up while rxcr is held
low. They wait in a queue of four, and the buffer tells ``ero_ctl`` whether
that queue has room (``o_cfg_ready``, the queue's registered ready). The mode
commit waits for it before its check cycle, three cycles ahead of the write.
Only configuration writes fill the queue, and no other can come in those
cycles, so the room is still there when the write arrives.

The engine takes configuration writes at least 4 cycles apart, which the mode
commit sequence of ``ero_ctl`` always leaves. When the pool holds G, the grant
of an enable leaves rxcr within 44 cycles of the configuration write, with rxcr
ready. The unit test checks this bound and measured at most 19 cycles.

After the close flag of a connection has arrived, freed and discarded bytes
return to the share or pool without a new grant, both partly filled tail cells
are released at once (no byte will join them), and a waiting entry for the
connection is dropped when it reaches the head of the wait FIFO. A connection's
queued flag outlives a disable, so it is never in the FIFO twice, and an entry
left by an earlier life serves the next one. The rule holds
until the connection is enabled again. When the close reaches the engine's
second stage, it retires every byte granted to the connection that has not
arrived, and the connection's grants in the rxcr queue are dropped. The head
stays, because an offered grant can't be withdrawn, and it still leaves rxcr.
Its bytes were retired with the rest, so it counts toward no life, and the pool
may lend them again at once. That is safe because nothing more arrives on the
closed connection. A closed connection therefore has nothing outstanding, and
its next enable starts from zero. ``ero_ctl`` keeps the disable from passing
the offered grant (see "Fencing"), so every grant that leaves rxcr after a
disable belongs to the next enable.

Fence flush. A marker bit per connection is set when its fence marker chunk
leaves the fill stage and cleared by the list reset of the next enable. On
``FS_FLUSH`` the buffer waits for the bit, and until neither the write queue
nor the readable event queues hold an entry of the connection. The ready logic
then sets the requested position of both lists to their readable position,
which drops their bytes, ready bits and status, and passes the dropped lengths
to the drain. The drain reads the heads once no rewind report is open, and
loads no request until then. It frees (head offset + length) / 64 cells of
each list, data first, walking the next pointers without reading the banks.
The tail cells stay with the lists, and the close releases their bytes. The
walk uses cycles in which the walker is idle and no request waits, and after 8
cycles without one it claims a cycle, so a busy drain loses at most one cycle
in nine. The freed cells reach the credit engine as one event that also fences
the connection, because the marker's own event may still be queued. The
acknowledge follows. Flushes run one at a time, and place must have no read of
the connection queued or in flight.

A configuration write that enables waits while a close, fence marker or flush
event of its connection is queued, so an enable never overtakes the end of the
connection's previous life. Other events and disables may pass. The credit
engine reports every close it writes back (``o_close_valid``), and that report
sets CLOSED in ``ero_ctl``.

Invariants, asserted and proved: granted minus freed and retired equals
reserved; reserved never exceeds G + K; the pool is never overdrawn; the
buffer never overflows. Because both lists may hold one partly filled cell,
the buffer sets aside two cells per connection, and the sum of all G is at
most ``RXBUF_BYTES - 128 * CONNS`` (ero_ctl refuses an enable that would break
this).

Drain interface. The buffer publishes two ready vectors, ``o_rdy_data`` and
``o_rdy_ctl``, one bit per connection. A list is ready when its offered bytes
not yet requested reach the need that place set for it (``rxb_need_t``,
default 1 after enable), or when the connection's granted credit has all
arrived and the list offers such a byte. A data list offers every readable
byte, and a control list its whole records and whole cap beats as above, so
``o_rdy_ctl`` with need 1 is set only while a whole record, or one whole beat
of a long record, is readable and not yet requested. ``i_stat`` returns, two
cycles later, the offered bytes not yet requested of both lists and the
all-arrived flag of one connection. ``i_rd`` reads one list and returns the
bytes as beats aligned to lane 0, the last beat partial:

- a data read takes exactly ``len`` bytes, never more than the status showed;
- a control read needs no status and takes the offered bytes not yet
  requested, at most ``len``, so it ends at the newest record end, at a beat
  end of a long record, or after ``len`` bytes (it may hold several whole
  records);
- a control read that finds nothing offered returns one beat with ``nbytes`` 0
  and ``last``.

A status asked for in the cycle of a control read or the one after counts that
read with its full ``len``. Reads are destructive. The cell under the read
pointer is freed when the pointer leaves it, and a read that empties its list
inside a cell rewinds the list (see the receive buffer above).

Control reads overtake data reads. The drain keeps control and data requests in
two queues of four, and a control request leaves its queue first, so it passes
every data request still queued. A data request that has left its queue is not
passed: the one being read and the one waiting behind it as the next request
are finished first, and a read is never paused between beats. Reads of one
list are served in order, and data waits while a control request waits for
its length. Every beat names the list of its read (``rxb_rd_beat_t.list``).
The request port takes a request only while both queues have room. The
``rx_buf`` and ``rx_buf_small`` tests check the overtake: with beats held off,
one connection gets a data read of 320 bytes, two of 64 bytes and a control
read, and the control read must return all its beats before the last data
read returns its first.

A control read waits in the drain for its length from the ready logic, so its
first beat is valid 8 cycles after the request is taken with the drain idle,
against 6 for a data read (4 when the first cell is still held from the
previous read). These figures were read once from the trace of the unit
testbench (``rx_buf_small``, seed 1), and no test checks them.

The drain is split into the modules below. ``ero_rx_buf_drain`` connects
them, chooses the head RAM's read address (the flush, then a rewind, then the
waiting request) and keeps the queue of cell read data in front of
``ero_rx_buf_align``, which cuts the beats.

======================  ==========================================================
module                  contents
======================  ==========================================================
``ero_rx_buf_request``  control and data request queues, control lengths
``ero_rx_buf_load``     waiting request, its start heads and the load decision
``ero_rx_buf_walker``   cell walk, carried cell, cell frees and credit events
``ero_rx_buf_heads``    head RAM, head write register with forwarding, list resets
``ero_rx_buf_rewind``   drained ends sent to the write side and the rewinds
``ero_rx_buf_flush``    fence flush
======================  ==========================================================

Capsule latency budget
----------------------

The 24 cycles of the capsule latency are split by unit. Each row counts from
the cycle the record's last byte enters the unit to the cycle it enters the
next one, and the rows add up to the limit of the interface specification.
The front end (ingress to a readable record with its control-list ready bit
up) gets 13 cycles, place and the capsule merge 11.

===================================  ======  ==========================================================
unit                                 cycles  measured from / to
===================================  ======  ==========================================================
ingress                              3       last byte accepted on rx / slice out
CRC                                  4       slice in / slice out
parse                                2       slice into parse / chunk with the record end accepted
receive buffer                       4       chunk accepted / record readable, ``o_rdy_ctl`` up
place and capsule merge              11      ``o_rdy_ctl`` up / first beat valid on cap
===================================  ======  ==========================================================

The receive buffer's row is checked by the ``rx_buf_latency`` test, which
sends short control records to one connection while 256 others stream data
chunks of 1,448-byte segments at 60% of the beats (a 100 Gb/s port) and the
drain reads them. In a second phase four data lists are filled in turns with
whole cells, so each list holds the cells of one bank, and before each record
the drain streams the list on the bank of the capsule list's tail cell, one
cell read a cycle. The test requires that at least 24 of the 48 records meet
a drain read on their bank while they are in the fill stage.

Parse has no testbench of its own. Its row is checked by an assertion in the
unit (``a_record_end_in_budget``), which every top-level test runs. It takes a
slice that leaves stage one in the cycle after its ``crc_valid``, finds the
packer idle and ends a control record in its first chunk, and requires that
chunk to be valid at the output at most 3 cycles after ``crc_valid``, unless
``chunk_ready`` falls in between. A slice that queues behind older slices or
chunks is not checked.

Measured on the current RTL, the rows are not all met:

- ingress took 7 cycles in one top-level run (``top_split``, seed 1, read
  with a monitor outside the suite). No test checks its row yet.
- parse takes 3 cycles (the RAM reads, stage one, and the packer with its
  output FIFO). The RAMs need their cycle, and stage one and the packer each
  take about 2 ns of the 3 ns period in ``make synth-unit UNIT=ero_rx_parse``,
  so neither can share a cycle with the other. Its assertion checks 3 cycles.
- place meets its row in its unit test (at most 11 cycles from the ready bit
  to cap, and 11 from the write response that releases a held completion).
  A capsule can also wait up to 4 cycles behind another connection's fragment
  at the merge, which the budget does not yet hold.

The receive buffer meets its row. In both seeds of ``rx_buf_latency`` (full
size, ``make test``) it takes at most 4 cycles under the data load and at most
3 with the drain on the cell's bank, where 47 and 48 records met a drain read
on their bank. Seeds 3 to 8, run once outside the suite, gave the same figures
with 46 to 48 records meeting a drain read.

At the top level an idle capsule takes 30 to 36 cycles. The step left is
place's switch to control reads without a status, which the buffer takes (see
the drain interface above), and cycles in ingress and parse.

Place
-----

``ero_place`` drains the buffer. Two pipelined round-robin pickers, one over
the control ready vector and one over the data ready vector, offer a
connection each cycle. Control goes first, and data gets every fourth pick
while both wait. The status of the picked connection and its drain state
(position in the current record of the list) are read in the pick cycle and
used two cycles later.

Control path. A control pick needs no busy bit. Its status counts every read
the buffer has taken up to the status cycle, so the pick subtracts the reads
of the same connection it issued in that cycle and the next (one read too many
at worst, never too few). A control read is offered only in a cycle in which
the buffer's request port takes it, which makes that count exact. A
connection may read again while its previous read is still being unpacked
only when no other control read was issued in between. The new read is then
marked to follow, and the unpacker hands it the end state of the read before
it instead of the state fetched with the pick. A pick that cannot go until
the exception queue has room or a held completion leaves parks its
connection. Parked connections take no picks and are released together when
room returns. While the exception queue lacks room for the longest read, a
read stops at the end of the record whose type is known, and at a record start
it takes 20 bytes (a whole CQE or R2T record) when one queue beat is free, else
only the record header.

Returned beats go to the control or data path by their list field, because a
control read can pass data reads in the buffer. The buffer does not pass a
data read it has started, so a control read must still not queue behind much
data. Data reads leave in chunks of 128 bytes with at most 8 beats in flight,
and at most 5 while a control pick is on its way, one less than the buffer's
read latency of 6 cycles. They also stand back for one cycle when a control
pick that can go is one cycle from its read, never two cycles in a row. The
beats of earlier data reads have then left the buffer when the control read's
first beat is due. We keep this limit with the overtake in place. Without it,
up to 8 data beats of started reads could still come ahead of a control
read's first beat.

Control records are emitted on cap: REC_CQE as CAP_CQE, REC_R2T as CAP_R2T,
REC_SQE as a CAP_SQE packet, and REC_RAW into the exception queue in whole
64-byte beats but for the record's last. A long record (SQE with in-capsule
data, raw) is emitted in fragments as its bytes become readable, each fragment
a packet, so any record drains within G. Whether a fragment ends its record is
decided at its first beat. The last fragment of a record with a trailer is cut
to one beat, so the trailer's digest status is known at that beat too. An
unpacked beat leaves only in a cycle in which the capsule stage takes it and
the state write-back register is free. Short records are emitted whole and
packed two to a beat. The unpacker decodes a beat in the cycle it arrives when
its window is empty, and then takes the tags of the beat's two records from
fixed lanes for the lookup stage. The decode assumes the beat is there, and
only the final step checks that it came. A beat leaves the unpacker's FIFO
only into a window slot that is free at the start of the cycle.

Lookup stage. In the cycle a record enters it, the stage reads the owner
words, the failed and done bits and the last write sequence number of the
contexts named by the beat's response capsules, the connection's drained
data-record count, and its write sequence numbers. A CAP_CQE whose context is
valid at the arriving connection and the CID's generation leaves from this
stage, and closes the context, when nothing is left to wait for. Otherwise it
goes to the hold store. R2Ts, SQE fragments and CQEs without such a context
leave directly. The capsule merge adds no register: it chooses between place's
output register and the notice FIFO of transmit, and keeps a choice that cap
has not taken.

Data records are placed: the context (CCCID in the initiator role, TTAG in
the target role) is checked and the data written over AXI in bursts of at most
4 KiB that stop at extent ends and 4 KiB boundaries. A burst ends at a 64-byte
host boundary except at the end of the record's data, at an extent end, and at
the last readable byte when all of the connection's granted credit has
arrived. In that last case the burst stays within one 64-byte block, because
a boundary that is readable is taken first. A burst is issued once the burst
minimum, the rest of the record, or everything the connection was granted is
readable. Place sets one data-list need each time it finishes a data
descriptor: the smaller of DATAL and the burst minimum, or 16 bytes (the next
record's descriptor) when DATAL is 0. Writes of one connection share
one AXI ID, allocated while it has writes outstanding, so responses return in
order. A connection is blocked at its write cap, while an extent fetch is
pending, and while its held completions reach their limit.

Context check fields (valid, owner, generation, failed, done, sequence number
of the last write) sit in one-read-one-write register-file arrays in four
banks by the low index bits, with a copy for each reader (planner, lookup
stage, completion check). Two response capsules share a beat only when their
contexts are in different banks. Data fields (expected and end offsets, an
ended flag, four inline extents, the list pointer and count, current extent and
offset, CCCID) sit on single-port RAM. The offsets are 33 bits wide, so a range
can end at 2^32. Extent lists are fetched 64 bytes (four extents) at a time,
ahead of need.

The context is checked (valid, owner, generation) before every burst of a
data record, not only the first, so a record whose context closed between two
of its bursts writes nothing more. The rest of the record is dropped and the
connection faults. The planner reads the owner word three cycles before the
burst issues. A close of the same context in between turns the burst into a
tag error, and the capsule stage closes no context while the planner holds a
burst for it in its last stage, unless the burst is frozen: a completion held
back by such a burst freezes it until its next check, which then closes the
context and turns the burst into a tag error. In the other direction, a
completion whose context got a write after its lookup or check was read is not
released in that cycle and is checked again, so a completion never leaves
ahead of a write of its own context.

Completions. A C2HData with SUCCESS makes a CAP_C2H_DONE, and the last data of
an R2T makes a CAP_H2C_DONE. So does a record of a target context dropped for
a range error (wrong DATAO, or data past the context's end or its extents). It
also sets the context's ended flag, so a later record that names the context
is a tag error even before the completion has closed it. These completions and
a CAP_CQE that finds its context wait until their own data is placed: the
trailer of the command's last PDU has been read, the context's last write
issued by then has its response, and no extent fetch of that context is
outstanding. The write to wait for is taken at the first check after the
completion's own data records have drained, so writes of data that arrived
after a CAP_CQE never hold it, and that data finds the context closed. The
fetch unit lists the context of every fetch from its request until its extents
are written (at most eight), so a completion never waits for another command's
fetch. A CAP_CQE with ``RF_HOLD`` set also waits until the data list has
drained as many records as its stamp. With ``RF_HOLD`` clear it waits for no
data record. Data of other commands never holds a completion. A completion
carries the context's failed status and closes the context when it leaves, but
only while the context is still valid at its owner and generation. A completion
of a connection that is disabled or faulted is dropped.

Latency. From the control ready bit to the first beat valid on cap, place
takes 11 cycles with a buffer that answers a read in 6 cycles (1 in the
picker, 2 for the status, 6 for the read, 1 into the lookup stage and 1 into
the output register), and a held completion leaves at most 11 cycles after the
write response that releases it. The ``place`` and ``place_small`` tests of ``make test`` check both
figures, the first also while data is placed on the same connection.

Fencing. Place keeps a fenced bit per connection, the picker's faulted bit,
from the mark or from one of its own faults to the next enable, which clears
it with the rest of the connection's state. A fenced connection takes no
picks. The planner turns a pick of it at stage 0 or stage 3 into a busy clear
with no read, write, fetch or state write, so no burst of it is committed
after the cycle of the mark. Bursts already committed keep their AW and W
beats. Its records are dropped at the lookup stage, except for the rest of a
fragment that has started on cap, and at the exception queue's output, except
for a beat already offered. The mark flushes its held completions. A flushed
completion is checked even while the release FIFO is full, and a released
completion of a fenced connection is popped without a beat. While cap takes
beats, no record of the connection enters place's output FIFO more than a few
cycles after the mark. A raw record whose first beat left before the mark
ends without its last beat.

FS_QUIESCE is acknowledged in three steps. Place first waits until the
connection has no pick in the two pick stages, no control read whose end
state is not yet written back, and no data pick in the planner or the read
issue. Every plan of the connection is then in the write engine, which works
in order. Place counts down the plans the engine held at that moment, then
the record ends they queued, and waits for the W beat in the output register
to be taken. Plans of other connections queued ahead drain first, so the
acknowledge can take a few hundred cycles when W is slow.

FS_SWEEP waits until the connection holds no write ID and its extent fetch,
if any, has returned. The sweep then reads one row of the four banks a cycle
from its own copy of the valid and owner fields, checks the owners against
the fenced bits in the next cycle and clears the owner word in the cycle
after that. It has the owner word port of the banks it clears to itself. The
capsule stage takes no fast close in such a bank (the response capsule goes
to the hold store), a release check that would close there is retried, and a
setup waits for a cycle without clears. A row that a setup or a close writes
after the sweep has read it is left alone, because its new word is invalid or
owned by a connection that is not fenced. The sweep takes CONTEXTS/4 + 3
cycles (1,027 at full size) from the end of its wait, and the acknowledge
follows one cycle later. It invalidates every context whose owner is fenced
when its row is checked, which covers every connection fenced at its start.
The ``place`` and ``place_small`` tests of ``make test`` check these figures.

Protocol model rules. The context check before every burst is the planner's
context read for every data pick. A completion waits for the extent fetches
of its own context, as above. The sweep runs only after ero_ctl has place's and intake's quiesce
acknowledges and the buffer's flush acknowledge, so no setup or data of the
fenced connection meets it. A fenced or faulted connection takes no picks, and
its held completions are dropped.

Transmit intake
---------------

``ero_tx_intake`` parses work requests from wr, writes the context for
CapsuleCmd (with ``WRF_CTX``) and R2T requests through place and waits for its
acknowledge, and stores each request in a shared pool on a per-connection
list. A request over its connection's pool cap, or one that finds the pool
full, is returned at once as a CAP_RETRY notice, and so is every later request
of that connection until one arrives with ``WRF_RESTART`` set. Requests of
one connection therefore stay in order. A quarter of the pool is kept for
connections that hold fewer than four requests, so connections without window
cannot fill the pool for all. Header verdicts and retires change the
connection's count and retry flag by read-modify-write on a one-read-one-write
RAM, so the write of the previous cycle is forwarded into the next read of the
same connection. A retire that has waited 8 cycles, or 4 waiting retires,
pause wr for a cycle, so back-to-back headers cannot starve retires.

Intake keeps a descriptor of every stored request (the fields of beat 0 and
bytes 0..15 of beat 1) in a one-read-one-write RAM beside the pool, so the
builder reads request fields without taking the pool's single port. Once a
request is stored and its context written, intake sends a ready event
(connection and pool entry) to the builder. The builder returns each entry
once its last chunk has been cut (retire), and intake then frees it and
lowers the connection's count. A retire takes the state RAM's read port in a
cycle when no request header is being taken. Ready events of one connection
must keep request order, so wr pauses from the last beat of a request with a
context setup until the setup has been raised.

Fencing. Intake keeps a fenced bit for each connection. ``FS_MARK`` sets it,
and only an enable of a disabled connection clears it. A request whose last
beat is taken in the cycle of the mark or later is returned at once as
CAP_FLUSHED and sets up no context. A one-beat request gets this verdict at
its header, as a request of a disabled connection does, and takes no pool
entry. A longer request whose header was accepted before the mark is decided
again at its last beat. It then writes no descriptor and raises no ready
event, and its entry is freed through the retire path in a cycle without a
retire from the builder, with wr paused until the entry has been handed over.
Requests completed before the mark are raised as usual, and retires of the
connection go on, because the builder retires its flushed requests at
``FS_TXDROP``.

``FS_QUIESCE`` is acknowledged once no accepted request of the connection is
between its header and its ready event, no context setup of it waits for
place's acknowledge, and no entry of a flushed request of it waits to be
freed. A request that is partly received holds the acknowledge until its last
beat arrives. The enable also clears the connection's retry state, so the
connection starts without CAP_RETRY.

Transmit scheduler
------------------

``ero_tx_sched`` runs deficit round-robin over the connections that have
work, window and no block, and hands the builder jobs of a connection and a
byte limit (at most the MSS, the window and the deficit left). The builder
answers every job with a done (the limit and the bytes it used), and the
unused bytes return to the connection's window and deficit. The builder sends
the scheduler three events: work when a request of a connection becomes
ready, idle when a job finds nothing queued, and block or unblock when the
connection reaches or leaves one of its caps in the builder. All three come
from the builder's planning stage in job order, so a work event is never
overtaken by an older idle.

Fencing. Each connection has a fenced bit from its mark to the next enable of
the connection. From the cycle after ``FS_MARK`` the connection joins neither
the entry queue nor the active list, and its next decision at the head of the
list removes it. Its work events are ignored and its work flag is cleared,
and credits and dones that arrive for it are taken and dropped, as for a
disabled connection. A job decided in the cycle of the mark still reaches the
job port one cycle later, so no new job of the connection is offered from the
second cycle after the mark on. ``make formal`` proves this bound at four
connections (task fence, bounded to 20 cycles).

``FS_TXDROP`` waits until the connection is neither queued nor in the decision
pipeline. It then clears the connection's credit, slack and deficit entries
the way a disable does, marks it as without window, and acknowledges in the
next cycle. Jobs already handed to the builder are the builder's to drop, and
their dones are discarded. An enable of the disabled connection clears its
fenced bit and its work and block flags. Its window starts at zero because
credit taken while it was fenced or disabled was dropped.

Transmit builder
----------------

``ero_tx_build`` turns jobs into segments in three parts: a planner that
walks each job through the connection's PDUs, a read engine that fetches
payload into the landing buffer, and an emitter that renders the planned
pieces through the transmit CRC onto tx.

Planner. Per connection we keep a build state (ready-request queue head, tail
and count, the job last planned, and the current PDU's layout and position)
in a one-read-one-write RAM, with a copy of the transmit modes beside it.
Jobs and intake's ready events share one fetch stage, which reads the state
and the modes. A write-back of the connection held in the fetch stage is
copied into it, and a job of the connection the planner has just finished
takes the planner's final state (bypass), so a fetched state is never stale.
A ready event appends its request to the connection's queue (tail, count and
the link of the old tail). It is taken in the fetch stage when the planner
does not hold its connection, and otherwise passes through the planner after
the job, so the state has one writer at a time and no event is lost.
The requests of the job's connection are read ahead into a queue of four:
the descriptor and queue link of the head first, then those of each link
read, one request a cycle. A read address is a register or the link RAM's
output, so no decision of the planner reaches a RAM address, and the layout
of a request's first PDU is computed as it is queued. A job takes two cycles
to start (the sums below and the head request), then one piece a cycle:

- the header area of a PDU (header, header digest and pad, or part of it);
- a run of payload that stays within one 4 KiB host page;
- a data digest.

A job that fills its piece list, its cells or its reads while it has bytes
left and requests queued goes on in a new slot as a further segment, after
the caps are checked again, so the scheduler finds the bytes it granted used.
It waits for the slot, and for the emitter when eight ready jobs wait. A new
job also waits while eight ready jobs wait, so jobs are cut at the rate they
leave and in the scheduler's order, and the weighted shares hold when tx is
the bottleneck.

A PDU starts with the modes fetched with its job. PDO is HLEN plus the header
digest rounded up to the transmit alignment for PDUs with data, and 0
otherwise. H2CData is cut at the maximum H2C data size, and each later PDU
of a request takes one cycle to lay out. A job ends when its
byte limit is used, the connection has no ready request, the job holds 8
pieces, 64 landing cells or 4 reads, or the connection is at a cap.

A segment may end anywhere in a PDU, a header or a digest included. A digest
whose region closed in an earlier segment takes its value from a store of
each connection's last closed CRC, which the output writes behind the CRC.
The emitter reads the store only when no chunk is between its cut and the
packer, so the closing chunk has written it. The pause costs up to ten
cycles and happens only at such a cut, which the window or the MSS forces.

Job table. The 64 jobs sit in a table of flops that chains the jobs of each
connection in planning order. A job becomes ready once it is planned, all its
reads have landed and it is the oldest job of its connection. The emitter
takes the oldest ready job (an age matrix over the slots), so jobs leave in
the scheduler's order and a stalled read holds back only its own connection.
A job with a failed read, or of a fenced connection, never becomes ready, so
no byte of its data leaves with a good digest. It leaves the table when the
fence drops it. Per connection at most 16 jobs, a quarter of the landing
cells and 16 reads may be outstanding, so the isolation holds for up to three
connections whose reads stall. A job starts only when
its connection has room for a whole job under each cap, otherwise it ends at
once, the scheduler is told to block the connection, and the connection is
unblocked when one of its jobs leaves. The sums leave out a job that leaves
in the same cycle, so a blocked connection always has a job whose departure
unblocks it.

Reads. Each payload piece is one AXI read of whole 64-byte beats with IDs 4
to 63 (60 tags). Reads are issued in planning order, and each takes its tag
and all its cells before the next one starts, so at most one read is partly
allocated and cells held by earlier reads always drain. The read engine takes
a free tag and one landing cell a cycle from a free-cell FIFO, records the cells in the job's cell list and
issues the address with the last cell, so a beat never returns before its
cell is known. Read data is written to its cell in host alignment as it
arrives, so beats of different reads may interleave. The landing buffer is
four banks of single-port RAM by the cell's low bits. An emitter read has
priority on its bank, a landing write that meets it waits in a hold
register, and RREADY is low only while both wait. A read has landed when its
last beat is written. An error response is logged as ``ERR_AXI_READ`` (fatal) once per read. The
fatal event opens the connection's fence, and the read's job waits in the
table until the drop step removes it.

Emitter. A ready job's pieces are read in order and each piece is cut into
chunks that lie in one 64-byte block of their source (the PDU header image, a
landing cell, or the digest). A chunk carries at most one CRC region and
enters the transmit ``ero_crc`` as a slice. Header images of CapsuleCmd and
raw requests take the SQE or the raw bytes from the pool. The emitter holds
intake's wr port for a cycle before such a read, so the read never meets a
pool write. After the CRC the digest bytes are written from the CRC of the
region the chunk closed, from the last closed one for a digest in a later
chunk of the same job, or from the value read from the store. The chunk is then rotated to its lane in the segment
and merged into output beats. A chunk that would end a segment across two
beats is cut in two before the CRC, so every chunk completes at most one
beat. The CRC cannot stall, so a chunk is cut only while the output FIFO (32
beats) and the notice FIFO have room for every chunk between the cut and the
packer. A landing cell is freed after its last chunk is read, and a job
leaves the table when its last chunk is cut.

A request is retired to intake when its last chunk has been cut. A request
with NOTIFY queues its CAP_WR_DONE with the number of the output beat that
holds its last byte, and the notice is released once tx has accepted that
beat. The notices join intake's notices in front of the capsule port, taking
turns with them.

Fencing. The builder keeps a fenced bit per connection, set by ``FS_MARK``
and cleared when the connection is disabled, so it is clear at the next
enable. From the mark on, a job of the connection in the planner ends at its
next piece and a new one ends at once, both with an idle event, so the
scheduler stops offering the connection. Planned jobs of the connection no
longer start on the emitter. A job the emitter took up to the mark cycle
finishes its segment, which may start on tx behind the output FIFO and the
chunks in flight (31 beats at most) and the three pieces at most that the
emitter had read ahead of it. Ready
events of the connection are queued as usual until the drop.

``FS_TXDROP`` clears the connection in three steps:

- The drop enters the planner's event FIFO behind every ready event of the
  connection, and intake's events pause until it is in. The planner then walks
  the connection's ready queue from its head, one request a cycle, retires
  each request to intake with a CAP_FLUSHED notice and writes the build state
  back empty. A request planned in part is still in the queue and is flushed
  with it.
- Every job of the connection in the table is marked for dropping. Once its
  reads have returned, the emitter takes it ahead of other ready jobs and cuts
  it without sending a byte. Its landing cells are freed as they are cut, a
  request whose last piece it holds is retired with a CAP_FLUSHED notice, and
  its slot leaves the table, which also unblocks a blocked connection. A job
  with a failed read is dropped the same way.
- When no job of the connection is left, the output waits until every chunk
  cut until then has been packed, its beats have been taken by tx and its
  notices have left the notice port. Then the builder acknowledges.

Each dropped request gets one CAP_FLUSHED, and a request whose last byte left
in a started segment keeps its CAP_WR_DONE. CAP_FLUSHED notices need no tx
beat and take turns with the released CAP_WR_DONE notices. A stalled read
holds the drop back. The queue walk holds the planner for one cycle a request,
at most the pool cap, so other connections' jobs wait that long.

Throughput. The emitter cuts one chunk a cycle. A data chunk is one landing
cell, and a header area or a data digest takes a chunk of its own, so a 4 KiB
data PDU with both digests costs 66 chunks for 64.5 beats. The planner takes
one cycle a piece plus three a job, and a CapsuleResp is one piece.

======================================================  ==================  =============
figure (``make test``)                                  test                result
======================================================  ==================  =============
4 KiB C2HData, both digests, 4 connections, tx beats    tx_build_rate_data  0.936 a cycle
CapsuleResp with header digest, backlogged, PDUs        tx_build_rate_resp  0.665 a cycle
======================================================  ==================  =============

Fencing
-------

``ero_ctl`` runs every fence over one fence bus (``fence_cmd_t``: step and
connection) that reaches every unit, and each unit that takes part in a step
answers it with a one-cycle acknowledge on its own line (``FACK_*``).

Opening. A fatal event on any error port, or a FENCE write, sets the
connection's pending-mark bit, unless its fence is already open or complete or
the connection is disabled. A round-robin picker over the pending-mark bits
sends one ``FS_MARK`` a cycle, so faults raised by several units in one cycle
are never lost, and the bit moves to a pending-sequence vector. A FENCE
write's response waits until its mark has been sent. On the mark:

- ingress discards the connection's bytes, its input FIFO included, and sends
  a fence marker slice down the pipeline. Parse passes the marker and drops
  every slice of the connection behind it, but never a close. The marker sets
  parse's drop flag of the connection, the one a header fault sets, so every
  later slice is retired as discarded credit until the next enable;
- place stops picking the connection and drops its held completions;
- intake returns as CAP_FLUSHED every request of the connection whose last
  beat it takes after the mark;
- the scheduler takes the connection off its active list at its next visit,
  starts no job of it and drops its window credit as it arrives.

Sequence. A second picker takes one connection at a time from the
pending-sequence vector and runs the steps below. Each waits for the
acknowledges of its units. The steps are slow (the sweep alone is 1,024
cycles), and they run only after the connection has stopped. Other
connections lose a few cycles to the flush, the transmit drop and the sweep,
as the unit sections say. Because the steps run for one connection at a time,
a connection whose write responses or reads never return holds back the
completion of every later fence, though not their marks.

=============  ================  ===========================================================
step           acknowledged by   the unit acknowledges when
=============  ================  ===========================================================
FS_QUIESCE     place, intake     place: every pick of the connection has left its pipeline and
                                 every W beat it issued has been sent; intake: no request of
                                 the connection is partly received, its context write in
                                 progress is done and every ready event of the connection
                                 has reached the builder
FS_FLUSH       rx_buf            the fence marker has passed the buffer's input, no write or
                                 readable position of the connection is pending, both lists
                                 are freed up to their tail cells, and the freed cells have
                                 gone to the credit engine, which retires them without a
                                 grant
FS_SWEEP       place             the connection's write responses and extent fetches have
                                 returned, and one sweep of the context table has invalidated
                                 every context owned by a connection marked at its start
FS_TXDROP      sched, build      sched: the connection is off the active list and its window
                                 and deficit are zero; build: its queued requests are returned
                                 as CAP_FLUSHED and retired, its jobs have left (those not yet
                                 started on tx without sending), and its reads have returned
=============  ================  ===========================================================

Then the fence-complete entry is pushed into the fault FIFO and the
connection is FENCED. The fault FIFO is a RAM FIFO of ``CONNS`` entries, and
each connection has at most one entry, because disabling waits until it has
been popped.

Every unit keeps its own fenced bit of the connection from the mark to the
next enable, and the enable clears it together with the unit's other state of
the connection. The buffer reports each close flag once its credit engine has
applied it, and that report sets CLOSED in ``ero_ctl``, so a disable and a
new enable can't overtake a close still in the pipeline. ``ero_ctl`` refuses
every commit on a fenced connection but the disable, so no unit sees an enable
between a mark and the disable.

The disable is also refused while rxcr offers a grant of the connection
(REASON 9). The mode sequence registers rxcr valid and not ready, with the
connection, every cycle, and compares the copy with the commit's connection in
its check cycle. A grant offered and not taken stays offered, so the copy shows
a grant that still waits in the check cycle. The close report leaves the credit
engine five cycles after the close dropped the connection's queued grants, and
a closed connection gets no new grant. A grant that the copy does not show can
therefore never be offered before the next enable. A disable needs CLOSED
(REASON 6), so no grant of a disabled connection leaves rxcr, and the TCP
engine counts every grant before the disable's response to the closed life.

Digest-error counters sit in a one-read-one-write RAM, one word
per connection, and are incremented by read-modify-write from the error port
of parse, which raises at most one event a cycle. A register read of the
counters takes the read port in a cycle without an increment. The counter RAM
is not swept. A flag per connection, set by reset and by an enable, stands
for a zero word until the connection's first increment, so an enable needs no
write port.

RAMs
----

Every RAM sits behind ``ero_ram_sp`` (single port) or ``ero_ram_1r1w``
(one read, one write). Read data is valid one cycle after the address and
holds until the next read (``i_en`` or ``i_re``), so a reader may take the word
in any later cycle. A read of the address written in the same cycle returns
the old word. The ASAP7 mapping uses the platform's single-port fakeram macros
without write mask and the one-read-one-write fakeregfile.

The macros give no such hold. Their read data is valid only in the cycle after
an enabled read, and the platform's models drive X in every other cycle. The
wrapper of the macro build therefore captures the word in that cycle and
drives its output from the capture register afterwards, with the output mux
selected by a register (``ero_ram_hold``). That select is reset, so a word read
while the engine is in reset is not held, and no reader takes one. The project's macro models are as pessimistic (X, or an
inverted word under Verilator, in a cycle that does not follow a read), and
``make test`` runs the top on them (``top_random_macros``,
``top_tx_pdus_macros``).

Protocol models
---------------

``make model`` runs two Murphi models (rumur). The message model has two
connections, two contexts, one-bit generations, three peer records, one
firmware fence, one held completion and one extent fetch per connection, and a
transmit side that only drops its queue. It checks that data is placed only
through a context owned by the arriving connection at its generation, that no
write lands after its command completed or its context was invalidated, that a
completion never precedes its last write response, that no late writer can
make a context of a fenced connection valid, and that nothing deadlocks. It
found three faults in the plan, and the rules above carry their fixes: the
sweep waits for intake's acknowledge and the flush (a context write landing
after the sweep), the context is checked before every burst (a capsule
closing the context between two bursts), and a completion waits for the
context's extent fetches (a prefetch landing in a reused context). It leaves
out the close flag's path through the pipeline, the grant queue in front of
rxcr, the exception queue and a second fence, so it could not find the review
cases R4-01 to R4-05, which were found by reading the design.

The ingress model has two connections, segments of one or two beats, beats of
one or two slices, a three-beat input FIFO and the single-port state RAM. It
checks that every segment starts from the state its connection's previous
segment left. With the plan's rules a beat that takes two slices lets a
fetched state overwrite the next-state register. The fixed rule: a state read
is issued only while no other read is in flight and the next-state register is
empty or taken in the same cycle, for the oldest segment that has not started
and does not directly follow one of its own connection; a segment that
directly follows its own connection takes the working state, and one whose
connection is in the write-back register takes that value.

