// TRAFFIC
class ero_traffic;
  ero_random rng;
  longint unsigned buffer_base = 64'h10_0000_0000;
  longint unsigned buffer_stride = 64'h10_0000;  // host space of one command
  int unsigned length_max = 12000;
  int unsigned pdu_max = 4096;
  int unsigned extents_max = 3;
  int unsigned success_percent = 50;  // closed by SUCCESS rather than a CapsuleResp

  function new(ero_random rng);
    this.rng = rng;
  endfunction

  // Buffers of one command, cut into extents at random
  function void add_extents(ero_work_request request, int unsigned index, int unsigned length);
    int unsigned count = rng.range(1, extents_max);
    int unsigned left = length;
    for (int unsigned e = 0; e < count && left != 0; e++) begin
      int unsigned piece = (e == count - 1) ? left : rng.range(1, left);
      longint unsigned address = buffer_base + 64'(index) * buffer_stride
          + 64'(e) * (buffer_stride / 4) + 64'(rng.range(
          0, 4095
      ));
      if (e < INLINE_EXTENTS_MAX) request.add_inline_extent(address, piece);
      else request.add_list_extent(address, piece);
      left -= piece;
    end
  endfunction

  // Initiator read: a CapsuleCmd with a context, answered by C2HData and
  // closed by SUCCESS or by a CapsuleResp
  function void initiator_read(int unsigned conn, int unsigned index, ero_conn_mode mode,
                               output ero_work_request request, ref ero_pdu pdus[$]);
    bit [15:0] cid = {4'(rng.range(0, 15)), 12'(index)};
    int unsigned length = rng.range(1, length_max);
    int unsigned offset = 0;
    bit use_success = rng.chance(success_percent);

    request = new(WR_CAPSULE_CMD);
    request.conn = conn;
    request.context_setup = 1'b1;
    request.cccid = cid;
    request.data_len = length;
    request.cookie = {32'(conn), 32'(index)};
    foreach (request.sqe[i]) request.sqe[i] = rng.next_byte();
    {request.sqe[3], request.sqe[2]} = cid;
    add_extents(request, index, length);

    while (offset < length) begin
      int unsigned size = rng.range(1, pdu_max);
      ero_pdu pdu = new(PDU_C2H_DATA);
      if (size > length - offset) size = length - offset;
      pdu.header_digest = mode.hdgst;
      pdu.data_digest = mode.ddgst;
      pdu.alignment = mode.rx_alignment();
      pdu.cccid = cid;
      pdu.offset = offset;
      rng.fill(pdu.data, size);
      offset += size;
      pdu.last_pdu = offset == length;
      pdu.success  = pdu.last_pdu && use_success;
      pdus.push_back(pdu);
    end
    if (!use_success) begin
      ero_pdu response = new(PDU_CAPSULE_RESP);
      response.header_digest = mode.hdgst;
      foreach (response.cqe[i]) response.cqe[i] = rng.next_byte();
      response.set_command_id(cid);
      pdus.push_back(response);
    end
  endfunction
endclass

// PDU LAYOUT OF A BYTE STREAM
// Where each PDU of a well-formed stream starts, where its header and header
// digest end, and where it ends, read from the common headers alone
class ero_pdu_span;
  byte unsigned pdu_type;
  longint unsigned start;
  longint unsigned header_end;  // after the header digest, when there is one
  longint unsigned finish;
endclass

function automatic void pdu_spans(const ref byte unsigned bytes[$], input longint unsigned base,
                                  ref ero_pdu_span spans[$]);
  longint unsigned at = 0;
  while (at + 64'(COMMON_HEADER_BYTES) <= 64'(bytes.size())) begin
    ero_pdu_span span = new();
    int unsigned start = 32'(at);
    int unsigned digest = ((bytes[start+CH_FLAGS] & HDGSTF_MASK) != 0) ? DIGEST_BYTES : 0;
    longint unsigned plen = 64'(get_le32(bytes, start + CH_PLEN));
    span.pdu_type = bytes[start+CH_TYPE];
    span.start = base + at;
    span.header_end = span.start + 64'(bytes[start+CH_HLEN]) + 64'(digest);
    span.finish = span.start + plen;
    spans.push_back(span);
    if (plen == 0) break;
    at += plen;
  end
endfunction

// SEGMENT PLANS
// Cuts a stream into segments of mostly one beat or less. A share of the
// headers is cut twice between its first byte and the end of its header
// digest, so it and its digest arrive in three segments.
class ero_segment_plan;
  ero_random rng;
  int unsigned split_percent = 40;  // headers cut in three segments
  int unsigned beat_percent = 50;  // segments of 1 to 64 bytes
  int unsigned whole_percent = 25;  // of one to four whole beats, the rest up to long_max
  int unsigned long_max = 400;
  int unsigned header_splits[byte unsigned];  // by PDU type

  function new(ero_random rng);
    this.rng = rng;
  endfunction

  function void plan(const ref ero_pdu_span spans[$], input longint unsigned total,
                     ref int unsigned cuts[$]);
    longint unsigned points[$];
    longint unsigned at = 0;
    int unsigned next = 0;

    foreach (spans[i]) begin
      longint unsigned span = spans[i].header_end - spans[i].start;
      longint unsigned first;
      longint unsigned second;
      if (span < 3 || !rng.chance(split_percent)) continue;
      first  = spans[i].start + rng.range64(1, span - 2);
      second = rng.range64(first + 1, spans[i].header_end - 1);
      points.push_back(first);
      points.push_back(second);
      if (!header_splits.exists(spans[i].pdu_type)) header_splits[spans[i].pdu_type] = 0;
      header_splits[spans[i].pdu_type]++;
    end

    while (at < total) begin
      int unsigned pick = rng.range(0, 99);
      longint unsigned size;
      longint unsigned stop;
      if (pick < beat_percent) size = rng.range64(1, 64'(BEAT_BYTES));
      else if (pick < beat_percent + whole_percent) size = 64'(BEAT_BYTES) * rng.range64(1, 4);
      else size = rng.range64(64'(BEAT_BYTES) + 1, 64'(long_max));
      stop = at + size;
      while (next < points.size() && points[next] <= at) next++;
      if (next < points.size() && points[next] < stop) stop = points[next];
      if (stop > total) stop = total;
      cuts.push_back(32'(stop - at));
      at = stop;
    end
  endfunction
endclass
