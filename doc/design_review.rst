Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and read only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan added the R2 cases. Every case below held against the plan, and the fix
is in the specification. The last column names the test or run that covers
it. Where it says "planned", the test is in the test plan and has not run. A
named top-level test may still be failing; its state is in the known-issues
list of the test suite.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A windowless target connection keeps receiving C2HData and CapsuleResp
       requests. The request pool fills, wr stalls, and another connection's
       R2T request can't enter, so its host never sends data.
     - high
     - Per-connection pool cap. A request over it, or one that finds the pool
       full, comes back at once as a retry notice.
     - top tests retry and wr_flood (``make test``)
   * - DR-02
     - Small G and a 4 KiB C2HData: 170 bytes arrive, the window is spent and
       place waits for 512 bytes that never come.
     - high
     - The buffer flags a connection whose granted credit has all arrived, and
       place then issues what it has. Pool credit is granted on demand.
     - top test small_g (``make test``)
   * - DR-03
     - Back-to-back CapsuleResp: all 28 header and digest bytes are credited
       at parse while a 20-byte record is stored, so the connection grows past
       G + K.
     - high
     - Credit per PDU. The first header bytes, as many as the record header
       and descriptor, stay reserved until their cell is freed.
     - planned: credit scoreboard in every top test; rx_buf proof
   * - DR-04
     - One connection's payload read stalls, segments leave in job order, and
       every other connection's transmit stops.
     - high
     - Job table ordered per connection only, with per-connection caps on jobs,
       landing cells and read tags.
     - top tests tx_stall and host_stall_full (``make test``)
   * - DR-05
     - A rewritten tail cell waits in the write queue behind reads while the
       drain already counts its new bytes, so the drain reads the old cell.
     - high
     - A byte becomes readable only when its cell's write has issued.
     - rx_buf unit test (``make test``, rx_buf), tail-cell bank conflict case
   * - DR-06
     - A header split over three segments completes in a slice that must carry
       a descriptor and 59 data bytes, and a 68-byte SQE record never fits in a
       slice.
     - high
     - Parse builds up to 128 record bytes a cycle into a chunk FIFO that the
       buffer drains one chunk a cycle.
     - top tests split and boundaries (``make test``)
   * - DR-07
     - The last H2CData of an R2T has a bad data digest, but its last data byte
       already closed the context, so the completion reports success.
     - high
     - A context closes only when its completion leaves, after the trailer and
       the last write response; the completion carries the failed status.
     - top tests ddgst and err_ddgst (``make test``)
   * - DR-08
     - A fence releases the whole reservation, the bytes still in the TCP
       engine's window arrive and are credited again, and after re-enable the
       connection exceeds G + K.
     - high
     - Undelivered credit stays reserved through the fence and is retired by
       discarded bytes and the close flag, exactly once.
     - top test fence_window (``make test``); the credit proof of ``make
       formal`` (see the README)
   * - DR-09
     - A connection is fenced mid-burst, its cells go to another connection,
       and place writes that connection's bytes into the fenced one's buffer.
     - high
     - Ordered fence: a marker down the receive pipeline, place acknowledges
       after its issued beats, and only then the buffer flushes.
     - Murphi message model (``make model``); top test fence_burst (``make
       test``)
   * - DR-10
     - A burst of ICReqs overfills the exception queue and healthy connections
       are faulted, while fault reports need the same queue.
     - high
     - Raw PDUs wait in their connection's own buffer. Fault reports use a
       separate FIFO of one entry per connection.
     - top test icreq_burst (``make test``)
   * - DR-11
     - A fence leaves open contexts behind, and after the generation wraps a
       stale context is valid again.
     - high
     - The fence ends with one sweep that invalidates the fenced connection's
       contexts.
     - top test fence_ctx (``make test``)
   * - DR-12
     - 128 KiB PDUs over 1,448-byte segments: bursts cut mid-beat by the
       threshold cost about 25 W beats per 23-cycle segment.
     - high
     - Bursts are cut only at 64-byte host boundaries, except at a record's end.
     - top test rx_rate_full (``make test``), which misses the target
   * - DR-13
     - With 400-cycle write responses a stalled connection holds 8 of 32 write
       slots and the rest fall 25% short.
     - high
     - Per-connection write cap of 4 by default, and a stated latency limit of
       400 cycles.
     - top test host_stall_full (``make test``)
   * - DR-14
     - A read's last C2HData and its CapsuleResp in one segment: holding the
       capsule for all write responses puts it far beyond 24 cycles.
     - high
     - Only completions of commands that placed data are held, each for its own
       command's last write. Latency is counted from the later of the last byte
       and that write response.
     - top tests cqe and hold (``make test``); the limit is missed, see the
       known issues
   * - DR-15
     - Back-to-back CapsuleResp: a context close needs a read and a write of a
       single-port table, and cap carries one record a beat.
     - high
     - Check fields in a four-bank one-read-one-write array; two short records
       a beat on cap.
     - place and rx_ingress unit tests; top test rx_resp_rate_full (``make
       test``), which misses the target
   * - DR-16
     - A weight-1 connection lags by a quantum plus an MSS, over its 2% share.
     - high
     - Jobs never exceed the remaining deficit.
     - top tests tx_fair_full and tx_fair_short_full (``make test``); the
       scheduler's progress proof is not run in CI
   * - DR-17
     - A partly read head cell, a partly filled tail cell and an early successor
       pin three cells against one cell of slack.
     - high
     - Record credit freed a cell at a time, and the tail cell's bytes when the
       drain has read its list to the end, which rewinds the list to byte 0 of
       that cell; successors taken only when a cell fills.
     - rx_buf unit tests (tail credit phase, free cell count at each audit);
       credit proof
   * - DR-18
     - Three chained steps of a 64:1 PLEN select, an add and a compare miss the
       3 ns cycle.
     - medium
     - End offsets for all 64 start positions are computed off the loop.
     - ``make synth-unit UNIT=ero_rx_ingress``: the layout estimate meets 3.0 ns and the netlist misses by 57 ps (open)
   * - R2-1
     - Every connection holds K of pool credit after one large capsule, so a
       later connection's 1,092-byte Connect capsule can never arrive whole,
       and place emits capsules only whole.
     - high
     - Long control records leave in fragments as their bytes arrive, so any
       record drains within G.
     - planned: top test, pool exhausted by idle connections, then a large SQE
   * - R2-2
     - A C2HData request is returned as a retry, the CapsuleResp behind it is
       accepted, and the host completes the read before its data.
     - high
     - After a retry notice every later request of that connection is returned
       too, until one arrives marked RESTART.
     - top test retry (``make test``)
   * - R2-3
     - A PDU with PLEN below 8 ends inside its own common header, so ingress
       loops on one beat and all connections stop.
     - high
     - Ingress checks the layout once the common header is in and faults the
       connection (framing error), discarding its later bytes.
     - rx_ingress unit test (``make test``); top test plen0
   * - R2-4
     - After the fence sweep, a stalled extent fetch returns and overwrites a
       reused context, or intake sets up a context for the fenced connection.
     - high
     - Intake refuses new requests from the start of the fence and finishes
       its context write; place waits for extent fetches before the sweep.
     - Murphi message model (``make model``), which also found that the sweep must wait for intake and the flush; top fence test planned
   * - R2-5
     - After a normal close, records still drained top the connection up
       again, and the credit is never returned.
     - high
     - After the close flag, freed credit goes back to the share or pool with
       no new grant until the connection is enabled again.
     - planned: rx_buf unit test, close then drain
   * - R2-6
     - A CapsuleResp of a command without data waits behind another command's
       data, blocked at the write cap, and misses 24 cycles.
     - high
     - Control records have their own list per connection, drained while data
       is blocked. A response waits only for its own command's data.
     - place unit test (phase own_hold) and top test hold (``make test``)

