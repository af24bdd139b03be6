// Transport packets and connection handles

// A connection between endpoints a < b is handle ((a + 1) << 8) | (b + 1) at both ends, so
// handle 0 is never valid and a reply on the arriving handle goes back to the sender.
function automatic handle_t make_handle(int a, int b);
  if (a > b) return handle_t'(((b + 1) << 8) | (a + 1));
  return handle_t'(((a + 1) << 8) | (b + 1));
endfunction

// the other end of a connection, or -1 when self is not on it
function automatic int handle_other(handle_t handle, int self);
  int low = int'(handle[15:8]) - 1;
  int high = int'(handle[7:0]) - 1;
  if (low < 0 || high <= low) return -1;
  if (low == self) return high;
  if (high == self) return low;
  return -1;
endfunction

function automatic keep_t keep_low(int bytes);
  keep_t keep;
  keep = '0;
  for (int i = 0; i < bytes && i < KEEP_W; i++) keep[i] = 1'b1;
  return keep;
endfunction

function automatic string hdr_string(erm_hdr_t hdr);
  return $sformatf(
      "type %0d comm %0d gen %0d seq %0d step %0d chunk %0d src %0d bytes %0d flags %0h dt %0d op %0d",
      hdr.pkt_type,
      hdr.comm,
      hdr.gen,
      hdr.seq,
      hdr.step,
      hdr.chunk,
      hdr.src_rank,
      hdr.payload_bytes,
      hdr.flags,
      hdr.dtype,
      hdr.op
  );
endfunction

class tb_packet;
  int src;
  int dst;
  handle_t handle;
  erm_hdr_t hdr;
  line_t data[$];
  keep_t keep[$];
  longint unsigned sent_cycle;
  // first cycle the header beat was offered, which may be before sent_cycle
  longint unsigned offered_cycle;
  longint unsigned last_tx_cycle;
  longint unsigned ready_cycle;
  longint unsigned header_cycle;
  longint unsigned delivered_cycle;

  function void set_header(erm_hdr_t header);
    line_t beat;
    hdr = header;
    beat = '0;
    beat[HDR_W-1:0] = header;
    data.delete();
    keep.delete();
    data.push_back(beat);
    keep.push_back('1);
  endfunction

  function void add_payload(line_t line, int bytes);
    data.push_back(line);
    keep.push_back(keep_low(bytes));
  endfunction

  function int payload_beats();
    return data.size() - 1;
  endfunction

  function tb_packet copy();
    tb_packet other = new();
    other.src = src;
    other.dst = dst;
    other.handle = handle;
    other.hdr = hdr;
    other.data = data;
    other.keep = keep;
    return other;
  endfunction

  // the format rules of the header and the tail tkeep
  function string format_error();
    int bytes;
    int beats;
    if (data.size() == 0) return "empty packet";
    if (keep[0] != '1) return "header beat tkeep not all ones";
    if (!(hdr.pkt_type inside {PKT_DATA, PKT_RETRY, PKT_ABORT}))
      return $sformatf("unknown type %0d", hdr.pkt_type);
    bytes = int'(hdr.payload_bytes);
    if (hdr.pkt_type != PKT_DATA && bytes != 0) return "payload on a control packet";
    if (bytes > 16384) return $sformatf("payload of %0d bytes", bytes);
    beats = (bytes + LINE_BYTES - 1) / LINE_BYTES;
    if (payload_beats() != beats)
      return $sformatf("%0d payload beats for %0d bytes", payload_beats(), bytes);
    for (int i = 1; i < data.size(); i++) begin
      int expect_bytes = (i == data.size() - 1) ? bytes - (beats - 1) * LINE_BYTES : LINE_BYTES;
      if (keep[i] != keep_low(expect_bytes))
        return $sformatf("tkeep %0h on payload beat %0d of %0d bytes", keep[i], i - 1, bytes);
    end
    return "";
  endfunction

  function bit same_payload(tb_packet other);
    if (other.data.size() != data.size()) return 1'b0;
    for (int i = 1; i < data.size(); i++) begin
      if ((data[i] & keep_to_mask(keep[i])) != (other.data[i] & keep_to_mask(other.keep[i])))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  static function line_t keep_to_mask(keep_t keep);
    line_t mask;
    for (int i = 0; i < KEEP_W; i++) mask[8*i+:8] = {8{keep[i]}};
    return mask;
  endfunction
endclass
