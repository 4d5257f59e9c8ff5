// CAPSULE RECORDS
function automatic int unsigned cap_short_length(cap_type_e rtype);
  case (rtype)
    CAP_CQE, CAP_R2T: return 16;
    CAP_C2H_DONE: return 2;
    CAP_H2C_DONE: return 8;
    CAP_WR_DONE, CAP_RETRY, CAP_FLUSHED: return NOTICE_BYTES;
    default: return 0;
  endcase
endfunction

class ero_cap_record;
  int unsigned conn;
  cap_type_e rtype;
  bit [3:0] status;
  byte unsigned bytes[$];
  longint unsigned first_cycle;  // first beat on cap
  longint unsigned cycle;  // last beat on cap

  // Expectation only
  bit completion;  // matched by command, not by order
  bit [15:0] key;  // CID, TTAG or cookie low bits of the command
  int command = -1;  // index into the model's commands
  longint unsigned due;  // cycle the PDU's last byte was accepted

  function string describe();
    return $sformatf("%s conn=%0d status=%h bytes=%0d", rtype.name(), conn, status, bytes.size());
  endfunction

  // Empty when equal
  function string diff(ero_cap_record other);
    if (other == null) return "missing record";
    if (conn != other.conn || rtype != other.rtype)
      return $sformatf("%s against %s", describe(), other.describe());
    if (status != other.status)
      return $sformatf("%s status %h, expected %h", rtype.name(), other.status, status);
    if (bytes.size() != other.bytes.size()) begin
      int unsigned same = 0;
      while (same < bytes.size() && same < other.bytes.size() && bytes[same] == other.bytes[same])
      same++;
      return $sformatf(
          "%s of %0d bytes, expected %0d, the first %0d bytes equal",
          rtype.name(),
          other.bytes.size(),
          bytes.size(),
          same
      );
    end
    foreach (bytes[i])
    if (bytes[i] != other.bytes[i])
      return $sformatf(
          "%s byte %0d is %02h, expected %02h", rtype.name(), i, other.bytes[i], bytes[i]
      );
    return "";
  endfunction
endclass