Transmit design and capsule latency
-----------------------------------

The transmit sections of the architecture and the capsule latency plan were
reviewed the same way once they were written, by a reviewer who read only the
requirements, the plan and the specification. The R3 cases below were found
there, and each was checked against the design.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-01
     - A CAP_RETRY of a later request counts as a later notice, so the queue
       logic reuses the payload of an earlier accepted request that has not
       been read yet, and wrong data leaves with a good digest.
     - high
     - Payload is released only by a CAP_WR_DONE of the request or of a later
       request of the connection. Retry and flush notices release none.
     - specification only; no test overwrites released payload
   * - R3-02
     - Back-to-back one-beat requests take wr in every cycle, so retires
       never get intake's state RAM, the pool never frees and transmit stops.
     - high
     - A retire that has waited 8 cycles, or four waiting retires, hold wr
       ready low for one cycle.
     - assertion a_retire_taken in every test; no directed test at the pool
       limit yet
   * - R3-03
     - A retire in the cycle after a header of the same connection reads a
       stale count, and a retry flag read stale lets a later request pass a
       returned one.
     - high
     - Header verdicts and retires share one read-modify-write stage, and the
       previous write of the same connection is forwarded into the read.
     - intake assertions in every test; tx_build unit test
   * - R3-04
     - A ready event for a connection whose job is still in the planner
       appends to a stale copy of its state, and the request is lost.
     - medium
     - An event waits while the planner holds its connection and then takes
       the planner's written-back state.
     - tx_build unit test (random)
   * - R3-05
     - A connection's last planned job has left and its slot is reused, so a
       new job is chained behind itself or behind another connection's job.
     - medium
     - A new job links to the last planned job only while that slot is valid,
       of the same connection and not leaving.
     - assertion a_chain_same_connection in every test
   * - R3-06
     - Jobs that end early at a job cap or at a digest leave a deficit of a
       few bytes, so the scheduler either issues empty jobs for ever or lets
       the deficit grow without bound.
     - high
     - A job cut by its own limits goes on in a new slot within the same
       grant, and jobs leave oldest first.
     - top tests tx_fair_full and tx_fair_short_full (``make test``)
   * - R3-07
     - A window of 1 to 4 bytes before a digest can never be used, so the
       connection stays active and costs a decision every round.
     - medium
     - A segment may end anywhere, a digest included. A digest whose region
       closed in an earlier segment comes from a per-connection store.
     - top test tx_window_tiny, tx_build unit test window_tiny (``make
       test``)
   * - R3-08
     - With the reset pool cap of 64, eight stalled connections fill the
       512-entry pool and every other connection's R2T is returned.
     - high
     - The last 128 free entries go only to connections holding fewer than
       four requests.
     - top test pool_windowless_full (``make test``)
   * - R3-09
     - A payload read with an error response is landed and sent with a
       correct digest.
     - high
     - A read error poisons its job, which never leaves, so only its
       connection stops. The error is logged as fatal.
     - assertion a_poisoned_stays; tx_build unit test fence and top test
       err_axi_read inject read errors
   * - R3-10
     - Four connections with stalled reads take every landing cell and tag,
       and all transmit stops.
     - low
     - Isolation is stated for up to three stalled connections (per-
       connection caps of 16 jobs, a quarter of the cells and 16 reads).
     - top test tx_stall with one stalled connection
   * - R3-11
     - Partly allocated jobs can hold every landing cell and deadlock.
     - low
     - Reads are issued in planning order, and each job takes its tag and all
       its cells before the next.
     - tx_build unit test small (small landing buffer)
   * - R3-12
     - Under data load a capsule's cell write waits without bound behind
       drain reads of its bank.
     - high
     - A control cell write, the oldest queued write and a pending read-back
       claim their bank ahead of a drain read.
     - rx_buf unit test rx_buf_latency, with drain reads forced onto the
       capsule's bank
   * - R3-13
     - A status-free control read that ends at a cell boundary leaves part of
       a cap beat, so place would need a residue store per connection.
     - medium
     - The control ready bit counts whole records, or whole cap beats of a
       long record.
     - rx_buf unit test (status-free reads)
   * - R3-14
     - A long capsule fragment of one connection holds a short capsule of
       another for up to 16 cycles.
     - medium
     - Fragments are at most five beats.
     - capsule latency rows of the top tests; the wait is not yet in the
       budget
   * - R3-15
     - The outcome of a mode write during a request cannot be seen at the
       ports.
     - low
     - The specification gives the edges and leaves the rest free, per PDU.
     - top test tx_modes (``make test``)
   * - R3-16
     - A maximum H2C data size of 0 is accepted at enable.
     - low
     - A commit refuses sizes under 4,096 or not whole dwords.
     - register test planned

Fencing
-------

The fencing design (the fence bus, its steps and the registers) was read by a
reviewer who had no part in it, against the requirements, the interface and
the unit sections of this document, without the RTL. The cases below are the
faults shown. The wording of the interface's "Fencing" section was also
tightened where a rule could not be checked at the ports.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R4-01
     - The host never answers connection A's writes. A's fence waits at the
       sweep for ever, and a later fault of B never completes, because the
       steps run for one connection at a time, so B can't be disabled.
     - high
     - None in this release. Marks are never held up, so B stops at once and
       the other connections keep running. Only the completion of later
       fences waits. Listed as a known issue.
     - none
   * - R4-02
     - A raw record of C is half written into the exception queue when C is
       fenced. Its place is never freed and, at the head, blocks every
       connection's raw records.
     - high
     - The exception queue drops the connection's open record at the mark and
       discards its later beats until the next enable.
     - top test fence_raw
   * - R4-03
     - CLOSED is set when the close is taken on rx, 20 to 30 cycles before the
       close reaches the credit engine. A fast disable and enable lets the
       old close retire the new grant of G.
     - high
     - CLOSED is set from the buffer's report that its credit engine has
       written the close back.
     - top tests fence_window and fence_idle (the race itself is not forced)
   * - R4-04
     - A grant of C waits on rxcr while the TCP engine holds ready low, and
       leaves after C's fence, disable and re-enable, so the TCP engine holds
       more than G + K.
     - high
     - The close drops C's queued grants but the one offered on rxcr, which
       stays reserved. C's next mode commit retires it if it has left, and
       otherwise counts it toward the new G.
     - rx_buf unit tests (grant across a new enable); top test grant_reenable;
       credit proof (kept grant properties)
   * - R4-05
     - Beat 0 of C's R2T request is taken before the mark and beat 1 long
       after the fence. Intake writes a valid context owned by C after the
       sweep.
     - high
     - Intake decides a request at its last beat, and FS_QUIESCE waits while a
       request of the connection is partly received.
     - tx_build unit test fence_intake, top test fence_ctx
   * - R4-06
     - A slice holds a CapsuleResp with a bad header digest and a good one
       behind it. Parse faults C but passes the second CQE and about a
       kilobyte of queued bytes before the marker arrives.
     - high
     - None needed. Parse's piece walk drops every later piece of the slice from
       the faulting header on, and the marker sets the same drop flag.
     - top tests fault_hdr, fault_hdgst
   * - R4-07
     - The stated bound of about 1,200 cycles a fence misses the flush, the
       transmit drop and the serial order of fences.
     - medium
     - The interface gives a formula per fence and says that fences complete
       one at a time.
     - top test fence_many (figure)
   * - R4-08
     - A fault raised by place or by a read error has no PDU after which bytes
       are discarded, and a later capsule of the connection can reach cap
       before the fault.
     - medium
     - The discard rule after a PDU holds for faults of ingress and parse.
       For the others, PDUs taken before CONN_STATUS.FENCING reads set may
       pass.
     - top test fault_foreign
   * - R4-09
     - A record valid on cap at the mark leaves after 64 cycles when cap is
       held, and a fault's mark can wait behind other marks.
     - medium
     - The bound counts cycles in which cap was ready, and the mark follows
       the event by at most the marks waiting plus two cycles.
     - place unit test (fence phases)
   * - R4-10
     - A segment cut before the mark starts on tx after the FENCE response,
       against the rule that no new segment is sent.
     - medium
     - A segment of the connection starts only within the first 227 beats
       on tx from the mark, behind the output FIFO, the chunks in flight and
       the pieces the emitter already holds. A started segment is finished.
     - tx_build unit test fence, top test fence_tx
   * - R4-11
     - A FENCE write lands while an enable commit is still applied, so a unit
       sees the mark before its enable and clears it again. A commit that
       keeps ENABLE set rewrites a fenced connection's entry.
     - medium
     - ero_ctl takes one write at a time and answers a mode command only when it
       has finished, so a FENCE write waits for it. A commit that keeps ENABLE
       set on a fenced connection is refused (REASON 8).
     - register tests regs_fields, fence_idle
   * - R4-12
     - Parse's hold table keeps entries of a connection across a fence and
       re-enable, so a CQE of the new association can be held on other
       commands' data.
     - medium
     - None in this release. Listed as a known issue.
     - none
   * - R4-13
     - A CAP_SQE cut by a fence after its first fragment never gets its last
       fragment.
     - medium
     - The interface states it, and the queue logic drops the record when
       firmware reports the connection fenced.
     - none
   * - R4-14
     - The drop walk, the emitter's cuts of dropped jobs and the sweep take
       cycles from other connections, against a claim that fences cost them
       nothing.
     - low
     - The costs are stated in the unit sections.
     - none