// Turns cap beats into records and checks the packing rules of the port
class ero_cap_assembler;
  localparam int unsigned FRAGMENT_BEATS = 5;  // longest CAP_SQE fragment

  ero_cap_record open[int unsigned];  // long record in progress by connection
  ero_cap_record in_packet;  // long record whose fragment is mid-packet
  cap_rec_t fragment_head;  // descriptor on the first beat of that fragment
  int unsigned fragment_beats;
  bit fragment_flagged;  // its descriptor change is already reported
  int unsigned errors;
  longint unsigned descriptor_errors;  // fragments whose descriptor changed between beats
  longint unsigned long_fragments;  // fragments over FRAGMENT_BEATS
  longint unsigned fragments;
  longint unsigned beats;
  longint unsigned short_records;
  longint unsigned shared_beats;  // beats with two records

  local function void fail(string text);
    errors++;
    $error("cap stream: %s", text);
  endfunction

  local function void take_short(ero_beat beat, cap_rec_t descriptor, int unsigned half,
                                 longint unsigned cycle, ref ero_cap_record done[$]);
    ero_cap_record record = new();
    int unsigned base = half * CAP_SHORT_BYTES;
    int unsigned length = cap_short_length(descriptor.rtype);
    bit ended = 1'b0;

    record.conn = 32'(descriptor.conn);
    record.rtype = descriptor.rtype;
    record.status = descriptor.status;
    record.first_cycle = cycle;
    record.cycle = cycle;
    if (length == 0) fail($sformatf("short record of type %s", descriptor.rtype.name()));
    if (!descriptor.first || !descriptor.last)
      fail($sformatf("%s in half %0d without first and last", descriptor.rtype.name(), half));
    for (int unsigned lane = base; lane < base + CAP_SHORT_BYTES; lane++) begin
      if (!beat.keep[lane]) ended = 1'b1;
      else if (ended) fail($sformatf("tkeep of half %0d not contiguous", half));
      else record.bytes.push_back(beat.data[8*lane+:8]);
    end
    if (record.bytes.size() != length)
      fail($sformatf(
           "%s with %0d bytes kept, expected %0d",
           descriptor.rtype.name(),
           record.bytes.size(),
           length
           ));
    done.push_back(record);
    short_records++;
  endfunction

  // First and last hold on every beat of a fragment, and so does the status on a record's last
  // fragment, because the queue logic may read the descriptor of a fragment's first beat only
  local function void check_descriptor(cap_rec_t descriptor);
    bit ends = fragment_head.last || descriptor.last;
    if (fragment_flagged) return;
    if (descriptor.first == fragment_head.first && descriptor.last == fragment_head.last
        && (!ends || descriptor.status == fragment_head.status))
      return;
    fragment_flagged = 1'b1;
    descriptor_errors++;
    fail($sformatf(
         "CAP_SQE of connection %0d: beat %0d of a fragment has first %0d last %0d status %h, %s",
         descriptor.conn,
         fragment_beats,
         descriptor.first,
         descriptor.last,
         descriptor.status,
         $sformatf(
             "its first beat first %0d last %0d status %h",
             fragment_head.first,
             fragment_head.last,
             fragment_head.status
         )
         ));
  endfunction

  // Records completed by this beat go to done
  function void add(ero_beat beat, longint unsigned cycle, ref ero_cap_record done[$]);
    cap_user_t   user = cap_user_t'(beat.user[$bits(cap_user_t)-1:0]);
    int unsigned conn = 32'(user.rec0.conn);
    beats++;

    if (!user.rec0.valid) begin
      fail("beat without record 0");
      return;
    end

    // Long record fragment
    if (user.rec0.rtype == CAP_SQE) begin
      ero_cap_record record;
      int unsigned   count = beat.byte_count();
      if (user.rec1.valid) fail("record 1 beside a long record");
      if (!beat.keep_contiguous()) fail("tkeep of a long record not contiguous");
      if (!beat.last && count != BEAT_BYTES) fail("partial beat inside a long record fragment");
      if (in_packet != null && in_packet.conn != conn)
        fail($sformatf("connection changed from %0d to %0d inside a fragment", in_packet.conn, conn
             ));
      if (in_packet == null) begin
        // A record that lost its last fragment is taken as it is, so the next one stays whole
        if (open.exists(conn) && user.rec0.first) begin
          fail($sformatf(
               "first set on a later fragment, connection %0d, whose open %0d-byte record %s",
               conn,
               open[conn].bytes.size(),
               "ends there without last"
               ));
          open[conn].cycle = cycle;
          done.push_back(open[conn]);
          open.delete(conn);
        end
        if (open.exists(conn)) begin
          record = open[conn];
        end else begin
          if (!user.rec0.first)
            fail($sformatf("long record of connection %0d without first", conn));
          record = new();
          record.conn = conn;
          record.rtype = user.rec0.rtype;
          record.first_cycle = cycle;
          open[conn] = record;
        end
        in_packet = record;
        fragment_head = user.rec0;
        fragment_beats = 0;
        fragment_flagged = 1'b0;
      end
      record = in_packet;
      fragment_beats++;
      check_descriptor(user.rec0);
      if (fragment_beats == FRAGMENT_BEATS + 1) begin
        long_fragments++;
        fail($sformatf(
             "CAP_SQE fragment of connection %0d runs past %0d beats", conn, FRAGMENT_BEATS));
      end
      for (int unsigned lane = 0; lane < count; lane++)
      record.bytes.push_back(beat.data[8*lane+:8]);
      if (!beat.last) return;
      in_packet = null;
      fragments++;
      if (!user.rec0.last && !fragment_head.last) return;
      record.status = user.rec0.status;
      record.cycle  = cycle;
      open.delete(record.conn);
      done.push_back(record);
      return;
    end

    // Short records, one beat each
    if (in_packet != null) fail("short record inside a long record fragment");
    if (!beat.last) fail("short record beat without tlast");
    take_short(beat, user.rec0, 0, cycle, done);
    if (user.rec1.valid) begin
      take_short(beat, user.rec1, 1, cycle, done);
      shared_beats++;
    end else if (beat.keep[BEAT_BYTES-1:CAP_SHORT_BYTES] != '0) begin
      fail("bytes kept in half 1 without record 1");
    end
  endfunction
endclass