List rewind and the kept grant
------------------------------

The list rewind and the rxcr grant kept at a close were read by a reviewer who
had no part in them, against the interface and the receive buffer section of
this document, without the RTL. Each case was then checked against the RTL.
The rates below are from seed 1 of the named tests, against the buffer
without the rewind.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R5-01
     - A 4,096-byte grant of C is kept on rxcr through C's close, fence and
       disable. C is enabled again with G = 128 while it waits, so the enable
       grants nothing and C holds 4,096 against G + K = 128, and the pool
       lacks what GUAR_FREE counts as free.
     - high
     - The close retires the offered grant's bytes with the rest of C's
       outstanding credit, so the grant counts toward no life. A disable is
       refused (REASON 9) while a grant of C waits on rxcr, and firmware
       retries it, so no grant of C leaves between the disable and the next
       enable.
     - rx_buf_kept_grant unit test; top tests top_kept_grant,
       top_kept_grant_full; credit proof (kept grant properties)
   * - R5-02
     - A report waits while C's list moves on, its cell is freed and taken
       again as the same list's tail with the same fill. The rewind then
       overwrites unread bytes and frees them twice.
     - high
     - The report carries the stream position where the read ends, and the
       list is rewound only when its position equals it.
     - rx_buf_write unit test (the cell is taken again while the report
       waits); rx_buf unit tests (tail credit phase)
   * - R5-03
     - A report enters the write pipeline right behind C's close and frees
       the tail bytes the close already released.
     - high
     - None needed for the close. The close and the marker set a stop bit in
       the tail word as they leave the fill stage, and the report, decided in
       the fill stage, sees it through the forwarding of that word. The list
       reset of the next enable waits until every report queued when it
       arrived has left, so it can't clear the bit ahead of such a report. A
       report that arrives after the reset finds the fill at zero.
     - rx_buf_write unit test (a report queued ahead of a list reset, and one
       behind it)
   * - R5-04
     - While another connection sends a chunk every cycle, a report waits
       without bound, and so does a fence flush behind it.
     - medium
     - None needed. The oldest report goes ahead of chunks after 15 cycles,
       and every report once four wait. The input queue absorbs the cycle
       that such a report takes.
     - rx_buf_write unit test (a report under back-to-back chunks of other
       connections, in a run shorter and one longer than 15 cycles)
   * - R5-05
     - Reports take write-side cycles from chunks, estimated at up to 4% of
       the rx rate at full load.
     - medium
     - None. The reports' cycles cost no measured rate. With reports kept to
       cycles without a chunk, rx_rate_full gave the same 16,744 beats in
       29,086 cycles (seed 1). The rate moved from 0.5779 to 0.5757 beats a
       cycle with the credit that the rewind frees. It gave 0.5777 when the
       rewind freed no bytes, and the run with the rewind has 8,602 grants and
       5,401 segments against 8,191 and 5,263 without it. rx_resp_rate_full
       moved from 0.777 to 0.983 responses a cycle, because credit is no
       longer held in drained tail cells.
     - top tests rx_rate_full, rx_resp_rate_full (figures), both run on the
       release RTL and on copies changed as stated
   * - R5-06
     - The TCP engine can't tell when the next mode commit samples the kept
       grant, so a grant that leaves around the enable may be counted in two
       lives.
     - medium
     - No commit samples the grant. The close retires it, and the disable is
       refused while it waits, so every grant of C that leaves rxcr before the
       response to the accepted disable belongs to the closed life, and every
       later one to the next enable.
     - rx_buf_kept_grant unit test; top tests top_kept_grant,
       top_kept_grant_full
   * - R5-07
     - A read drains its list while eight reports are open.
     - low
     - None needed. A request is loaded only while the answer queue has room
       for its report and the one before.
     - rx_buf unit tests (assertions)
   * - R5-08
     - A grant joins the entry offered on rxcr and changes it while valid.
     - low
     - None needed. A grant joins only the queue's newest entry, when it is
       of the same connection and the queue holds at least two, so never the
       head.
     - rx_buf unit tests (rxcr stability assertion)
   * - R5-09
     - The idle bound of at least G fails while part of the enable grant is
       owed.
     - low
     - The interface states the bound once the enable grant is given in full.
     - none

Refused disable and list reset order
------------------------------------

The refused disable behind a waiting rxcr grant (REASON 9) and the list reset
that waits for the drained-end reports queued before it were read by a
reviewer who had no part in them, against the interface and the receive
buffer and fencing sections of this document, without the RTL. The reviewer
also worked, without finding a fault: a commit keeping ENABLE on a closed
connection that is not fenced, a close while the enable's grant is partly
given, two closes with rxcr held low, a close in the cycle the head grant is
taken, a reset while a grant waits, long retries of the disable, GUAR_FREE and
the sum rule across the disable, an enable right after a retried disable, a
report that meets a close, flush, disable and enable of its connection, a
report and a chunk of one list in one cycle, and a full answer queue. Rows
R6-10 and R6-11 were found later, while the rate and the credit engine were
measured and read, and R6-12 by a unit test of the buffer. None of the three
has had such a review.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R6-01
     - C's grant of G leaves rxcr, the engine is reset, and C is enabled again
       with the same G. The interface named only the disable's response as
       the end of a life on rxcr, so a TCP engine that keeps its window across
       the reset holds 2G.
     - medium
     - The interface says that a reset ends every connection's life on rxcr
       and txcr.
     - none (a rule for the TCP engine)
   * - R6-02
     - C's grant waits on rxcr when C's close arrives, and W waits for pool
       bytes. The design grants W from C's retired bytes, while the interface
       said that C still held the waiting grant.
     - low
     - The interface says that the bytes return when the close reaches the
       buffer.
     - top test kept_grant
   * - R6-03
     - The join rule as written let a grant join the head of the rxcr queue
       when the head was the newest entry of its connection.
     - low
     - The text now says that a grant joins only the newest entry, which the
       RTL already did.
     - rx_buf unit tests (rxcr stability assertion)
   * - R6-04
     - 16 connections send back to back at one beat a cycle, so the write
       side has no cycle without a chunk, while C (G 128, K 0) receives a
       short capsule every 100 cycles. Each of C's reports is forced after 15
       cycles and, once the queues before the buffer are full, costs one rx
       beat.
     - low
     - None. It is listed as a known issue with its estimate (one beat for
       each list read to its end inside a cell, while rx runs at one beat a
       cycle).
     - none
   * - R6-05
     - The fix column of R4-04 and the README still described the mode
       commit that sampled the kept grant.
     - low
     - Both rewritten.
     - none
   * - R6-06
     - rxcr ready is held low and the grant queue holds more than eight
       entries. Close and drain events wait for room, so CLOSED and the fence
       completion wait for rxcr.
     - low
     - None. The interface gives the fence's stop time with rxcr ready too.
     - none
   * - R6-10
     - A list rewind frees the read bytes of a tail cell, and the engine
       grants them at once, alone. A TCP engine that sends whatever credit
       allows turns each such grant into a short segment. With the rewind,
       rx_rate_full fell from 0.5779 to 0.5757 beats a cycle (seed 1).
     - medium
     - None in this release. Holding grants under a cell while all granted
       bytes had arrived gave 0.5789 (seed 1, within the spread between
       seeds), but it let place end a burst inside a block before the
       connection's last granted byte, against the burst rule, and was taken
       out. Listed as a known issue.
     - top test rx_rate_full (floor 0.5779, fails and is listed);
       latency_full caught the held-grant burst end
   * - R6-11
     - Four list resets wait in the credit engine's reset queue, so it takes
       no event. The write side takes a reset only as its pipeline advances,
       and its last stage holds an event that needs room in the full chunk
       queue, so nothing moves.
     - high
     - Only a configuration write, the one event that queues a reset, waits
       for room in the reset queue.
     - unit test rx_buf_reset_flood_full (the reset queue fills while rxcr
       is held low; it hangs without the fix)
   * - R6-12
     - rxcr is held low under traffic while a burst of enables and disables
       is committed. Grants back up, the write side stalls, list resets fill
       the reset queue and configuration writes wait for it (R6-11). The
       buffer's queue of four configuration writes fills, and the next write
       is lost because the configuration port has no ready. Its enable never
       grants and a later close is never reported.
     - high
     - The buffer gives a registered ready for its configuration queue, and
       the mode commit waits for it before its checks, so the response of
       the MODE_CMD write comes later. Commits also wait for init-done.
     - unit test rx_buf_reset_flood_full (seeds 1 and 5 fill the queue)

All-arrived flag and the readable end
-------------------------------------

The all-arrived flag now carries the list positions it refers to (see the
receive buffer in the architecture). The change was read by a reviewer who had
no part in it, against the interface and the receive buffer and place sections
of this document, without the RTL. The reviewer also worked, without finding a
fault: the wrap of the stream positions, an enable that grants nothing, a
merged arrival and free, the status port's two cycles, a rewind report, a
fence, flush, disable and enable, and the cut of a burst at an older arrived
end. R7-05 was found by the unit test of the flag.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R7-01
     - Under the 256-connection load a grant leaves rxcr before the bytes of
       the previous one have arrived. The message that raises the flag once
       all have arrived reaches the ready logic while the data list's readable
       end is still 256 bytes short, and place ends a burst inside a block at
       a byte that was never the last granted byte with all credit arrived.
     - medium
     - Each chunk event carries the sum of the two lists' write positions
       after its chunk, and the message that raises the flag keeps it. The
       flag counts only while the two readable positions add up to it.
     - top test burst_ends_full, unit test rx_buf_arrived, the status check
       in every rx_buf unit phase, top test wr_cap seed 9
   * - R7-02
     - A target connection with G 512 and K 0 holds the last 416 bytes of an
       H2CData (need 512) when a CapsuleCmd with in-capsule data runs out of
       credit 32 bytes into its second control cell. If that cell were written
       only when it fills or the record ends, the readable sum would never
       reach the arrived end, and the connection would stop.
     - none
     - None needed. The write side also writes a partly filled tail cell when
       the run of chunks of its list ends, at a close and at a fence, so once
       nothing more can arrive every list is readable to its write position.
       The architecture now says so.
     - top test capsule_credit (credit that runs out inside the SQE, the
       in-capsule data or a raw record at G 128, 256 and 512, and a close
       that cuts such a capsule)
   * - R7-03
     - A grant lowers the flag, but its message waits behind other messages
       while bytes of the grant become readable, so the flag is still set with
       an older arrived end.
     - low
     - None needed. The readable sum has passed the arrived end, so the flag
       does not count. An assertion in the ready logic checks that no readable
       position passes the arrived end while the flag is set, which holds while
       the message path is shorter than the path of the granted bytes.
     - assertion a_readable_within_arrived in every rx_buf and top test
   * - R7-04
     - An enable finds the pool empty and grants nothing, so the flag stays
       set from the previous life.
     - low
     - None needed. Nothing has arrived since, so the readable positions still
       add up to the arrived end of that life, and the first grant lowers the
       flag.
     - none
   * - R7-05
     - Other connections send short control records at one a cycle. The ready
       logic serves control readable events ahead of data ones, so a data
       list's last bytes stay unreadable while the records keep coming, and
       the connection's all-arrived flag does not count until they stop.
     - low
     - None. Control events go first for capsule latency, and such a run of
       records takes all of rx, so no data arrives meanwhile. Listed in the
       known issues.
     - unit test rx_buf_arrived stops its record load 8 to 80 cycles after
       the last chunk

Configuration ready and the commit wait
---------------------------------------

The configuration ready of the receive buffer and the mode commit that waits
for it (R6-12) were read by a reviewer who had no part in them, against the
interface and the credit engine, reset and fencing sections of this document,
without the RTL. The reviewer also worked, without finding a fault: the room
left at the write, the spacing of configuration writes, a refused disable
(REASON 9) retried while rxcr is held low, a write to another register while a
commit waits, a close or fence of the connection during the wait, a reset
during the wait, the init sweep, and a long run of enables and disables. None
of the faults below has a fix yet. R8-01 was possible before the wait as well,
since the configuration queue already held writes after their response.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R8-01
     - rxcr is held low and C's enable waits in the buffer's configuration
       queue after its response. Firmware fences C, and the marker sets C's
       marker bit before the enable is taken. The enable waits for the marker
       event and then clears the bit with its list reset, so C's flush waits
       for ever, and every later fence with it. A close of C sent at once by
       the TCP engine goes ahead of the enable in the same way, and G is then
       granted after CLOSED and never retired.
     - high
     - None yet. A commit that ended only once the buffer has applied its
       write and the write side has taken the list reset would close it, at
       the cost of every commit waiting while rxcr is held low. Listed in the
       known issues.
     - top tests commit_fence_full, commit_close_full and
       commit_fence_alone_full fill the queue and then fence or close the
       connection, and pass: the marker or
       close waits behind the streams in the stalled write side, and the
       enable is taken first, so the case is not reached
   * - R8-02
     - A commit waits for rxcr, and every register write waits behind its
       response. ERR_POP can't be written, so the error log fills and later
       reports are dropped, and a FENCE write waits as long as rxcr.
     - medium
     - None yet. The MODE_CMD write would be answered at once and BUSY
       polled, with writes to the mode registers waiting while BUSY and FENCE
       only from the check to the end of the command. Listed in the known
       issues.
     - none (found by reading the documents)
   * - R8-03
     - A fatal event of C in the cycle after the check of a commit that keeps
       ENABLE set marks C, and the new modes reach the units after the mark.
     - low
     - None yet. REASON 8 would be tested again in the write cycle.
     - none
   * - R8-04
     - An enable written right after reset, or after rxcr has filled the
       configuration queue, is granted later than 48 cycles after its
       MODE_CMD write. No document gives the cycles from that write to the
       configuration write.
     - low
     - None yet. The bound holds from a commit that finds INIT_DONE set and
       the queue with room.
     - none
   * - R8-05
     - A reset while a commit waits leaves its MODE_CMD write without a
       response, which the interface does not state.
     - low
     - None yet.
     - none
